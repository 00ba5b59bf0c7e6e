// Correction queue of one decoder, with the oldest row held at entry 0.
module jrb_qec_dec_corrq
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned NDATA   = 25,
    parameter  int unsigned DEPTH   = CORRQ_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // PUSH
    input logic               push,
    input logic [ROUND_W-1:0] push_round,
    input logic [  NDATA-1:0] push_bits,

    // HEAD
    output logic               valid,
    input  logic               ready,
    output logic [ROUND_W-1:0] round,
    output logic [  NDATA-1:0] bits,

    output logic [COUNT_W-1:0] count
);

  typedef struct packed {
    logic [ROUND_W-1:0] round;
    logic [NDATA-1:0]   bits;
  } row_t;

  row_t [DEPTH-1:0] row_q;
  row_t [DEPTH-1:0] row_d;
  row_t [DEPTH-1:0] shifted;  // next state when the head is taken
  row_t [DEPTH-1:0] kept;
  logic [COUNT_W-1:0] count_q;
  row_t pushed;
  logic pop;

  assign pop = valid && ready;
  assign pushed = '{round: push_round, bits: push_bits};

  // SHIFT AND PUSH
  // The consumer's ready selects last, between two next states worked out from
  // registers alone, so that it does not pass through the push decode.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push && (count_q == COUNT_W'(i + 1))) shifted[i] = pushed;
      else if (i + 1 < DEPTH) shifted[i] = row_q[(i+1)%DEPTH];
      else shifted[i] = '0;
      kept[i]  = (push && (count_q == COUNT_W'(i))) ? pushed : row_q[i];
      row_d[i] = pop ? shifted[i] : kept[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_q   <= '0;
      count_q <= '0;
    end else begin
      row_q   <= row_d;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // HEAD
  assign valid = count_q != '0;
  assign round = row_q[0].round;
  assign bits  = row_q[0].bits;
  assign count = count_q;

endmodule
