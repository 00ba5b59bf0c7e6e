// Per-tone linear projection of the integrated readout and threshold.
module jrb_disc
  import jrb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input cfg_t            cfg,
          jrb_iq_if.dst    iq,
          jrb_state_if.src state
);

  localparam int unsigned DISC_LATENCY = 4;  // iq.valid to state.valid, cycles
  localparam int unsigned IQ_SHIFT = 16;
  localparam int unsigned IQ_W = ACC_W - IQ_SHIFT;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned HALF_W = IQ_W / 2;
  localparam int unsigned PART_W = COEF_W + HALF_W + 1;
  localparam int unsigned SUM_W = COEF_W + IQ_W + 1;
  localparam int unsigned THRESH_SHIFT = 9;

  if (DISC_LATENCY > DISC_LATENCY_MAX) begin : g_latency_check
    $error("jrb_disc: latency above DISC_LATENCY_MAX");
  end

  // INPUT
  logic                    in_valid;
  logic                    in_invalid;
  tag_t                    in_tag;
  logic [NQ-1:0][IQ_W-1:0] in_i;
  logic [NQ-1:0][IQ_W-1:0] in_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= iq.valid;
  end

  always_ff @(posedge clk) begin
    if (iq.valid) begin
      in_invalid <= iq.invalid;
      in_tag     <= iq.tag;
      for (int q = 0; q < NQ; q++) begin
        in_i[q] <= iq.i[q][ACC_W-1:IQ_SHIFT];
        in_q[q] <= iq.q[q][ACC_W-1:IQ_SHIFT];
      end
    end
  end

  // PARTIAL PRODUCTS
  // Each 16 x 24 product is split at bit 12 into two 16 x 13 products to keep
  // the multiply stage near a 16 x 16 array. The sum stage adds the halves.
  logic                     prod_valid;
  logic                     prod_invalid;
  tag_t                     prod_tag;
  logic signed [PART_W-1:0] part_i_high  [NQ];
  logic signed [PART_W-1:0] part_i_low   [NQ];
  logic signed [PART_W-1:0] part_q_high  [NQ];
  logic signed [PART_W-1:0] part_q_low   [NQ];

  always_ff @(posedge clk) begin
    if (!rst_n) prod_valid <= 1'b0;
    else prod_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prod_invalid <= in_invalid;
      prod_tag     <= in_tag;
      for (int q = 0; q < NQ; q++) begin
        part_i_high[q] <= $signed(cfg.coef_i[q]) * $signed(in_i[q][IQ_W-1:HALF_W]);
        part_i_low[q]  <= $signed(cfg.coef_i[q]) * $signed({1'b0, in_i[q][HALF_W-1:0]});
        part_q_high[q] <= $signed(cfg.coef_q[q]) * $signed(in_q[q][IQ_W-1:HALF_W]);
        part_q_low[q]  <= $signed(cfg.coef_q[q]) * $signed({1'b0, in_q[q][HALF_W-1:0]});
      end
    end
  end

  // PROJECTION SUM
  logic                    sum_valid;
  logic                    sum_invalid;
  tag_t                    sum_tag;
  logic signed [SUM_W-1:0] sum         [NQ];

  always_ff @(posedge clk) begin
    if (!rst_n) sum_valid <= 1'b0;
    else sum_valid <= prod_valid;
  end

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      sum_invalid <= prod_invalid;
      sum_tag     <= prod_tag;
      for (int q = 0; q < NQ; q++) begin
        sum[q] <= (SUM_W'(part_i_high[q]) <<< HALF_W) + SUM_W'(part_i_low[q])
                + (SUM_W'(part_q_high[q]) <<< HALF_W) + SUM_W'(part_q_low[q]);
      end
    end
  end

  // THRESHOLD
  logic signed [SUM_W-1:0] thresh_scaled[NQ];

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      thresh_scaled[q] = SUM_W'($signed(cfg.thresh[q])) <<< THRESH_SHIFT;
    end
  end

  logic          out_valid;
  logic          out_invalid;
  tag_t          out_tag;
  logic [NQ-1:0] out_state;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= sum_valid;
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      out_invalid <= sum_invalid;
      out_tag     <= sum_tag;
      for (int q = 0; q < NQ; q++) begin
        out_state[q] <= sum[q] >= thresh_scaled[q];
      end
    end
  end

  assign state.valid   = out_valid;
  assign state.invalid = out_invalid;
  assign state.tag     = out_tag;
  assign state.state   = out_state;

endmodule
