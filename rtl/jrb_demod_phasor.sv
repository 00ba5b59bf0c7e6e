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

  // TABLE READ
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

  logic        [TAB_W-1:0] sin_oct;
  logic        [TAB_W-1:0] cos_oct;
  logic        [      1:0] quadrant_1;
  logic signed [RAD_W-1:0] rad_1;

  always_ff @(posedge clk) begin
    if (phase[29]) begin
      sin_oct <= COS_TAB[index];
      cos_oct <= SIN_TAB[index];
    end else begin
      sin_oct <= SIN_TAB[index];
      cos_oct <= COS_TAB[index];
    end
    quadrant_1 <= quadrant;
    rad_1 <= RAD_W'(delta_scaled >>> 16);
  end

  // QUADRANT
  logic signed [TRIG_W-1:0] sin_pos;
  logic signed [TRIG_W-1:0] cos_pos;
  logic signed [TRIG_W-1:0] cos_2;
  logic signed [TRIG_W-1:0] sin_2;
  logic signed [ RAD_W-1:0] rad_2;

  assign sin_pos = signed'({1'b0, sin_oct});
  assign cos_pos = signed'({1'b0, cos_oct});

  always_ff @(posedge clk) begin
    unique case (quadrant_1)
      2'd0: begin
        cos_2 <= cos_pos;
        sin_2 <= sin_pos;
      end
      2'd1: begin
        cos_2 <= -sin_pos;
        sin_2 <= cos_pos;
      end
      2'd2: begin
        cos_2 <= -cos_pos;
        sin_2 <= -sin_pos;
      end
      default: begin
        cos_2 <= sin_pos;
        sin_2 <= -cos_pos;
      end
    endcase
    rad_2 <= rad_1;
  end

  // CORRECTION PRODUCTS
  // Each product is formed as two partial products on the halves of the table value,
  // which are summed with the rounding below.
  logic signed [ SUM_W-1:0] cos_base_3;
  logic signed [ SUM_W-1:0] sin_base_3;
  logic signed [PART_W-1:0] rad_sin_lo_3;
  logic signed [PART_W-1:0] rad_sin_hi_3;
  logic signed [PART_W-1:0] rad_cos_lo_3;
  logic signed [PART_W-1:0] rad_cos_hi_3;

  always_ff @(posedge clk) begin
    cos_base_3   <= (SUM_W'(cos_2) <<< 24) + (SUM_W'(1) <<< (OUT_SHIFT - 1));
    sin_base_3   <= -(SUM_W'(sin_2) <<< 24) + (SUM_W'(1) <<< (OUT_SHIFT - 1));
    rad_sin_lo_3 <= PART_W'(rad_2) * PART_W'(signed'({1'b0, sin_2[TRIG_LOW_W-1:0]}));
    rad_sin_hi_3 <= PART_W'(rad_2) * PART_W'(signed'(sin_2[TRIG_W-1:TRIG_LOW_W]));
    rad_cos_lo_3 <= PART_W'(rad_2) * PART_W'(signed'({1'b0, cos_2[TRIG_LOW_W-1:0]}));
    rad_cos_hi_3 <= PART_W'(rad_2) * PART_W'(signed'(cos_2[TRIG_W-1:TRIG_LOW_W]));
  end

  // SUM, ROUND AND CLAMP
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;
  logic signed [  OUT_W:0] re_round;
  logic signed [  OUT_W:0] im_round;

  assign re_sum   = cos_base_3 - (SUM_W'(rad_sin_hi_3) <<< TRIG_LOW_W) - SUM_W'(rad_sin_lo_3);
  assign im_sum   = sin_base_3 - (SUM_W'(rad_cos_hi_3) <<< TRIG_LOW_W) - SUM_W'(rad_cos_lo_3);
  assign re_round = (OUT_W + 1)'(re_sum >>> OUT_SHIFT);
  assign im_round = (OUT_W + 1)'(im_sum >>> OUT_SHIFT);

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
