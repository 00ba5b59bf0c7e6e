// Sum of the lane pairs of one tone, rounded once to the beat sum format.
module jrb_demod_lanesum
  import jrb_pkg::*;
#(
    parameter int unsigned PAIR_W = 32,
    parameter int unsigned SHIFT  = 10,  // fraction bits dropped
    parameter int unsigned SUM_W  = 23
) (
    input  logic                     clk,
    input  logic signed [PAIR_W-1:0] pair_re[NLANE/2],
    input  logic signed [PAIR_W-1:0] pair_im[NLANE/2],
    output logic signed [ SUM_W-1:0] sum_re,
    output logic signed [ SUM_W-1:0] sum_im
);

  localparam int unsigned TOTAL_W = PAIR_W + 2;

  logic signed [TOTAL_W-1:0] total_re;
  logic signed [TOTAL_W-1:0] total_im;

  always_comb begin
    total_re = TOTAL_W'(1) <<< (SHIFT - 1);
    total_im = TOTAL_W'(1) <<< (SHIFT - 1);
    for (int p = 0; p < NLANE / 2; p++) begin
      total_re = total_re + TOTAL_W'(pair_re[p]);
      total_im = total_im + TOTAL_W'(pair_im[p]);
    end
  end

  always_ff @(posedge clk) begin
    sum_re <= SUM_W'(total_re >>> SHIFT);
    sum_im <= SUM_W'(total_im >>> SHIFT);
  end

endmodule
