// Input register and complex mix of one tone, summed in lane pairs.
module jrb_demod_mix
  import jrb_pkg::*;
#(
    parameter int unsigned ROT_W = 19,  // scale 2^(ROT_W-1)
    localparam int unsigned PROD_W = SAMPLE_W + ROT_W,
    localparam int unsigned PAIR_W = PROD_W + 1
) (
    input  logic                       clk,
    input  logic signed [SAMPLE_W-1:0] beat_data[    NLANE],
    input  logic signed [   ROT_W-1:0] rot_re   [1:NLANE-1],
    input  logic signed [   ROT_W-1:0] rot_im   [1:NLANE-1],
    output logic signed [  PAIR_W-1:0] pair_re  [  NLANE/2],
    output logic signed [  PAIR_W-1:0] pair_im  [  NLANE/2]
);

  // INPUT REGISTER
  // Every tone keeps its own copy of the beat to hold the fanout of each sample bit
  // to ten multipliers.
  logic signed [SAMPLE_W-1:0] sample[NLANE];

  always_ff @(posedge clk) sample <= beat_data;

  // LANE PRODUCTS
  logic signed [PROD_W-1:0] prod_re[NLANE];
  logic signed [PROD_W-1:0] prod_im[NLANE];

  // Lane 0 has no rotation: the beat phasor reaches it through the weight.
  always_ff @(posedge clk) begin
    prod_re[0] <= PROD_W'(sample[0]) <<< (ROT_W - 1);
    prod_im[0] <= '0;
    for (int k = 1; k < NLANE; k++) begin
      prod_re[k] <= PROD_W'(sample[k]) * PROD_W'(rot_re[k]);
      prod_im[k] <= PROD_W'(sample[k]) * PROD_W'(rot_im[k]);
    end
  end

  // PAIR SUMS
  always_ff @(posedge clk) begin
    for (int p = 0; p < NLANE / 2; p++) begin
      pair_re[p] <= PAIR_W'(prod_re[2*p]) + PAIR_W'(prod_re[2*p+1]);
      pair_im[p] <= PAIR_W'(prod_im[2*p]) + PAIR_W'(prod_im[2*p+1]);
    end
  end

endmodule
