// One stabilizer vertex of the decoding graph, two relaxation steps a cycle.
module jrb_qec_graph_vertex #(
    parameter  int unsigned ID_W  = 7,
    localparam int unsigned KEY_W = ID_W + 1,
    localparam int unsigned NSLOT = 6
) (
    input  logic                        clk,
    input  logic [ ID_W-1:0]            own_id,
    input  logic                        capture,
    input  logic                        defect_in,
    input  logic                        load,
    input  logic                        present,
    input  logic [NSLOT-1:0]            edge_full,
    input  logic [NSLOT-1:0][KEY_W-1:0] neighbor_key,
    input  logic [NSLOT-1:0]            neighbor_child,       // neighbor's parent edge is this slot
    input  logic [NSLOT-1:0]            neighbor_parity,
    input  logic [NSLOT-1:0]            neighbor_active,
    input  logic [NSLOT-1:0][KEY_W-1:0] neighbor_mid_key,     // neighbor after its first step
    input  logic [NSLOT-1:0]            neighbor_mid_child,
    input  logic [NSLOT-1:0]            neighbor_mid_parity,
    input  logic [NSLOT-1:0]            neighbor_mid_active,
    output logic [KEY_W-1:0]            key,                  // id in key form
    output logic [NSLOT-1:0]            parent,               // one-hot slot, zero for a root
    output logic                        parity,
    output logic                        active,
    output logic [KEY_W-1:0]            mid_key,              // after the first step
    output logic [NSLOT-1:0]            mid_parent,
    output logic                        mid_parity,
    output logic                        mid_active,
    output logic                        changed
);

  localparam int unsigned TOP = ID_W - 2;  // lowest key bit of the top digit

  // KEY FORM
  // An id is held as a key. Its top two bits become the three thermometer
  // bits (value > 0, > 1, > 2) at the top of the key, and the bits below stay
  // as they are. The minimum is then taken over one digit of three bits and
  // ID_W - 2 digits of one bit, which is one carry stage less than the id.
  function automatic logic [KEY_W-1:0] id_key(input logic [ID_W-1:0] value);
    logic high;
    logic low;
    high = value[ID_W-1];
    low  = value[ID_W-2];
    return {high & low, high, high | low, value[TOP-1:0]};
  endfunction

  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [NSLOT-1:0] parent;
    logic             parity;
    logic             active;
  } state_t;

  typedef struct packed {
    logic [KEY_W-1:0] minimum;
    logic [NSLOT:0]   remaining;  // candidates holding the minimum, the own key at bit 0
  } pick_t;

  // The minimum is found one digit at a time from the top. Within a digit,
  // each thermometer bit of the minimum is set only when every remaining
  // candidate has it set, and a candidate drops out when it has a bit set
  // that the minimum has clear. Working from the top lets the second step of a
  // cycle start on the high digits of the neighbors' first-step keys before
  // their low digits are known.
  function automatic pick_t smallest(input logic [KEY_W-1:0] own, input logic [NSLOT-1:0] full,
                                     input logic [NSLOT-1:0][KEY_W-1:0] near_key);
    logic  [NSLOT:0][KEY_W-1:0] candidate;
    logic  [NSLOT:0]            column;
    logic  [NSLOT:0]            above;  // holds a larger digit than the minimum
    pick_t                      pick;

    // candidates, a slot that is not full takes no part
    candidate[0] = own;
    for (int k = 0; k < NSLOT; k++) candidate[k+1] = near_key[k];
    pick.remaining = {full, 1'b1};

    // digits, top first
    for (int d = TOP; d >= 0; d--) begin
      above = '0;
      for (int i = d; i < ((d == TOP) ? KEY_W : d + 1); i++) begin
        for (int k = 0; k <= NSLOT; k++) column[k] = candidate[k][i];
        pick.minimum[i] = ~|(pick.remaining & ~column);
        above |= column & {(NSLOT + 1) {~pick.minimum[i]}};
      end
      pick.remaining &= ~above;
    end
    return pick;
  endfunction

  // One synchronous step. The own key never drops out on a tie, so the id and
  // parent move only to a strictly smaller neighbor id, at its lowest slot.
  function automatic state_t relax(
      input logic [NSLOT-1:0] from_parent, input logic from_parity, input pick_t pick,
      input logic own_defect, input logic in_window, input logic [NSLOT-1:0] near_child,
      input logic [NSLOT-1:0] near_parity, input logic [NSLOT-1:0] near_active);
    logic   [NSLOT-1:0] lowest;
    state_t             next;

    for (int k = 0; k < NSLOT; k++) begin
      lowest[k] = pick.remaining[k+1];
      for (int j = 0; j < k; j++) lowest[k] &= ~pick.remaining[j+1];
    end

    next.key    = pick.minimum;
    next.parent = pick.remaining[0] ? from_parent : lowest;
    next.parity = in_window & (own_defect ^ (^(near_child & near_parity)));
    next.active = in_window & ((from_parent == '0) ? from_parity : |(from_parent & near_active));
    return next;
  endfunction

  // FIRST STEP
  logic   defect;
  pick_t  first_pick;
  state_t first;

  assign first_pick = smallest(key, edge_full, neighbor_key);
  assign first = relax(
      parent, parity, first_pick, defect, present, neighbor_child, neighbor_parity, neighbor_active
  );

  assign mid_key = first.key;
  assign mid_parent = first.parent;
  assign mid_parity = first.parity;
  assign mid_active = first.active;

  // SECOND STEP
  pick_t  second_pick;
  state_t second;

  assign second_pick = smallest(first.key, edge_full, neighbor_mid_key);
  assign second = relax(
      first.parent,
      first.parity,
      second_pick,
      defect,
      present,
      neighbor_mid_child,
      neighbor_mid_parity,
      neighbor_mid_active
  );

  // A step from a fixed point changes nothing, so when no vertex changes in
  // the first step of a cycle, none changes in the second. The first step's
  // flag therefore stands for the cycle and stays off the path through both
  // steps.
  assign changed = ~first_pick.remaining[0] | (first.parity ^ parity) | (first.active ^ active);

  // STATE
  always_ff @(posedge clk) begin
    if (capture) defect <= defect_in;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      key    <= present ? id_key(own_id) : '0;
      parent <= '0;
      parity <= present & defect;
      active <= present & defect;
    end else begin
      key    <= second.key;
      parent <= second.parent;
      parity <= second.parity;
      active <= second.active;
    end
  end

endmodule
