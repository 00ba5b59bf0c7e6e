// Folds the pending virtual Z into the ops of one Clifford and its interleaved gate.
module jrb_emit_fold
  import jrb_pkg::*;
(
    input  logic  [ 1:0] pending_vz,
    input  logic  [13:0] clifford,     // decomposition of the Clifford
    input  logic  [13:0] gate,         // decomposition of the interleaved gate
    input  logic         ilv,
    input  logic         last,         // append the end marker
    output logic  [ 2:0] count,
    output slot_t [ 3:0] ops,
    output logic  [ 1:0] pending_next
);

  localparam int unsigned NSOURCE = 5;

  // DECOMPOSITION FIELDS
  logic  [        1:0] clifford_ops;
  logic  [        1:0] gate_ops;
  logic  [        1:0] after_clifford;
  logic  [        1:0] after_gate;
  slot_t               source         [NSOURCE];
  logic  [NSOURCE-1:0] source_valid;
  logic  [        2:0] position       [NSOURCE];

  assign clifford_ops = clifford[13:12];
  assign gate_ops = ilv ? gate[13:12] : 2'd0;
  assign after_clifford = (clifford_ops == 2'd0) ? pending_vz + clifford[1:0] : clifford[1:0];
  assign after_gate = (gate_ops == 2'd0) ? after_clifford + (ilv ? gate[1:0] : 2'd0) : gate[1:0];
  assign pending_next = after_gate;

  // SOURCES IN PLAY ORDER
  always_comb begin
    source[0] = '{partner: '0, vz: pending_vz + clifford[11:10], op: op_e'(clifford[9:7])};
    source[1] = '{partner: '0, vz: clifford[6:5], op: op_e'(clifford[4:2])};
    source[2] = '{partner: '0, vz: after_clifford + gate[11:10], op: op_e'(gate[9:7])};
    source[3] = '{partner: '0, vz: gate[6:5], op: op_e'(gate[4:2])};
    source[4] = '{partner: '0, vz: after_gate, op: OP_MEAS};
    source_valid = {
      last, gate_ops == 2'd2, gate_ops != 2'd0, clifford_ops == 2'd2, clifford_ops != 2'd0
    };
  end

  // COMPACTION
  always_comb begin
    logic [2:0] next;
    next = 3'd0;
    for (int j = 0; j < NSOURCE; j++) begin
      position[j] = next;
      next = next + 3'(source_valid[j]);
    end
    count = next;
    for (int k = 0; k < 4; k++) begin
      ops[k] = '0;
      for (int j = 0; j < NSOURCE; j++) begin
        if (source_valid[j] && (position[j] == 3'(k))) ops[k] = source[j];
      end
    end
  end

endmodule
