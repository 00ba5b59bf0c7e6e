// One stabilizer vertex of the decoding graph, two relaxation steps a cycle.
module jrb_qec_graph_vertex #(
    parameter  int unsigned ID_W  = 7,
    localparam int unsigned NSLOT = 6
) (
    input  logic                       clk,
    input  logic [ ID_W-1:0]           own_id,
    input  logic                       capture,
    input  logic                       defect_in,
    input  logic                       load,
    input  logic                       present,
    input  logic [NSLOT-1:0]           edge_full,
    input  logic [NSLOT-1:0][ID_W-1:0] neighbor_id,
    input  logic [NSLOT-1:0]           neighbor_child,       // neighbor's parent edge is this slot
    input  logic [NSLOT-1:0]           neighbor_parity,
    input  logic [NSLOT-1:0]           neighbor_active,
    input  logic [NSLOT-1:0][ID_W-1:0] neighbor_mid_id,      // neighbor after its first step
    input  logic [NSLOT-1:0]           neighbor_mid_child,
    input  logic [NSLOT-1:0]           neighbor_mid_parity,
    input  logic [NSLOT-1:0]           neighbor_mid_active,
    output logic [ ID_W-1:0]           id,
    output logic [NSLOT-1:0]           parent,               // one-hot slot, zero for a root
    output logic                       parity,
    output logic                       active,
    output logic [ ID_W-1:0]           mid_id,               // after the first step
    output logic [NSLOT-1:0]           mid_parent,
    output logic                       mid_parity,
    output logic                       mid_active,
    output logic                       changed
);

  typedef struct packed {
    logic [ID_W-1:0]  id;
    logic [NSLOT-1:0] parent;
    logic             parity;
    logic             active;
  } state_t;

  typedef struct packed {
    logic [ID_W-1:0]  id;
    logic [NSLOT-1:0] slot;
  } pick_t;

  // the left candidate wins a tie, so the first minimum in slot order is kept
  function automatic pick_t lower(input pick_t left, input pick_t right);
    return (left.id <= right.id) ? left : right;
  endfunction

  // One synchronous step. The vertex's own id and parent go in as the first
  // candidate, so a tie with a neighbor keeps them and the minimum tree gives
  // the next id and parent without a separate compare.
  function automatic state_t relax(
      input logic [ID_W-1:0] from_id, input logic [NSLOT-1:0] from_parent, input logic from_parity,
      input logic own_defect, input logic in_window, input logic [NSLOT-1:0] full,
      input logic [NSLOT-1:0][ID_W-1:0] near_id, input logic [NSLOT-1:0] near_child,
      input logic [NSLOT-1:0] near_parity, input logic [NSLOT-1:0] near_active);
    pick_t  [NSLOT:0] candidate;
    pick_t            low;
    pick_t            high;
    pick_t            best;
    state_t           next;

    // candidates, a slot that is not full offers all ones
    candidate[0] = '{id: from_id, slot: from_parent};
    for (int k = 0; k < NSLOT; k++) begin
      candidate[k+1] = '{id: near_id[k] | {ID_W{~full[k]}}, slot: NSLOT'(1) << k};
    end

    // minimum tree
    low         = lower(lower(candidate[0], candidate[1]), lower(candidate[2], candidate[3]));
    high        = lower(lower(candidate[4], candidate[5]), candidate[6]);
    best        = lower(low, high);

    // next state
    next.id     = best.id;
    next.parent = best.slot;
    next.parity = in_window & (own_defect ^ (^(near_child & near_parity)));
    next.active = in_window & ((from_parent == '0) ? from_parity : |(from_parent & near_active));
    return next;
  endfunction

  // STEPS
  logic   defect;
  state_t first;
  state_t second;

  assign first = relax(
      id,
      parent,
      parity,
      defect,
      present,
      edge_full,
      neighbor_id,
      neighbor_child,
      neighbor_parity,
      neighbor_active
  );

  assign second = relax(
      first.id,
      first.parent,
      first.parity,
      defect,
      present,
      edge_full,
      neighbor_mid_id,
      neighbor_mid_child,
      neighbor_mid_parity,
      neighbor_mid_active
  );

  assign mid_id = first.id;
  assign mid_parent = first.parent;
  assign mid_parity = first.parity;
  assign mid_active = first.active;

  // A step from a fixed point changes nothing, so the second step can only
  // change a cycle that the first step already changed. The first step's flag
  // therefore stands for both and stays off the path through both trees.
  assign changed = (first.id != id) | (first.parity ^ parity) | (first.active ^ active);

  // STATE
  always_ff @(posedge clk) begin
    if (capture) defect <= defect_in;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      id     <= present ? own_id : '0;
      parent <= '0;
      parity <= present & defect;
      active <= present & defect;
    end else begin
      id     <= second.id;
      parent <= second.parent;
      parity <= second.parity;
      active <= second.active;
    end
  end

endmodule
