// One stabilizer vertex of the decoding graph, one relaxation step a cycle.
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
    input  logic [NSLOT-1:0]           neighbor_child,   // neighbor's parent edge is this slot
    input  logic [NSLOT-1:0]           neighbor_parity,
    input  logic [NSLOT-1:0]           neighbor_active,
    output logic [ ID_W-1:0]           id,
    output logic [NSLOT-1:0]           parent,           // one-hot slot, zero for a root
    output logic                       parity,
    output logic                       active,
    output logic                       changed
);

  typedef struct packed {
    logic [ID_W-1:0]  id;
    logic [NSLOT-1:0] slot;
  } pick_t;

  // the left candidate wins a tie, so the lowest slot holding the minimum is kept
  function automatic pick_t lower(input pick_t left, input pick_t right);
    return (left.id <= right.id) ? left : right;
  endfunction

  // CANDIDATES
  // A slot that is not full offers all ones, which is above every id.
  pick_t [NSLOT-1:0] candidate;

  always_comb begin
    for (int k = 0; k < NSLOT; k++) begin
      candidate[k].id   = neighbor_id[k] | {ID_W{~edge_full[k]}};
      candidate[k].slot = NSLOT'(1) << k;
    end
  end

  // MINIMUM TREE
  pick_t pair_low;
  pick_t pair_mid;
  pick_t pair_high;
  pick_t quad;
  pick_t best;

  assign pair_low  = lower(candidate[0], candidate[1]);
  assign pair_mid  = lower(candidate[2], candidate[3]);
  assign pair_high = lower(candidate[4], candidate[5]);
  assign quad      = lower(pair_low, pair_mid);
  assign best      = lower(quad, pair_high);

  // STEP
  logic             defect;
  logic             take;
  logic [ ID_W-1:0] id_next;
  logic [NSLOT-1:0] parent_next;
  logic             parity_next;
  logic             active_next;

  assign take        = best.id < id;
  assign id_next     = take ? best.id : id;
  assign parent_next = take ? best.slot : parent;
  assign parity_next = present & (defect ^ (^(neighbor_child & neighbor_parity)));
  assign active_next = present & ((parent == '0) ? parity : |(parent & neighbor_active));
  assign changed     = take | (parity_next ^ parity) | (active_next ^ active);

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
      id     <= id_next;
      parent <= parent_next;
      parity <= parity_next;
      active <= active_next;
    end
  end

endmodule
