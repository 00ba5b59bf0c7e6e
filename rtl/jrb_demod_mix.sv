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
  // Every tone registers its own copy of the beat, kept apart from the copies of the
  // other tones. Merged copies would drive the products of all eight tones from one
  // register and one multiplier recoding.
  (* keep *) logic signed [SAMPLE_W-1:0] sample[NLANE];

  always_ff @(posedge clk) sample <= beat_data;

  // LANE PRODUCTS
  // Each rotation is split in halves to shorten the carry chains behind that fanout.
  // The two partial products are summed with the lane pair.
  localparam int unsigned ROT_LOW_W = ROT_W / 2;  // unsigned low half of the rotation
  localparam int unsigned PART_W = SAMPLE_W + ROT_W - ROT_LOW_W + 1;

  logic signed [PART_W-1:0] part_lo_re[NLANE];
  logic signed [PART_W-1:0] part_hi_re[NLANE];
  logic signed [PART_W-1:0] part_lo_im[NLANE];
  logic signed [PART_W-1:0] part_hi_im[NLANE];

  // Lane 0 has no rotation: the beat phasor reaches it through the weight.
  always_ff @(posedge clk) begin
    part_lo_re[0] <= '0;
    part_hi_re[0] <= PART_W'(sample[0]) <<< (ROT_W - 1 - ROT_LOW_W);
    part_lo_im[0] <= '0;
    part_hi_im[0] <= '0;
    for (int k = 1; k < NLANE; k++) begin
      part_lo_re[k] <= PART_W'(sample[k]) * PART_W'(signed'({1'b0, rot_re[k][ROT_LOW_W-1:0]}));
      part_hi_re[k] <= PART_W'(sample[k]) * PART_W'(signed'(rot_re[k][ROT_W-1:ROT_LOW_W]));
      part_lo_im[k] <= PART_W'(sample[k]) * PART_W'(signed'({1'b0, rot_im[k][ROT_LOW_W-1:0]}));
      part_hi_im[k] <= PART_W'(sample[k]) * PART_W'(signed'(rot_im[k][ROT_W-1:ROT_LOW_W]));
    end
  end

  // PAIR SUMS
  always_ff @(posedge clk) begin
    for (int p = 0; p < NLANE / 2; p++) begin
      pair_re[p] <= (PAIR_W'(part_hi_re[2*p]) <<< ROT_LOW_W) + PAIR_W'(part_lo_re[2*p])
          + (PAIR_W'(part_hi_re[2*p+1]) <<< ROT_LOW_W) + PAIR_W'(part_lo_re[2*p+1]);
      pair_im[p] <= (PAIR_W'(part_hi_im[2*p]) <<< ROT_LOW_W) + PAIR_W'(part_lo_im[2*p])
          + (PAIR_W'(part_hi_im[2*p+1]) <<< ROT_LOW_W) + PAIR_W'(part_lo_im[2*p+1]);
    end
  end

endmodule
