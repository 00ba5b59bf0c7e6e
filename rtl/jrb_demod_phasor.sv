// Complex phasor exp(-j 2 pi phase / 2^32) from octant tables and a first-order correction.
module jrb_demod_phasor
  import jrb_pkg::*;
#(
    parameter int unsigned OUT_W = 19  // scale 2^(OUT_W-1)
) (
    input  logic                    clk,
    input  logic        [NCO_W-1:0] phase,
    output logic signed [OUT_W-1:0] re,
    output logic signed [OUT_W-1:0] im
);

  localparam int unsigned TAB_N = 256;  // entries per octant
  localparam int unsigned TAB_W = 21;  // unsigned, scale 2^21
  localparam int unsigned TRIG_W = TAB_W + 1;
  localparam int unsigned DELTA_W = 15;  // residual, 2^-26 turn
  localparam int unsigned RAD_W = 16;  // residual, 2^-24 rad
  localparam logic signed [17:0] TWO_PI_Q = 18'sd102944;  // 2 pi 2^14
  localparam int unsigned TRIG_LOW_W = TRIG_W / 2;  // unsigned low half of sine and cosine
  localparam int unsigned PART_W = RAD_W + TRIG_LOW_W + 1;
  localparam int unsigned SUM_W = TRIG_W + 25;
  localparam int unsigned OUT_SHIFT = 45 - (OUT_W - 1);
  localparam logic signed [OUT_W:0] OUT_MAX = (OUT_W + 1)'((1 << (OUT_W - 1)) - 1);

  typedef logic [TAB_W-1:0] table_t[TAB_N];

  // Table points sit at the middle of each 2^-11 turn step, so the second octant
  // reads the same tables mirrored by inverting the index.
  function automatic table_t octant_table(bit cosine);
    table_t entries;
    real    angle;
    for (int j = 0; j < TAB_N; j++) begin
      angle = 2.0 * 3.141592653589793 * (real'(j) + 0.5) / 2048.0;
      entries[j] = TAB_W'($rtoi($floor((cosine ? $cos(angle) : $sin(angle)) * 2.0 ** TAB_W + 0.5)));
    end
    return entries;
  endfunction

  localparam table_t SIN_TAB = octant_table(1'b0);
  localparam table_t COS_TAB = octant_table(1'b1);

  // PHASE FIELDS
  logic        [        1:0] quadrant;
  logic        [        7:0] index;
  logic signed [DELTA_W-1:0] delta;
  logic signed [       31:0] delta_scaled;

  assign quadrant = phase[31:30];
  assign index = phase[28:21] ^ {8{phase[29]}};
  assign delta = {~phase[20], phase[19:6]};
  assign delta_scaled = 32'(delta) * 32'(TWO_PI_Q);

  logic unused_phase;
  assign unused_phase = ^phase[5:0];

  // TABLE READ AND QUADRANT
  // A negative quadrant value is held as its complement and a flag, and the missing
  // one is added in the next stage, which keeps a carry chain out of the table read.
  logic        [ TAB_W-1:0] sin_oct;
  logic        [ TAB_W-1:0] cos_oct;
  logic signed [TRIG_W-1:0] sin_pos;
  logic signed [TRIG_W-1:0] cos_pos;
  logic signed [TRIG_W-1:0] cos_1;  // cosine, complemented when cos_neg_1
  logic signed [TRIG_W-1:0] sin_1;
  logic                     cos_neg_1;
  logic                     sin_neg_1;
  logic signed [ RAD_W-1:0] rad_1;

  assign sin_oct = phase[29] ? COS_TAB[index] : SIN_TAB[index];
  assign cos_oct = phase[29] ? SIN_TAB[index] : COS_TAB[index];
  assign sin_pos = signed'({1'b0, sin_oct});
  assign cos_pos = signed'({1'b0, cos_oct});

  always_ff @(posedge clk) begin
    unique case (quadrant)
      2'd0: begin
        cos_1 <= cos_pos;
        sin_1 <= sin_pos;
      end
      2'd1: begin
        cos_1 <= ~sin_pos;
        sin_1 <= cos_pos;
      end
      2'd2: begin
        cos_1 <= ~cos_pos;
        sin_1 <= ~sin_pos;
      end
      default: begin
        cos_1 <= sin_pos;
        sin_1 <= ~cos_pos;
      end
    endcase
    cos_neg_1 <= quadrant == 2'd1 || quadrant == 2'd2;
    sin_neg_1 <= quadrant[1];
    rad_1 <= RAD_W'(delta_scaled >>> 16);
  end

  // CORRECTION PRODUCTS
  // Each product is formed as two partial products on the halves of the table value,
  // which are summed with the rounding below. The product with a complemented value
  // lacks one residual, which is passed on as a term of its own.
  logic signed [ SUM_W-1:0] cos_base_2;
  logic signed [ SUM_W-1:0] sin_base_2;
  logic signed [PART_W-1:0] rad_sin_lo_2;
  logic signed [PART_W-1:0] rad_sin_hi_2;
  logic signed [PART_W-1:0] rad_cos_lo_2;
  logic signed [PART_W-1:0] rad_cos_hi_2;
  logic signed [ RAD_W-1:0] rad_sin_fix_2;
  logic signed [ RAD_W-1:0] rad_cos_fix_2;

  always_ff @(posedge clk) begin
    cos_base_2 <= ((SUM_W'(cos_1) + SUM_W'(cos_neg_1)) <<< 24) + (SUM_W'(1) <<< (OUT_SHIFT - 1));
    sin_base_2 <= (SUM_W'(1) <<< (OUT_SHIFT - 1)) - ((SUM_W'(sin_1) + SUM_W'(sin_neg_1)) <<< 24);
    rad_sin_lo_2 <= PART_W'(rad_1) * PART_W'(signed'({1'b0, sin_1[TRIG_LOW_W-1:0]}));
    rad_sin_hi_2 <= PART_W'(rad_1) * PART_W'(signed'(sin_1[TRIG_W-1:TRIG_LOW_W]));
    rad_cos_lo_2 <= PART_W'(rad_1) * PART_W'(signed'({1'b0, cos_1[TRIG_LOW_W-1:0]}));
    rad_cos_hi_2 <= PART_W'(rad_1) * PART_W'(signed'(cos_1[TRIG_W-1:TRIG_LOW_W]));
    rad_sin_fix_2 <= sin_neg_1 ? rad_1 : '0;
    rad_cos_fix_2 <= cos_neg_1 ? rad_1 : '0;
  end

  // LOW SUM
  // Only the carry of the bits below OUT_SHIFT reaches the result, so the sum is
  // added in two parts on consecutive cycles to keep each carry chain short.
  localparam int unsigned HIGH_W = SUM_W - OUT_SHIFT;  // equals OUT_W + 1
  localparam int unsigned TERMS = 4;

  logic signed [ SUM_W-1:0] re_term    [TERMS];
  logic signed [ SUM_W-1:0] im_term    [TERMS];
  logic signed [       2:0] re_carry;
  logic signed [       2:0] im_carry;
  logic signed [       2:0] re_carry_3;
  logic signed [       2:0] im_carry_3;
  logic signed [HIGH_W-1:0] re_high_3  [TERMS];
  logic signed [HIGH_W-1:0] im_high_3  [TERMS];

  // the base, then the subtracted terms
  assign re_term = '{
          cos_base_2,
          SUM_W'(rad_sin_hi_2) <<< TRIG_LOW_W,
          SUM_W'(rad_sin_lo_2),
          SUM_W'(rad_sin_fix_2)
      };
  assign im_term = '{
          sin_base_2,
          SUM_W'(rad_cos_hi_2) <<< TRIG_LOW_W,
          SUM_W'(rad_cos_lo_2),
          SUM_W'(rad_cos_fix_2)
      };

  // borrow of -3 to 0 into the high part
  assign re_carry = 3'(((OUT_SHIFT + 3)'(re_term[0][OUT_SHIFT-1:0])
      - (OUT_SHIFT + 3)'(re_term[1][OUT_SHIFT-1:0])
      - (OUT_SHIFT + 3)'(re_term[2][OUT_SHIFT-1:0])
      - (OUT_SHIFT + 3)'(re_term[3][OUT_SHIFT-1:0])) >>> OUT_SHIFT);
  assign im_carry = 3'(((OUT_SHIFT + 3)'(im_term[0][OUT_SHIFT-1:0])
      - (OUT_SHIFT + 3)'(im_term[1][OUT_SHIFT-1:0])
      - (OUT_SHIFT + 3)'(im_term[2][OUT_SHIFT-1:0])
      - (OUT_SHIFT + 3)'(im_term[3][OUT_SHIFT-1:0])) >>> OUT_SHIFT);

  always_ff @(posedge clk) begin
    re_carry_3 <= re_carry;
    im_carry_3 <= im_carry;
    for (int t = 0; t < TERMS; t++) begin
      re_high_3[t] <= re_term[t][SUM_W-1:OUT_SHIFT];
      im_high_3[t] <= im_term[t][SUM_W-1:OUT_SHIFT];
    end
  end

  // HIGH SUM, ROUND AND CLAMP
  logic signed [OUT_W:0] re_round;
  logic signed [OUT_W:0] im_round;

  assign re_round = re_high_3[0] - re_high_3[1] - re_high_3[2] - re_high_3[3]
      + (OUT_W + 1)'(re_carry_3);
  assign im_round = im_high_3[0] - im_high_3[1] - im_high_3[2] - im_high_3[3]
      + (OUT_W + 1)'(im_carry_3);

  function automatic logic signed [OUT_W-1:0] clamp(logic signed [OUT_W:0] value);
    if (value > OUT_MAX) return OUT_W'(OUT_MAX);
    if (value < -OUT_MAX) return OUT_W'(-OUT_MAX);
    return OUT_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    re <= clamp(re_round);
    im <= clamp(im_round);
  end

endmodule
