// Eight-tone readout demodulator with weight memories and window control.
module jrb_demod
  import jrb_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input cfg_t                      cfg,
    input logic                      adc_valid,
    input logic [NLANE*SAMPLE_W-1:0] adc_data,

    jrb_meas_if.demod   meas,
    jrb_flush_if.dst    flush,
    jrb_iq_if.src       iq,
    jrb_wt_if.demod     wt,
    jrb_status_if.demod status
);

  localparam int unsigned ROT_W = 19;  // lane rotations and beat phasors, scale 2^18
  localparam int unsigned VEC_W = 20;  // weight times beat phasor, scale 2^18
  localparam int unsigned PAIR_W = SAMPLE_W + ROT_W + 1;
  localparam int unsigned SUM_FRAC = 7;  // beat sum fraction bits
  localparam int unsigned SUM_W = SAMPLE_W + 3 + SUM_FRAC;
  localparam int unsigned DONE_DELAY = DEMOD_LATENCY - 1;  // follows the depth of the tone pipeline

  if (DEMOD_LATENCY > DEMOD_LATENCY_MAX) begin : g_latency_check
    $error("readout latency exceeds DEMOD_LATENCY_MAX");
  end

  // WINDOW CONTROL
  logic beat_0;
  logic first_0;
  logic last_0;
  logic zero_0;
  logic forced_0;
  logic use_vec_0;
  logic ready;
  logic done;
  tag_t done_tag;
  logic done_invalid;

  jrb_demod_window #(
      .DONE_DELAY(DONE_DELAY)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .ro_delay    (cfg.ro_delay),
      .ro_beats    (cfg.ro_beats),
      .meas        (meas.meas),
      .meas_tag    (meas.tag),
      .abort       (flush.abort),
      .adc_valid   (adc_valid),
      .ready       (ready),
      .beat        (beat_0),
      .first       (first_0),
      .last        (last_0),
      .zero        (zero_0),
      .forced      (forced_0),
      .use_vec     (use_vec_0),
      .win_end     (meas.win_end),
      .adc_missing (status.adc_missing),
      .done        (done),
      .done_tag    (done_tag),
      .done_invalid(done_invalid)
  );

  // BEAT FLAGS
  logic [4:1] beat_s;
  logic [4:1] first_s;
  logic [3:1] forced_s;
  logic [3:1] use_vec_s;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_s <= '0;
      first_s <= '0;
      forced_s <= '0;
      use_vec_s <= '0;
    end else begin
      beat_s <= {beat_s[3:1], beat_0};
      first_s <= {first_s[3:1], first_0};
      forced_s <= {forced_s[2:1], forced_0 && last_0};
      use_vec_s <= {use_vec_s[2:1], use_vec_0};
    end
  end

  // BEAT DATA
  // Missing, forced and unprimed beats enter the tones as zero samples.
  logic signed [SAMPLE_W-1:0] beat_data[NLANE];

  always_comb begin
    for (int k = 0; k < NLANE; k++) begin
      beat_data[k] = zero_0 ? '0 : adc_data[SAMPLE_W*k+:SAMPLE_W];
    end
  end

  // PREFETCH
  logic                    primed;
  logic                    restarting;
  logic signed [ROT_W-1:0] rot_re     [NQ] [1:NLANE-1];
  logic signed [ROT_W-1:0] rot_im     [NQ] [1:NLANE-1];
  logic signed [VEC_W-1:0] vec_re     [NQ];
  logic signed [VEC_W-1:0] vec_im     [NQ];

  // A window may not count on the buffer while an early close is still waiting
  // to realign it.
  assign ready = primed && forced_s == '0;

  // The emitter starts a shot only on this, so that a window always finds its weights. It
  // also drops for a restart or host access in this cycle, which the prefetch only shows a
  // cycle later.
  assign meas.ready = ready && !restarting && !wt.req;

  jrb_demod_prefetch #(
      .ROT_W(ROT_W),
      .VEC_W(VEC_W)
  ) u_prefetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .ftw        (cfg.ftw),
      .phase      (cfg.phase),
      .beats      (cfg.ro_beats),
      .realign    (forced_s[3]),
      .pop        (use_vec_s[3]),
      .primed     (primed),
      .restarting (restarting),
      .rot_re     (rot_re),
      .rot_im     (rot_im),
      .vec_re     (vec_re),
      .vec_im     (vec_im),
      .host_req   (wt.req),
      .host_we    (wt.we),
      .host_qubit (wt.qubit),
      .host_row   (wt.row),
      .host_wdata (wt.wdata),
      .host_rvalid(wt.rvalid),
      .host_rdata (wt.rdata)
  );

  // TONES
  logic signed [ACC_W-1:0] acc_i     [NQ];
  logic signed [ACC_W-1:0] acc_q     [NQ];
  logic        [   NQ-1:0] saturated;

  for (genvar q = 0; q < NQ; q++) begin : g_tone
    logic signed [PAIR_W-1:0] pair_re[NLANE/2];
    logic signed [PAIR_W-1:0] pair_im[NLANE/2];
    logic signed [ SUM_W-1:0] sum_re;
    logic signed [ SUM_W-1:0] sum_im;

    jrb_demod_mix #(
        .ROT_W(ROT_W)
    ) u_mix (
        .clk      (clk),
        .beat_data(beat_data),
        .rot_re   (rot_re[q]),
        .rot_im   (rot_im[q]),
        .pair_re  (pair_re),
        .pair_im  (pair_im)
    );

    jrb_demod_lanesum #(
        .PAIR_W(PAIR_W),
        .SHIFT (ROT_W - 1 - SUM_FRAC),
        .SUM_W (SUM_W)
    ) u_lanesum (
        .clk    (clk),
        .pair_re(pair_re),
        .pair_im(pair_im),
        .sum_re (sum_re),
        .sum_im (sum_im)
    );

    jrb_demod_acc #(
        .SUM_W(SUM_W),
        .VEC_W(VEC_W),
        .SHIFT(SUM_FRAC + ROT_W - 1 - ACC_FRAC)
    ) u_acc (
        .clk      (clk),
        .rst_n    (rst_n),
        .beat     (beat_s[4]),
        .first    (first_s[4]),
        .sum_re   (sum_re),
        .sum_im   (sum_im),
        .vec_re   (vec_re[q]),
        .vec_im   (vec_im[q]),
        .acc_i    (acc_i[q]),
        .acc_q    (acc_q[q]),
        .saturated(saturated[q])
    );
  end

  // READOUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iq.valid <= 1'b0;
      iq.invalid <= 1'b0;
      status.acc_saturated <= 1'b0;
      for (int q = 0; q < NQ; q++) begin
        status.last_i[q] <= '0;
        status.last_q[q] <= '0;
      end
    end else begin
      iq.valid <= done;
      status.acc_saturated <= saturated != '0;
      if (done) begin
        iq.invalid <= done_invalid;
        for (int q = 0; q < NQ; q++) begin
          status.last_i[q] <= acc_i[q];
          status.last_q[q] <= acc_q[q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done) iq.tag <= done_tag;
  end

  assign iq.i = status.last_i;
  assign iq.q = status.last_q;

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{cfg.dur_x90, cfg.dur_x180, cfg.dur_cz, cfg.rep_delay, cfg.settle,
                           cfg.coef_i, cfg.coef_q, cfg.thresh, flush.flush, flush.keep_valid,
                           flush.keep_id};

endmodule
