// Weight multiply, rounding to the accumulator scale and saturating 40-bit integration of one tone.
module jrb_demod_acc
  import jrb_pkg::*;
#(
    parameter int unsigned SUM_W = 22,
    parameter int unsigned VEC_W = 20,
    parameter int unsigned SHIFT = 10   // product fraction bits above ACC_FRAC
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

  localparam int unsigned SUM_LOW_W = SUM_W / 2;  // unsigned low halves of the operands
  localparam int unsigned VEC_LOW_W = VEC_W / 2;
  localparam int unsigned PART_W = SUM_W - SUM_LOW_W + VEC_W - VEC_LOW_W + 1;
  localparam int unsigned PROD_W = SUM_W + VEC_W;
  localparam int unsigned DOT_W = PROD_W + 1;
  localparam int unsigned STEP_W = DOT_W - SHIFT;
  localparam int unsigned ACC_LOW_W = ACC_W / 2;
  localparam int unsigned ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam int unsigned STEP_HIGH_W = STEP_W - ACC_LOW_W;
  localparam int unsigned LESS_W = ACC_LOW_W + SHIFT;

  // PARTIAL PRODUCTS
  // Both operands are split in halves, so each weight multiply is four small
  // multiplies whose carry chains are short. Index 0 to 3 are re x re, im x im,
  // re x im and im x re.
  logic signed [          SUM_W-1:0] sum_op  [4];
  logic signed [          VEC_W-1:0] vec_op  [4];
  logic signed [        SUM_LOW_W:0] sum_lo  [4];
  logic signed [SUM_W-SUM_LOW_W-1:0] sum_hi  [4];
  logic signed [        VEC_LOW_W:0] vec_lo  [4];
  logic signed [VEC_W-VEC_LOW_W-1:0] vec_hi  [4];
  logic signed [         PART_W-1:0] part_ll [4];
  logic signed [         PART_W-1:0] part_lh [4];
  logic signed [         PART_W-1:0] part_hl [4];
  logic signed [         PART_W-1:0] part_hh [4];
  (* keep *)logic                              beat_5;
  (* keep *)logic                              first_5;

  assign sum_op = '{sum_re, sum_im, sum_re, sum_im};
  assign vec_op = '{vec_re, vec_im, vec_im, vec_re};

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      sum_lo[p] = {1'b0, sum_op[p][SUM_LOW_W-1:0]};
      sum_hi[p] = sum_op[p][SUM_W-1:SUM_LOW_W];
      vec_lo[p] = {1'b0, vec_op[p][VEC_LOW_W-1:0]};
      vec_hi[p] = vec_op[p][VEC_W-1:VEC_LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      part_ll[p] <= PART_W'(sum_lo[p]) * PART_W'(vec_lo[p]);
      part_lh[p] <= PART_W'(sum_lo[p]) * PART_W'(vec_hi[p]);
      part_hl[p] <= PART_W'(sum_hi[p]) * PART_W'(vec_lo[p]);
      part_hh[p] <= PART_W'(sum_hi[p]) * PART_W'(vec_hi[p]);
    end
  end

  // PRODUCT SUMS
  logic signed [PROD_W-1:0] prod    [4];
  (* keep *)logic                     beat_6;
  (* keep *)logic                     first_6;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      prod[p] <= (PROD_W'(part_hh[p]) <<< (SUM_LOW_W + VEC_LOW_W))
          + (PROD_W'(part_hl[p]) <<< SUM_LOW_W) + (PROD_W'(part_lh[p]) <<< VEC_LOW_W)
          + PROD_W'(part_ll[p]);
    end
  end

  // ROUND TO ACCUMULATOR SCALE
  // The low accumulator half needs only the low LESS_W bits of the rounded dot
  // product, and the high half takes its step a cycle later. The dot product is
  // therefore added in two parts: the low bits with their signed carry here, and
  // the high bits in the next stage, which keeps both carry chains short.
  logic signed [       LESS_W+2:0] dot_low  [2];  // low bits with a signed carry of -1 to 2
  logic        [       LESS_W-1:0] dot_less [2];
  logic        [    ACC_LOW_W-1:0] step_low [2];
  logic        [    ACC_LOW_W-1:0] step_less[2];  // low bits of step - 1
  logic signed [              2:0] dot_carry[2];
  logic signed [PROD_W-LESS_W-1:0] prod_high[4];
  (* keep *)logic                            beat_7;
  (* keep *)logic                            first_7;

  always_comb begin
    dot_low[0] = (LESS_W + 3)'(prod[0][LESS_W-1:0]) - (LESS_W + 3)'(prod[1][LESS_W-1:0])
        + ((LESS_W + 3)'(1) <<< (SHIFT - 1));
    dot_low[1] = (LESS_W + 3)'(prod[2][LESS_W-1:0]) + (LESS_W + 3)'(prod[3][LESS_W-1:0])
        + ((LESS_W + 3)'(1) <<< (SHIFT - 1));
  end

  // Form the low bits of step - 1 here, from the low product bits. Formed from the
  // step in the accumulate stage, they let synthesis share one adder with the low
  // accumulator sum and move that adder behind the saturation decision.
  assign dot_less[0] = LESS_W'(prod[0]) - LESS_W'(prod[1]) - (LESS_W'(1) <<< (SHIFT - 1));
  assign dot_less[1] = LESS_W'(prod[2]) + LESS_W'(prod[3]) - (LESS_W'(1) <<< (SHIFT - 1));

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      step_low[c]  <= dot_low[c][LESS_W-1:SHIFT];
      step_less[c] <= dot_less[c][LESS_W-1:SHIFT];
      dot_carry[c] <= dot_low[c][LESS_W+2:LESS_W];
    end
    for (int p = 0; p < 4; p++) prod_high[p] <= prod[p][PROD_W-1:LESS_W];
  end

  // HIGH STEP
  logic signed [STEP_HIGH_W-1:0] step_next_high[2];

  assign step_next_high[0] = STEP_HIGH_W'(prod_high[0]) - STEP_HIGH_W'(prod_high[1])
      + STEP_HIGH_W'(dot_carry[0]);
  assign step_next_high[1] = STEP_HIGH_W'(prod_high[2]) + STEP_HIGH_W'(prod_high[3])
      + STEP_HIGH_W'(dot_carry[1]);

  // ACCUMULATE
  // The accumulator is added in two halves, the high half one cycle after the low
  // half with the low carry registered. The high half decides saturation. When it
  // clamps, the low half is already taking the next beat, so its clamped sum is
  // formed from the step alone. The decision is registered and applied in the next
  // cycle, at the adder inputs and the outputs, so that the end of the high carry
  // chain does not drive every accumulator bit. Window beats are consecutive, so a
  // clamp without a low beat only needs the output copy.
  localparam logic signed [ACC_HIGH_W-1:0] HIGH_MAX = {1'b0, {(ACC_HIGH_W - 1) {1'b1}}};
  localparam logic signed [ACC_HIGH_W-1:0] HIGH_MIN = {1'b1, {(ACC_HIGH_W - 1) {1'b0}}};

  logic        [    ACC_LOW_W:0] low_raw    [2];  // carry and low half before a clamp
  logic        [  ACC_LOW_W-1:0] low_step   [2];
  logic        [  ACC_LOW_W-1:0] low_less   [2];
  logic                          low_nonzero[2];
  logic                          low_max    [2];
  logic                          low_min    [2];
  logic        [  ACC_LOW_W-1:0] acc_low    [2];
  logic                          carry      [2];
  logic signed [STEP_HIGH_W-1:0] step_high  [2];
  logic signed [ ACC_HIGH_W-1:0] high_raw   [2];
  logic        [  ACC_LOW_W-1:0] out_low_raw[2];
  logic                          high_max   [2];
  logic                          high_min   [2];
  logic signed [ ACC_HIGH_W-1:0] acc_high   [2];
  logic        [  ACC_LOW_W-1:0] acc_low_out[2];
  logic signed [   ACC_HIGH_W:0] high_sum   [2];
  logic                          clamp_max  [2];
  logic                          clamp_min  [2];
  (* keep *)logic                          beat_8;
  (* keep *)logic                          first_8;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (low_max[c]) {carry[c], acc_low[c]} = {low_nonzero[c], low_less[c]};
      else if (low_min[c]) {carry[c], acc_low[c]} = {1'b0, low_step[c]};
      else {carry[c], acc_low[c]} = low_raw[c];

      if (high_max[c]) begin
        acc_high[c] = HIGH_MAX;
        acc_low_out[c] = '1;
      end else if (high_min[c]) begin
        acc_high[c] = HIGH_MIN;
        acc_low_out[c] = '0;
      end else begin
        acc_high[c] = high_raw[c];
        acc_low_out[c] = out_low_raw[c];
      end

      high_sum[c] = (first_8 ? '0 : (ACC_HIGH_W + 1)'(acc_high[c])) + (ACC_HIGH_W + 1)'(step_high[c])
          + (ACC_HIGH_W + 1)'(carry[c]);
      clamp_max[c] = beat_8 && high_sum[c][ACC_HIGH_W:ACC_HIGH_W-1] == 2'b01;
      clamp_min[c] = beat_8 && high_sum[c][ACC_HIGH_W:ACC_HIGH_W-1] == 2'b10;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (beat_7) begin
        step_high[c] <= step_next_high[c];
        low_raw[c] <= (first_7 ? '0 : {1'b0, acc_low[c]}) + {1'b0, step_low[c]};
        low_step[c] <= step_low[c];
        low_less[c] <= step_less[c];
        low_nonzero[c] <= step_low[c] != '0;
        low_max[c] <= clamp_max[c] && !first_7;
        low_min[c] <= clamp_min[c] && !first_7;
      end

      if (beat_8) begin
        high_raw[c] <= ACC_HIGH_W'(high_sum[c]);
        out_low_raw[c] <= acc_low[c];
        high_max[c] <= clamp_max[c];
        high_min[c] <= clamp_min[c];
      end
    end
  end

  assign acc_i = {acc_high[0], acc_low_out[0]};
  assign acc_q = {acc_high[1], acc_low_out[1]};

  // CONTROL
  // The beat flags are kept apart in every tone. Merged across the tones, one flag
  // would drive the saturation and enable logic of all eight accumulators.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_5 <= 1'b0;
      first_5 <= 1'b0;
      beat_6 <= 1'b0;
      first_6 <= 1'b0;
      beat_7 <= 1'b0;
      first_7 <= 1'b0;
      beat_8 <= 1'b0;
      first_8 <= 1'b0;
      saturated <= 1'b0;
    end else begin
      beat_5 <= beat;
      first_5 <= first;
      beat_6 <= beat_5;
      first_6 <= first_5;
      beat_7 <= beat_6;
      first_7 <= first_6;
      beat_8 <= beat_7;
      first_8 <= first_7;
      saturated <= clamp_max[0] || clamp_min[0] || clamp_max[1] || clamp_min[1];
    end
  end

endmodule
