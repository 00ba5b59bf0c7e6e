// Bound assertions of the decoding graph, on its window bus and its vertex state.
module jrb_qec_graph_chk
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D = 5,
    parameter int unsigned TYPE = TYPE_X,
    localparam int unsigned S = (D * D - 1) / 2,
    localparam int unsigned W = 2 * D,
    localparam int unsigned C = D,
    localparam int unsigned NDATA = D * D,
    localparam int unsigned NV = W * S,
    localparam int unsigned ID_W = $clog2(NV + 2),
    localparam int unsigned KEY_W = ID_W + 1,
    localparam int unsigned ROWS_W = $clog2(W + 1),
    localparam int unsigned NSLOT = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic                          start,
    input logic [ ROWS_W-1:0]            rows,
    input logic [    W*S-1:0]            defects,
    input logic                          down_edge,
    input logic                          up_edge,
    input logic                          busy,
    input logic                          done,
    input logic [W*NDATA-1:0]            corr,
    input logic [      S-1:0]            carry,
    input logic                          load,           // vertices take their start values
    input logic [     NV-1:0][KEY_W-1:0] vertex_key,     // thermometer digits of each id
    input logic [     NV-1:0][NSLOT-1:0] vertex_parent,  // one-hot slot
    input logic [     NV-1:0]            vertex_parity,
    input logic [     NV-1:0]            vertex_active,
    input logic [W*NDATA-1:0]            data_full,
    input logic [     NV-1:0]            up_full,
    input logic [      S-1:0]            down_full
);

  localparam int unsigned SLOT_DOWN = 4;
  localparam int unsigned SLOT_UP = 5;

  // GEOMETRY
  // Filled at time zero from the package functions, independently of the
  // tables that the graph builds at elaboration.
  int stab_qubit[S][4];
  int qubit_stab[NDATA][2];

  initial begin
    for (int s = 0; s < int'(S); s++) begin
      for (int k = 0; k < 4; k++) stab_qubit[s][k] = qec_stab_qubit(D, TYPE, s, k);
    end
    for (int q = 0; q < int'(NDATA); q++) begin
      for (int k = 0; k < 2; k++) qubit_stab[q][k] = qec_qubit_stab(D, TYPE, q, k);
    end
  end

  // WINDOW INPUTS
  logic [ROWS_W-1:0] window_rows;
  logic [   W*S-1:0] window_defects;
  logic              window_down;
  logic              window_up;

  always_ff @(posedge clk) begin
    if (start) begin
      window_rows    <= rows;
      window_defects <= defects;
      window_down    <= down_edge;
      window_up      <= up_edge;
    end
  end

  // WINDOW TIME
  // The graph's share of the specification's bound: load, every pass at its
  // longest at two relaxation steps a cycle, with detection and growth, no
  // commit.
  int unsigned window_cycles;
  int unsigned window_bound;

  always_ff @(posedge clk) begin
    if (start) window_cycles <= 1;
    else if (busy) window_cycles <= window_cycles + 1;
  end

  always_comb begin
    int unsigned vertices;
    vertices = int'(window_rows) * S;
    window_bound = 4 + (D - 1) * (3 * vertices / 2 + 3);
  end

  // PARENT EDGES
  function automatic logic slot_full(input int unsigned v, input int unsigned k);
    int unsigned r;
    int unsigned s;
    r = v / S;
    s = v % S;
    if (k < 4) return stab_qubit[s][k] >= 0 && data_full[r*NDATA+stab_qubit[s][k]];
    if (k == SLOT_DOWN) return (r == 0) ? down_full[s] : up_full[v-S];
    return up_full[v];
  endfunction

  // KEYS
  // The top two id bits are kept as the thermometer bits (value > 0, > 1,
  // > 2) at the top of the key, and the bits below as they are.
  function automatic logic key_valid(input logic [KEY_W-1:0] key);
    return !(key[KEY_W-1] && !key[KEY_W-2] || key[KEY_W-2] && !key[KEY_W-3]);
  endfunction

  function automatic int unsigned key_id(input logic [KEY_W-1:0] key);
    int unsigned top;
    top = int'(key[KEY_W-1]) + int'(key[KEY_W-2]) + int'(key[KEY_W-3]);
    return (top << (ID_W - 2)) + int'(key[ID_W-3:0]);
  endfunction

  logic loose_parent;  // a parent across an edge that is not full
  logic ids_rose;
  logic bad_key;
  logic [NV-1:0][KEY_W-1:0] key_before;

  always_ff @(posedge clk) key_before <= vertex_key;

  always_comb begin
    loose_parent = 1'b0;
    ids_rose = 1'b0;
    bad_key = 1'b0;
    for (int unsigned v = 0; v < NV; v++) begin
      if (!key_valid(vertex_key[v])) bad_key = 1'b1;
      if (!$onehot0(vertex_parent[v])) loose_parent = 1'b1;
      for (int unsigned k = 0; k < NSLOT; k++) begin
        if (vertex_parent[v][k] && !slot_full(v, k)) loose_parent = 1'b1;
      end
      if (key_id(vertex_key[v]) > key_id(key_before[v])) ids_rose = 1'b1;
    end
  end

  // VALIDITY
  // At done, the correction edges around every vertex of the window have the
  // parity of its defect. Stabilizer and boundary edges are not on the bus,
  // so they are read from the vertex state.
  function automatic logic in_time_edge(input int unsigned v);  // between v and v+S
    return (vertex_parent[v][SLOT_UP] & vertex_parity[v])
        | (vertex_parent[v+S][SLOT_DOWN] & vertex_parity[v+S]);
  endfunction

  logic unmatched;
  logic stray_corr;
  logic wrong_carry;

  always_comb begin
    int unsigned top;
    int unsigned v;
    logic parity;
    logic expected;
    top = int'(window_rows);
    v = 0;
    parity = 1'b0;
    expected = 1'b0;
    unmatched = 1'b0;
    stray_corr = 1'b0;
    wrong_carry = 1'b0;
    for (int unsigned r = 0; r < W; r++) begin
      for (int unsigned s = 0; s < S; s++) begin
        v = r * S + s;
        if (r < top) begin
          parity = window_defects[v];
          for (int k = 0; k < 4; k++) begin
            if (stab_qubit[s][k] >= 0) parity ^= corr[r*NDATA+stab_qubit[s][k]];
          end
          if (r == 0) begin
            if (vertex_parent[v][SLOT_DOWN] & vertex_parity[v]) begin
              parity ^= 1'b1;
              if (!window_down) stray_corr = 1'b1;
            end
          end else begin
            parity ^= in_time_edge(v - S);
          end
          if (r == top - 1) begin
            if (vertex_parent[v][SLOT_UP] & vertex_parity[v]) begin
              parity ^= 1'b1;
              if (!window_up) stray_corr = 1'b1;
            end
          end else begin
            parity ^= in_time_edge(v);
          end
          if (parity) unmatched = 1'b1;
        end else if (vertex_parent[v] != '0) begin
          stray_corr = 1'b1;
        end
      end
      if (r >= top && corr[r*NDATA+:NDATA] != '0) stray_corr = 1'b1;
    end
    for (int unsigned s = 0; s < S; s++) begin
      expected = (top > C) ? in_time_edge((C - 1) * S + s) : 1'b0;
      if (carry[s] != expected) wrong_carry = 1'b1;
    end
  end

  // BUS PROTOCOL
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_start_rows :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> rows != 0 && int'(rows) <= W);

  a_start_rows_past_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (defects >> (int'(rows) * S)) == '0);

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start && !clear |=> busy);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done && !busy);

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !busy && !done);

  a_window_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> window_cycles <= window_bound);

  // VERTEX STATE
  a_ids_never_rise :
  assert property (@(posedge clk) disable iff (!rst_n) busy && $past(
      busy
  ) && !$past(
      load
  ) |-> !ids_rose);

  a_keys_valid :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !load |-> !bad_key);

  a_parent_edge_full :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !load |-> !loose_parent);

  a_done_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> vertex_active == '0);

  // CORRECTION
  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !unmatched);

  a_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !stray_corr);

  a_done_carry :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !wrong_carry);

  a_corr_held :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start && $past(
      !busy || done
  ) |-> $stable(
      corr
  ) && $stable(
      carry
  ));

endmodule
