// Union-find decoding graph of one window: relaxation, growth and correction.
module jrb_qec_graph
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D = 5,
    parameter int unsigned TYPE = TYPE_X
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
          jrb_qec_graph_if.graph graph
);

  localparam int unsigned S = qec_stab_count(D);
  localparam int unsigned W = 2 * D;
  localparam int unsigned C = D;
  localparam int unsigned NDATA = D * D;
  localparam int unsigned NV = W * S;  // vertices, boundary not counted
  localparam int unsigned ID_W = $clog2(NV + 2);
  localparam int unsigned KEY_W = ID_W + 1;  // id in the vertex's key form
  localparam int unsigned NSLOT = 6;
  localparam int unsigned SLOT_DOWN = 4;
  localparam int unsigned SLOT_UP = 5;

  if (D != 3 && D != 5 && D != 7) begin : g_distance_check
    $error("jrb_qec_graph: D must be 3, 5 or 7");
  end

  // GEOMETRY
  // Tables of the type's stabilizers and data qubits, built once at
  // elaboration. NONE marks a slot past the weight or the boundary.
  localparam int unsigned CODE_W = 8;
  localparam logic [CODE_W-1:0] NONE = '1;

  typedef logic [S-1:0][3:0][CODE_W-1:0] stab_table_t;
  typedef logic [NDATA-1:0][1:0][CODE_W-1:0] qubit_table_t;

  function automatic stab_table_t stab_qubit_table();
    stab_table_t table_out;
    for (int s = 0; s < int'(S); s++) begin
      for (int k = 0; k < 4; k++) begin
        int q;
        q = qec_stab_qubit(D, TYPE, s, k);
        table_out[s][k] = (q < 0) ? NONE : CODE_W'(q);
      end
    end
    return table_out;
  endfunction

  // Stabilizers of each qubit in ascending order, as qec_qubit_stab gives them.
  // Inverting the table above elaborates far faster than one call per qubit.
  function automatic qubit_table_t qubit_stab_table(input stab_table_t stab_qubit);
    qubit_table_t table_out;
    table_out = '1;
    for (int s = int'(S) - 1; s >= 0; s--) begin
      for (int k = 0; k < 4; k++) begin
        if (stab_qubit[s][k] != NONE) begin
          table_out[stab_qubit[s][k]][1] = table_out[stab_qubit[s][k]][0];
          table_out[stab_qubit[s][k]][0] = CODE_W'(s);
        end
      end
    end
    return table_out;
  endfunction

  localparam stab_table_t STAB_QUBIT = stab_qubit_table();
  localparam qubit_table_t QUBIT_STAB = qubit_stab_table(STAB_QUBIT);

  // stabilizer across slot k of stabilizer s
  function automatic stab_table_t stab_across_table(input stab_table_t stab_qubit,
                                                    input qubit_table_t qubit_stab);
    stab_table_t table_out;
    for (int s = 0; s < int'(S); s++) begin
      for (int k = 0; k < 4; k++) begin
        table_out[s][k] = NONE;
        if (stab_qubit[s][k] != NONE) begin
          if (qubit_stab[stab_qubit[s][k]][0] != CODE_W'(s)) begin
            table_out[s][k] = qubit_stab[stab_qubit[s][k]][0];
          end else begin
            table_out[s][k] = qubit_stab[stab_qubit[s][k]][1];
          end
        end
      end
    end
    return table_out;
  endfunction

  // slot of each qubit at its stabilizers
  function automatic qubit_table_t qubit_slot_table(input stab_table_t stab_qubit,
                                                    input qubit_table_t qubit_stab);
    qubit_table_t table_out;
    for (int q = 0; q < int'(NDATA); q++) begin
      for (int k = 0; k < 2; k++) begin
        table_out[q][k] = NONE;
        if (qubit_stab[q][k] != NONE) begin
          for (int m = 0; m < 4; m++) begin
            if (stab_qubit[qubit_stab[q][k]][m] == CODE_W'(q)) table_out[q][k] = CODE_W'(m);
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam stab_table_t STAB_ACROSS = stab_across_table(STAB_QUBIT, QUBIT_STAB);
  localparam qubit_table_t QUBIT_SLOT = qubit_slot_table(STAB_QUBIT, QUBIT_STAB);

  // WINDOW CONTROL
  logic busy_q;
  logic load_q;  // vertices and edges take their start values
  logic hold_q;  // row flags still show a step before the last load or growth
  logic grow_q;
  logic done_q;
  logic settled;
  logic any_active;
  logic [W-1:0] row_present;
  logic down_open;
  logic up_open;
  logic [W-1:0] row_changed;
  logic [W-1:0] row_active;

  // VERTEX AND EDGE STATE
  logic [NV-1:0][KEY_W-1:0] vertex_key;
  logic [NV-1:0][NSLOT-1:0] vertex_parent;
  logic [NV-1:0] vertex_parity;
  logic [NV-1:0] vertex_active;
  logic [NV-1:0][KEY_W-1:0] vertex_mid_key;  // after the first step of the cycle
  logic [NV-1:0][NSLOT-1:0] vertex_mid_parent;
  logic [NV-1:0] vertex_mid_parity;
  logic [NV-1:0] vertex_mid_active;
  logic [NV-1:0] vertex_changed;
  logic [W*NDATA-1:0] data_full;  // row r, qubit q at r*NDATA + q
  logic [NV-1:0] up_full;  // from (r, s) to (r+1, s) or the boundary above
  logic [S-1:0] down_full;  // from (0, s) to the boundary below

  // WINDOW CAPTURE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_present <= '0;
      down_open   <= 1'b0;
      up_open     <= 1'b0;
    end else if (graph.start) begin
      for (int r = 0; r < W; r++) row_present[r] <= r < int'(graph.rows);
      down_open <= graph.down_edge;
      up_open   <= graph.up_edge;
    end
  end

  // VERTICES
  for (genvar r = 0; r < W; r++) begin : g_row
    for (genvar s = 0; s < S; s++) begin : g_stab
      localparam int unsigned V = r * S + s;

      logic [NSLOT-1:0]            slot_full;
      logic [NSLOT-1:0][KEY_W-1:0] slot_key;
      logic [NSLOT-1:0]            slot_child;
      logic [NSLOT-1:0]            slot_parity;
      logic [NSLOT-1:0]            slot_active;
      logic [NSLOT-1:0][KEY_W-1:0] mid_key;
      logic [NSLOT-1:0]            mid_child;
      logic [NSLOT-1:0]            mid_parity;
      logic [NSLOT-1:0]            mid_active;

      // data-qubit slots
      for (genvar k = 0; k < 4; k++) begin : g_qubit
        localparam logic [CODE_W-1:0] Q = STAB_QUBIT[s][k];
        localparam logic [CODE_W-1:0] OTHER = STAB_ACROSS[s][k];

        if (Q == NONE) begin : g_absent
          assign slot_full[k]   = 1'b0;
          assign slot_key[k]    = '0;
          assign slot_child[k]  = 1'b0;
          assign slot_parity[k] = 1'b0;
          assign slot_active[k] = 1'b0;
          assign mid_key[k]     = '0;
          assign mid_child[k]   = 1'b0;
          assign mid_parity[k]  = 1'b0;
          assign mid_active[k]  = 1'b0;
        end else if (OTHER == NONE) begin : g_boundary
          assign slot_full[k]   = data_full[r*NDATA+int'(Q)];
          assign slot_key[k]    = '0;
          assign slot_child[k]  = 1'b0;
          assign slot_parity[k] = 1'b0;
          assign slot_active[k] = 1'b0;
          assign mid_key[k]     = '0;
          assign mid_child[k]   = 1'b0;
          assign mid_parity[k]  = 1'b0;
          assign mid_active[k]  = 1'b0;
        end else begin : g_neighbor
          localparam int unsigned NEIGHBOR = r * S + int'(OTHER);
          localparam logic [CODE_W-1:0] BACK =
              (QUBIT_STAB[Q][0] == OTHER) ? QUBIT_SLOT[Q][0] : QUBIT_SLOT[Q][1];
          assign slot_full[k]   = data_full[r*NDATA+int'(Q)];
          assign slot_key[k]    = vertex_key[NEIGHBOR];
          assign slot_child[k]  = vertex_parent[NEIGHBOR][int'(BACK)];
          assign slot_parity[k] = vertex_parity[NEIGHBOR];
          assign slot_active[k] = vertex_active[NEIGHBOR];
          assign mid_key[k]     = vertex_mid_key[NEIGHBOR];
          assign mid_child[k]   = vertex_mid_parent[NEIGHBOR][int'(BACK)];
          assign mid_parity[k]  = vertex_mid_parity[NEIGHBOR];
          assign mid_active[k]  = vertex_mid_active[NEIGHBOR];
        end
      end

      // down slot
      if (r == 0) begin : g_down_boundary
        assign slot_full[SLOT_DOWN]   = down_full[s];
        assign slot_key[SLOT_DOWN]    = '0;
        assign slot_child[SLOT_DOWN]  = 1'b0;
        assign slot_parity[SLOT_DOWN] = 1'b0;
        assign slot_active[SLOT_DOWN] = 1'b0;
        assign mid_key[SLOT_DOWN]     = '0;
        assign mid_child[SLOT_DOWN]   = 1'b0;
        assign mid_parity[SLOT_DOWN]  = 1'b0;
        assign mid_active[SLOT_DOWN]  = 1'b0;
      end else begin : g_down_neighbor
        assign slot_full[SLOT_DOWN]   = up_full[V-S];
        assign slot_key[SLOT_DOWN]    = vertex_key[V-S];
        assign slot_child[SLOT_DOWN]  = vertex_parent[V-S][SLOT_UP];
        assign slot_parity[SLOT_DOWN] = vertex_parity[V-S];
        assign slot_active[SLOT_DOWN] = vertex_active[V-S];
        assign mid_key[SLOT_DOWN]     = vertex_mid_key[V-S];
        assign mid_child[SLOT_DOWN]   = vertex_mid_parent[V-S][SLOT_UP];
        assign mid_parity[SLOT_DOWN]  = vertex_mid_parity[V-S];
        assign mid_active[SLOT_DOWN]  = vertex_mid_active[V-S];
      end

      // up slot
      // A vertex past the window's rows holds id 0 and is never active or a
      // parent, so it stands for the boundary above the top row.
      if (r == W - 1) begin : g_up_boundary
        assign slot_full[SLOT_UP]   = up_full[V];
        assign slot_key[SLOT_UP]    = '0;
        assign slot_child[SLOT_UP]  = 1'b0;
        assign slot_parity[SLOT_UP] = 1'b0;
        assign slot_active[SLOT_UP] = 1'b0;
        assign mid_key[SLOT_UP]     = '0;
        assign mid_child[SLOT_UP]   = 1'b0;
        assign mid_parity[SLOT_UP]  = 1'b0;
        assign mid_active[SLOT_UP]  = 1'b0;
      end else begin : g_up_neighbor
        assign slot_full[SLOT_UP]   = up_full[V];
        assign slot_key[SLOT_UP]    = vertex_key[V+S];
        assign slot_child[SLOT_UP]  = vertex_parent[V+S][SLOT_DOWN];
        assign slot_parity[SLOT_UP] = vertex_parity[V+S];
        assign slot_active[SLOT_UP] = vertex_active[V+S];
        assign mid_key[SLOT_UP]     = vertex_mid_key[V+S];
        assign mid_child[SLOT_UP]   = vertex_mid_parent[V+S][SLOT_DOWN];
        assign mid_parity[SLOT_UP]  = vertex_mid_parity[V+S];
        assign mid_active[SLOT_UP]  = vertex_mid_active[V+S];
      end

      jrb_qec_graph_vertex #(
          .ID_W(ID_W)
      ) u_vertex (
          .clk                (clk),
          .own_id             (ID_W'(V + 1)),
          .capture            (graph.start),
          .defect_in          (graph.defects[V]),
          .load               (load_q),
          .present            (row_present[r]),
          .edge_full          (slot_full),
          .neighbor_key       (slot_key),
          .neighbor_child     (slot_child),
          .neighbor_parity    (slot_parity),
          .neighbor_active    (slot_active),
          .neighbor_mid_key   (mid_key),
          .neighbor_mid_child (mid_child),
          .neighbor_mid_parity(mid_parity),
          .neighbor_mid_active(mid_active),
          .key                (vertex_key[V]),
          .parent             (vertex_parent[V]),
          .parity             (vertex_parity[V]),
          .active             (vertex_active[V]),
          .mid_key            (vertex_mid_key[V]),
          .mid_parent         (vertex_mid_parent[V]),
          .mid_parity         (vertex_mid_parity[V]),
          .mid_active         (vertex_mid_active[V]),
          .changed            (vertex_changed[V])
      );
    end
  end

  // DATA-QUBIT EDGES
  for (genvar r = 0; r < W; r++) begin : g_data_row
    for (genvar q = 0; q < NDATA; q++) begin : g_qubit
      localparam int unsigned FIRST = int'(QUBIT_STAB[q][0]);
      localparam logic [CODE_W-1:0] SECOND = QUBIT_STAB[q][1];

      logic second_active;

      if (SECOND == NONE) begin : g_boundary
        assign second_active = 1'b0;
      end else begin : g_neighbor
        assign second_active = vertex_active[r*S+int'(SECOND)];
      end

      jrb_qec_graph_edge u_edge (
          .clk         (clk),
          .load        (load_q),
          .grow        (grow_q),
          .end_a_active(vertex_active[r*S+FIRST]),
          .end_b_active(second_active),
          .full        (data_full[r*NDATA+q])
      );
    end
  end

  // STABILIZER EDGES
  for (genvar r = 0; r < W; r++) begin : g_time_row
    logic up_exists;  // the edge above a present row leads somewhere

    if (r == W - 1) begin : g_top
      assign up_exists = up_open;
    end else begin : g_inner
      assign up_exists = row_present[r+1] | up_open;
    end

    for (genvar s = 0; s < S; s++) begin : g_stab
      localparam int unsigned V = r * S + s;

      logic above_active;

      if (r == W - 1) begin : g_top
        assign above_active = 1'b0;
      end else begin : g_inner
        assign above_active = vertex_active[V+S];
      end

      jrb_qec_graph_edge u_up_edge (
          .clk         (clk),
          .load        (load_q),
          .grow        (grow_q),
          .end_a_active(vertex_active[V] & up_exists),
          .end_b_active(above_active),
          .full        (up_full[V])
      );
    end
  end

  // boundary edges below row 0
  for (genvar s = 0; s < S; s++) begin : g_down_edge
    jrb_qec_graph_edge u_down_edge (
        .clk         (clk),
        .load        (load_q),
        .grow        (grow_q),
        .end_a_active(vertex_active[s] & down_open),
        .end_b_active(1'b0),
        .full        (down_full[s])
    );
  end

  // STABILITY
  // The row flags are registered, so a cycle's steps are judged one cycle
  // after they ran.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_changed <= '0;
      row_active  <= '0;
    end else begin
      for (int r = 0; r < W; r++) begin
        row_changed[r] <= |vertex_changed[r*S+:S];
        row_active[r]  <= |vertex_active[r*S+:S];
      end
    end
  end

  assign settled    = busy_q & ~hold_q & ~|row_changed;
  assign any_active = |row_active;

  // PASS CONTROL
  // The hold flag is its own register so that the settled decision does not
  // wait on the buffer trees of load_q and grow_q, which reach every vertex.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_q <= 1'b0;
      load_q <= 1'b0;
      hold_q <= 1'b0;
      grow_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      load_q <= graph.start;
      hold_q <= graph.start | load_q | grow_q | settled;
      grow_q <= settled & any_active;
      done_q <= settled & ~any_active;
      if (graph.start) busy_q <= 1'b1;
      else if (done_q) busy_q <= 1'b0;
    end
  end

  // CORRECTION
  logic [W*NDATA-1:0] corr_now;
  logic [      S-1:0] carry_now;
  logic [W*NDATA-1:0] corr_q;
  logic [      S-1:0] carry_q;

  for (genvar r = 0; r < W; r++) begin : g_corr_row
    for (genvar q = 0; q < NDATA; q++) begin : g_qubit
      localparam int unsigned FIRST_V = r * S + int'(QUBIT_STAB[q][0]);
      localparam int unsigned FIRST_SLOT = int'(QUBIT_SLOT[q][0]);
      localparam logic [CODE_W-1:0] SECOND = QUBIT_STAB[q][1];

      logic first_child;
      logic second_child;

      assign first_child = vertex_parent[FIRST_V][FIRST_SLOT] & vertex_parity[FIRST_V];

      if (SECOND == NONE) begin : g_boundary
        assign second_child = 1'b0;
      end else begin : g_neighbor
        localparam int unsigned SECOND_V = r * S + int'(SECOND);
        localparam int unsigned SECOND_SLOT = int'(QUBIT_SLOT[q][1]);
        assign second_child = vertex_parent[SECOND_V][SECOND_SLOT] & vertex_parity[SECOND_V];
      end

      assign corr_now[r*NDATA+q] = first_child | second_child;
    end
  end

  for (genvar s = 0; s < S; s++) begin : g_carry
    localparam int unsigned BELOW = (C - 1) * S + s;
    localparam int unsigned ABOVE = C * S + s;
    assign carry_now[s] = (vertex_parent[ABOVE][SLOT_DOWN] & vertex_parity[ABOVE])
        | (vertex_parent[BELOW][SLOT_UP] & vertex_parity[BELOW] & row_present[C]);
  end

  always_ff @(posedge clk) begin
    if (settled & ~any_active) begin
      corr_q  <= corr_now;
      carry_q <= carry_now;
    end
  end

  // OUTPUTS
  assign graph.busy  = busy_q;
  assign graph.done  = done_q;
  assign graph.corr  = corr_q;
  assign graph.carry = carry_q;

endmodule
