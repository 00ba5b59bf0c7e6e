// Weight multiply, rounding to the accumulator scale and saturating 40-bit integration of one tone.
module jrb_demod_acc
  import jrb_pkg::*;
#(
    parameter int unsigned SUM_W = 23,
    parameter int unsigned VEC_W = 20,
    parameter int unsigned SHIFT = 11   // product fraction bits above ACC_FRAC
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    beat,      // a window beat enters with sum and vec
    input  logic                    first,
    input  logic signed [SUM_W-1:0] sum_re,
    input  logic signed [SUM_W-1:0] sum_im,
    input  logic signed [VEC_W-1:0] vec_re,
    input  logic signed [VEC_W-1:0] vec_im,
    output logic signed [ACC_W-1:0] acc_i,
    output logic signed [ACC_W-1:0] acc_q,
    output logic                    saturated
);

  localparam int unsigned PROD_W = SUM_W + VEC_W;
  localparam int unsigned DOT_W = PROD_W + 1;
  localparam int unsigned STEP_W = DOT_W - SHIFT;
  localparam logic signed [ACC_W:0] ACC_MAX = {2'b00, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W:0] ACC_MIN = {2'b11, {(ACC_W - 1) {1'b0}}};

  // WEIGHT PRODUCTS
  logic signed [PROD_W-1:0] rr;
  logic signed [PROD_W-1:0] ii;
  logic signed [PROD_W-1:0] ri;
  logic signed [PROD_W-1:0] ir;
  logic                     beat_5;
  logic                     first_5;

  always_ff @(posedge clk) begin
    rr <= PROD_W'(sum_re) * PROD_W'(vec_re);
    ii <= PROD_W'(sum_im) * PROD_W'(vec_im);
    ri <= PROD_W'(sum_re) * PROD_W'(vec_im);
    ir <= PROD_W'(sum_im) * PROD_W'(vec_re);
  end

  // ROUND TO ACCUMULATOR SCALE
  logic signed [ DOT_W-1:0] dot_i;
  logic signed [ DOT_W-1:0] dot_q;
  logic signed [STEP_W-1:0] step_i;
  logic signed [STEP_W-1:0] step_q;
  logic                     beat_6;
  logic                     first_6;

  assign dot_i = DOT_W'(rr) - DOT_W'(ii) + (DOT_W'(1) <<< (SHIFT - 1));
  assign dot_q = DOT_W'(ri) + DOT_W'(ir) + (DOT_W'(1) <<< (SHIFT - 1));

  always_ff @(posedge clk) begin
    step_i <= STEP_W'(dot_i >>> SHIFT);
    step_q <= STEP_W'(dot_q >>> SHIFT);
  end

  // ACCUMULATE
  logic signed [ACC_W:0] next_i;
  logic signed [ACC_W:0] next_q;
  logic                  over_i;
  logic                  over_q;

  assign next_i = first_6 ? (ACC_W + 1)'(step_i) : (ACC_W + 1)'(acc_i) + (ACC_W + 1)'(step_i);
  assign next_q = first_6 ? (ACC_W + 1)'(step_q) : (ACC_W + 1)'(acc_q) + (ACC_W + 1)'(step_q);
  assign over_i = next_i[ACC_W] != next_i[ACC_W-1];
  assign over_q = next_q[ACC_W] != next_q[ACC_W-1];

  always_ff @(posedge clk) begin
    if (beat_6) begin
      acc_i <= over_i ? ACC_W'(next_i[ACC_W] ? ACC_MIN : ACC_MAX) : ACC_W'(next_i);
      acc_q <= over_q ? ACC_W'(next_q[ACC_W] ? ACC_MIN : ACC_MAX) : ACC_W'(next_q);
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_5 <= 1'b0;
      first_5 <= 1'b0;
      beat_6 <= 1'b0;
      first_6 <= 1'b0;
      saturated <= 1'b0;
    end else begin
      beat_5 <= beat;
      first_5 <= first;
      beat_6 <= beat_5;
      first_6 <= first_5;
      saturated <= beat_6 && (over_i || over_q);
    end
  end

endmodule
