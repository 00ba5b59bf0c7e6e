module tb;
  import jrb_tb_pkg::*;
  import jrb_model_dpi::*;

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;
  longint watchdog_limit = 400000;
  longint abort_cycle = -1;
  longint reset_release_cycle = 0;  // first cycle out of the last reset

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic          s_axil_awvalid;
  logic          s_axil_awready;
  logic   [15:0] s_axil_awaddr;
  logic   [ 2:0] s_axil_awprot;
  logic          s_axil_wvalid;
  logic          s_axil_wready;
  logic   [31:0] s_axil_wdata;
  logic   [ 3:0] s_axil_wstrb;
  logic          s_axil_bvalid;
  logic          s_axil_bready;
  logic   [ 1:0] s_axil_bresp;
  logic          s_axil_arvalid;
  logic          s_axil_arready;
  logic   [15:0] s_axil_araddr;
  logic   [ 2:0] s_axil_arprot;
  logic          s_axil_rvalid;
  logic          s_axil_rready;
  logic   [31:0] s_axil_rdata;
  logic   [ 1:0] s_axil_rresp;
  logic          m_axis_res_tvalid;
  logic          m_axis_res_tready;
  logic   [63:0] m_axis_res_tdata;
  logic          m_axis_res_tlast;
  logic          m_axis_awg_tvalid;
  logic          m_axis_awg_tready;
  logic   [63:0] m_axis_awg_tdata;
  logic          m_axis_awg_tuser;
  logic          m_axis_awg_tlast;
  logic          adc_valid;
  logic   [71:0] adc_data;
  logic          irq;

  // PLANT READOUT REPORTS
  logic          ro_done;
  logic          ro_invalid;
  logic   [ 7:0] ro_states;
  logic   [ 7:0] ro_mask;
  longint        ro_meas_cycle;
  longint        ro_last_cycle;

  jrb_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .m_axis_res_tlast (m_axis_res_tlast),
      .m_axis_awg_tvalid(m_axis_awg_tvalid),
      .m_axis_awg_tready(m_axis_awg_tready),
      .m_axis_awg_tdata (m_axis_awg_tdata),
      .m_axis_awg_tuser (m_axis_awg_tuser),
      .m_axis_awg_tlast (m_axis_awg_tlast),
      .adc_valid        (adc_valid),
      .adc_data         (adc_data),
      .irq              (irq)
  );

  jrb_tb_axil u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  jrb_tb_res_mon u_res (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_res_tvalid),
      .tready(m_axis_res_tready),
      .tdata (m_axis_res_tdata),
      .tlast (m_axis_res_tlast)
  );

  jrb_tb_awg_mon u_awg (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_awg_tvalid),
      .tready(m_axis_awg_tready),
      .tdata (m_axis_awg_tdata),
      .tuser (m_axis_awg_tuser),
      .tlast (m_axis_awg_tlast)
  );

  jrb_tb_ident u_ident (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_awg_tvalid),
      .tready(m_axis_awg_tready),
      .tdata (m_axis_awg_tdata),
      .tuser (m_axis_awg_tuser),
      .tlast (m_axis_awg_tlast)
  );

  jrb_plant u_plant (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .awg_tvalid   (m_axis_awg_tvalid),
      .awg_tready   (m_axis_awg_tready),
      .awg_tdata    (m_axis_awg_tdata),
      .awg_tuser    (m_axis_awg_tuser),
      .awg_tlast    (m_axis_awg_tlast),
      .axil_awvalid (s_axil_awvalid),
      .axil_awready (s_axil_awready),
      .axil_awaddr  (s_axil_awaddr),
      .axil_wvalid  (s_axil_wvalid),
      .axil_wready  (s_axil_wready),
      .axil_wdata   (s_axil_wdata),
      .axil_wstrb   (s_axil_wstrb),
      .axil_bvalid  (s_axil_bvalid),
      .axil_bready  (s_axil_bready),
      .axil_bresp   (s_axil_bresp),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .ro_done      (ro_done),
      .ro_invalid   (ro_invalid),
      .ro_states    (ro_states),
      .ro_mask      (ro_mask),
      .ro_meas_cycle(ro_meas_cycle),
      .ro_last_cycle(ro_last_cycle)
  );

  jrb_tb_sb u_sb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .awg_tvalid   (m_axis_awg_tvalid),
      .awg_tready   (m_axis_awg_tready),
      .awg_tdata    (m_axis_awg_tdata),
      .awg_tuser    (m_axis_awg_tuser),
      .awg_tlast    (m_axis_awg_tlast),
      .ro_done      (ro_done),
      .ro_invalid   (ro_invalid),
      .ro_states    (ro_states),
      .ro_mask      (ro_mask),
      .ro_meas_cycle(ro_meas_cycle),
      .ro_last_cycle(ro_last_cycle)
  );

  jrb_tb_cover u_cover (
      .clk         (clk),
      .rst_n       (rst_n),
      .awg_tvalid  (m_axis_awg_tvalid),
      .awg_tready  (m_axis_awg_tready),
      .awg_tdata   (m_axis_awg_tdata),
      .awg_tuser   (m_axis_awg_tuser),
      .awg_tlast   (m_axis_awg_tlast),
      .res_tvalid  (m_axis_res_tvalid),
      .res_tready  (m_axis_res_tready),
      .res_tdata   (m_axis_res_tdata),
      .res_tlast   (m_axis_res_tlast),
      .axil_bvalid (s_axil_bvalid),
      .axil_bready (s_axil_bready),
      .axil_bresp  (s_axil_bresp),
      .axil_arvalid(s_axil_arvalid),
      .axil_arready(s_axil_arready),
      .axil_araddr (s_axil_araddr),
      .axil_rvalid (s_axil_rvalid),
      .axil_rready (s_axil_rready),
      .axil_rdata  (s_axil_rdata),
      .axil_rresp  (s_axil_rresp)
  );

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("TEST FAILED: watchdog expired at cycle %0d", cycle);
      $error("watchdog expired");
      $finish;
    end
  end

  // TEST STATE
  cal_t               cal;
  int unsigned        tone_ftw_reg     [8];
  int unsigned        tone_phase_reg   [8];
  logic        [31:0] weight_shadow    [8] [1024];
  bit                 weight_known     [8] [1024];
  int                 demod_fd;
  real                demod_error_max;
  int                 windows_compared;
  int                 test_errors;
  int                 checks;
  string              test_name;
  int unsigned        seed;

  function automatic void check(input bit condition, input string what);
    /*verilator no_inline_task*/
    checks++;
    if (!condition) begin
      $error("test: cycle %0d: %s", cycle, what);
      test_errors++;
    end
  endfunction

  // RESET
  task automatic apply_reset(input int cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 0;
    u_axil.idle();
    u_plant.discard();
    abort_cycle = -1;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    reset_release_cycle = cycle;
  endtask

  // CALIBRATION
  function automatic cal_t default_cal();
    /*verilator no_inline_task*/
    cal_t value;
    value.dur_x90 = 4;
    value.dur_x180 = 6;
    value.dur_cz = 16;
    value.ro_delay = 8;
    value.ro_beats = 24;
    value.rep_delay = 200;
    value.settle = 140;
    return value;
  endfunction

  // Tone q sits on an exact bin of the window, so the tones do not leak into each other.
  function automatic int unsigned tone_ftw(input int q, input int unsigned beats);
    /*verilator no_inline_task*/
    real cycles_per_sample;
    cycles_per_sample = real'(5 + 7 * q) / real'(6 * beats);
    return int'(longint'(cycles_per_sample * 4294967296.0));
  endfunction

  task automatic write_cal_registers(input cal_t value);
    /*verilator no_inline_task*/
    int coef;
    int thresh;
    u_axil.write_ok(REG_REP_DELAY, value.rep_delay);
    u_axil.write_ok(REG_SETTLE, value.settle);
    u_axil.write_ok(REG_DUR_X90, value.dur_x90);
    u_axil.write_ok(REG_DUR_X180, value.dur_x180);
    u_axil.write_ok(REG_DUR_CZ, value.dur_cz);
    u_axil.write_ok(REG_RO_DELAY, value.ro_delay);
    u_axil.write_ok(REG_RO_BEATS, value.ro_beats);
    u_plant.set_readout(value.ro_delay, value.ro_beats, longint'(value.rep_delay));
    for (int q = 0; q < 8; q++) begin
      int unsigned ftw = tone_ftw(q, value.ro_beats);
      int unsigned phase = 32'h1000_0000 * q + 32'h0123_4567;
      u_plant.set_tone(q, ftw, phase);
      u_plant.calibrate(q, coef, thresh);
      u_axil.write_ok(REG_NCO_FTW0 + 16'(4 * q), ftw);
      u_axil.write_ok(REG_NCO_PHASE0 + 16'(4 * q), phase);
      tone_ftw_reg[q]   = ftw;
      tone_phase_reg[q] = phase;
      u_axil.write_ok(REG_DISC_COEF0 + 16'(4 * q), coef);
      u_axil.write_ok(REG_DISC_THRESH0 + 16'(4 * q), thresh);
    end
    cal = value;
    u_sb.cal = value;
  endtask

  task automatic write_weight(input int q, input int n, input logic [31:0] value);
    /*verilator no_inline_task*/
    u_axil.write_ok(REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n), value);
    weight_shadow[q][n] = value;
    weight_known[q][n]  = 1;
  endtask

  task automatic write_weights(input int unsigned beats);
    /*verilator no_inline_task*/
    for (int q = 0; q < 8; q++)
      for (int n = 0; n < int'(beats); n++) write_weight(q, n, 32'h0000_7FFF);
  endtask

  // Moves one tone to another FTW and phase, with a new discriminator line for it.
  task automatic set_tone_reg(input int q, input int unsigned ftw, input int unsigned phase);
    /*verilator no_inline_task*/
    int coef;
    int thresh;
    u_plant.set_tone(q, ftw, phase);
    u_plant.calibrate(q, coef, thresh);
    u_axil.write_ok(REG_NCO_FTW0 + 16'(4 * q), ftw);
    u_axil.write_ok(REG_NCO_PHASE0 + 16'(4 * q), phase);
    u_axil.write_ok(REG_DISC_COEF0 + 16'(4 * q), coef);
    u_axil.write_ok(REG_DISC_THRESH0 + 16'(4 * q), thresh);
    tone_ftw_reg[q]   = ftw;
    tone_phase_reg[q] = phase;
  endtask

  // READOUT REGISTERS AGAINST THE MODEL
  task automatic read_iq(input int q, output longint i_value, output longint q_value);
    /*verilator no_inline_task*/
    logic [31:0] lo;
    logic [31:0] hi;
    logic signed [39:0] value;
    u_axil.read_ok(REG_RO_I_LO0 + 16'(16 * q), lo);
    u_axil.read_ok(REG_RO_I_LO0 + 16'(16 * q + 4), hi);
    check(hi[31:8] == {24{hi[7]}}, $sformatf("RO_I_HI[%0d] 0x%0h is not sign-extended", q, hi));
    value   = {hi[7:0], lo};
    i_value = longint'(value);
    u_axil.read_ok(REG_RO_I_LO0 + 16'(16 * q + 8), lo);
    u_axil.read_ok(REG_RO_I_LO0 + 16'(16 * q + 12), hi);
    check(hi[31:8] == {24{hi[7]}}, $sformatf("RO_Q_HI[%0d] 0x%0h is not sign-extended", q, hi));
    value   = {hi[7:0], lo};
    q_value = longint'(value);
  endtask

  function automatic int sample_of(input logic [71:0] beat, input int k);
    /*verilator no_inline_task*/
    logic signed [11:0] x;
    x = beat[12*k+:12];
    return int'(x);
  endfunction

  // Integrates the plant's last captured window in the model for tone q.
  function automatic void model_iq(input int q, output real i_value, output real q_value);
    /*verilator no_inline_task*/
    chandle dm;
    logic [71:0] beat;
    logic signed [15:0] wi;
    logic signed [15:0] wq;
    dm = jrb_dm_new(tone_ftw_reg[q], tone_phase_reg[q]);
    for (int n = 0; n < u_plant.capture_beats; n++) begin
      beat = u_plant.capture_data[n];
      wi   = weight_shadow[q][n][15:0];
      wq   = weight_shadow[q][n][31:16];
      jrb_dm_beat(dm, int'(u_plant.capture_valid[n]), sample_of(beat, 0), sample_of(beat, 1),
                  sample_of(beat, 2), sample_of(beat, 3), sample_of(beat, 4), sample_of(beat, 5),
                  int'(wi), int'(wq));
    end
    i_value = jrb_dm_i(dm);
    q_value = jrb_dm_q(dm);
    jrb_dm_free(dm);
  endfunction

  // Compares RO_I and RO_Q of the tones in the mask with the model, after the window has closed.
  task automatic check_window_iq(input logic [7:0] tones, input string label);
    /*verilator no_inline_task*/
    real    full_scale;
    real    model_i[8];
    real    model_q[8];
    longint design_i[8];
    longint design_q[8];
    real    error;
    full_scale = jrb_dm_full_scale();
    for (int q = 0; q < 8; q++) begin
      if (!tones[q]) continue;
      for (int n = 0; n < u_plant.capture_beats; n++)
      check(weight_known[q][n], $sformatf("%s: weight %0d of tone %0d never written", label, n, q));
      model_iq(q, model_i[q], model_q[q]);
    end
    for (int q = 0; q < 8; q++) begin
      if (!tones[q]) continue;
      read_iq(q, design_i[q], design_q[q]);
      error = (real'(design_i[q]) - model_i[q]) / full_scale;
      if (error < 0) error = -error;
      if (error > demod_error_max) demod_error_max = error;
      check(
          error * 16384.0 <= 1.0, $sformatf(
          "%s: tone %0d I %0d, model %.1f, error %.3g FS", label, q, design_i[q], model_i[q], error
          ));
      error = (real'(design_q[q]) - model_q[q]) / full_scale;
      if (error < 0) error = -error;
      if (error > demod_error_max) demod_error_max = error;
      check(
          error * 16384.0 <= 1.0, $sformatf(
          "%s: tone %0d Q %0d, model %.1f, error %.3g FS", label, q, design_q[q], model_q[q], error
          ));
    end
    windows_compared++;
    $display("[%0d] %s: window %0d of %0d beats compared on tones %08b, worst error so far %.3g FS",
             cycle, label, u_plant.capture_window, u_plant.capture_beats, tones, demod_error_max);
    if (demod_fd == 0) return;
    $fdisplay(demod_fd, "window %0d %.17g %s", u_plant.capture_beats, full_scale, label);
    for (int q = 0; q < 8; q++) begin
      if (!tones[q]) continue;
      $fdisplay(demod_fd, "tone %0d %0d %0d %.17g %.17g %0d %0d", q, tone_ftw_reg[q],
                tone_phase_reg[q], model_i[q], model_q[q], design_i[q], design_q[q]);
    end
    for (int n = 0; n < u_plant.capture_beats; n++) begin
      logic [71:0] beat = u_plant.capture_data[n];
      $fdisplay(demod_fd, "beat %0d %0d %0d %0d %0d %0d %0d %0d", n, u_plant.capture_valid[n],
                sample_of(beat, 0), sample_of(beat, 1), sample_of(beat, 2), sample_of(beat, 3),
                sample_of(beat, 4), sample_of(beat, 5));
    end
    for (int q = 0; q < 8; q++) begin
      if (!tones[q]) continue;
      for (int n = 0; n < u_plant.capture_beats; n++) begin
        logic signed [15:0] wi = weight_shadow[q][n][15:0];
        logic signed [15:0] wq = weight_shadow[q][n][31:16];
        $fdisplay(demod_fd, "weight %0d %0d %0d %0d", q, n, wi, wq);
      end
    end
  endtask

  task automatic setup(input cal_t value);
    /*verilator no_inline_task*/
    write_cal_registers(value);
    write_weights(value.ro_beats);
    $display("[%0d] calibrated: readout margin %.1f sigma on tone 0", cycle, u_plant.margin(0));
  endtask

  // JOBS
  task automatic stage(input job_desc_t job);
    /*verilator no_inline_task*/
    u_axil.write_ok(REG_JOB_MODE, job_mode_word(job));
    u_axil.write_ok(REG_JOB_ILV, job.ilv_idx);
    u_axil.write_ok(REG_JOB_QMAP, job.qmap);
    u_axil.write_ok(REG_JOB_NLEN, job.nlen);
    u_axil.write_ok(REG_JOB_NSEQ, job.nseq);
    u_axil.write_ok(REG_JOB_SHOTS, job.shots);
    u_axil.write_ok(REG_JOB_SEED_LO, job.seed_lo);
    u_axil.write_ok(REG_JOB_SEED_HI, job.seed_hi);
    for (int i = 0; i < 16; i++) u_axil.write_ok(REG_JOB_LEN0 + 16'(4 * i), job.len[i]);
  endtask

  task automatic push_only(input job_desc_t job, input logic [1:0] expected);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    u_axil.write(REG_CTRL, 32'h1, 4'h1, resp);
    check(resp === expected, $sformatf(
          "PUSH of job %0d answered %0d, expected %0d", job.job_id, resp, expected));
    if (resp === RESP_OKAY) u_sb.add_job(job, u_axil.b_cycle);
  endtask

  task automatic push(input job_desc_t job);
    /*verilator no_inline_task*/
    stage(job);
    push_only(job, RESP_OKAY);
  endtask

  task automatic abort();
    /*verilator no_inline_task*/
    logic [1:0] resp;
    u_axil.write(REG_CTRL, 32'h2, 4'h1, resp);
    check(resp === RESP_OKAY, $sformatf("ABORT answered %0d", resp));
    abort_cycle = u_axil.b_cycle;
    check(u_plant.abort_seen_cycle == u_axil.b_cycle, $sformatf(
          "plant took the abort in cycle %0d, B was presented in %0d",
          u_plant.abort_seen_cycle,
          u_axil.b_cycle
          ));
    u_sb.note_abort(u_axil.b_cycle);
    $display("[%0d] abort took effect in cycle %0d", cycle, u_axil.b_cycle);
  endtask

  // Waits for every known job to finish and for every expected record.
  task automatic wait_done(input longint limit);
    /*verilator no_inline_task*/
    longint start = cycle;
    logic [31:0] status;
    while (!(u_sb.idle() && u_sb.expected_records.size() == 0) && cycle - start < limit)
      @(posedge clk);
    check(u_sb.idle(), $sformatf("jobs still running after %0d cycles", limit));
    if (!u_sb.idle()) bail("the engine did not finish");
    repeat (40) @(posedge clk);
    u_axil.read_ok(REG_STATUS, status);
    check(status[STATUS_BUSY] == 0, $sformatf("STATUS 0x%0h busy after the last record", status));
  endtask

  task automatic wait_state(input int wanted, input int min_beats, input longint limit);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (!(u_sb.state == wanted && u_sb.beat_index >= min_beats) && cycle - start < limit)
      @(posedge clk);
    check(u_sb.state == wanted, $sformatf("state %0d not reached in %0d cycles", wanted, limit));
  endtask

  task automatic clear_errors();
    /*verilator no_inline_task*/
    u_axil.write_ok(REG_ERR, 32'hFFFF_FFFF);
    u_axil.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic expect_err(input int bit_index, input string what);
    /*verilator no_inline_task*/
    logic [31:0] err;
    u_axil.read_ok(REG_ERR, err);
    check(err == (32'h1 << bit_index), $sformatf(
          "%s: ERR 0x%0h, expected bit %0d alone", what, err, bit_index));
    u_axil.write_ok(REG_ERR, err);
  endtask

  function automatic job_desc_t rb_job(input int id, input int unsigned mask, input int nlen,
                                       input int nseq, input int shots);
    /*verilator no_inline_task*/
    job_desc_t job = default_job();
    job.job_id = id;
    job.mask = mask;
    job.nlen = nlen;
    job.nseq = nseq;
    job.shots = shots;
    job.seed_lo = seed * 32'h9E37_79B9 + id;
    job.seed_hi = 32'hC0DE_0000 | id;
    for (int i = 0; i < nlen; i++) job.len[i] = 1 + 3 * i * i;
    return job;
  endfunction

  // REGISTER HEADER
  import "DPI-C" function int jrb_tb_header_count();
  import "DPI-C" function int unsigned jrb_tb_header_value(input int i);

  function automatic void check_header();
    /*verilator no_inline_task*/
    int unsigned expected[$] = '{
        REG_ID,
        REG_VERSION,
        REG_CTRL,
        REG_STATUS,
        REG_ERR,
        REG_IRQ_STATUS,
        REG_IRQ_MASK,
        REG_JOB_MODE,
        REG_JOB_ILV,
        REG_JOB_QMAP,
        REG_JOB_NLEN,
        REG_JOB_NSEQ,
        REG_JOB_SHOTS,
        REG_JOB_SEED_LO,
        REG_JOB_SEED_HI,
        REG_JOB_LEN0,
        REG_JOB_LEN0 + 60,
        REG_DUR_X90,
        REG_DUR_X180,
        REG_DUR_CZ,
        REG_RO_DELAY,
        REG_RO_BEATS,
        REG_REP_DELAY,
        REG_SETTLE,
        REG_NCO_FTW0,
        REG_NCO_FTW0 + 28,
        REG_NCO_PHASE0,
        REG_NCO_PHASE0 + 28,
        REG_DISC_COEF0,
        REG_DISC_COEF0 + 28,
        REG_DISC_THRESH0,
        REG_DISC_THRESH0 + 28,
        REG_LATE_OPS,
        REG_AWG_STALLS,
        REG_ADC_MISSING,
        REG_MISSED_READOUTS,
        REG_RO_I_LO0,
        REG_RO_I_LO0 + 16 * 7 + 4,
        REG_RO_I_LO0 + 16 * 3 + 8,
        REG_RO_I_LO0 + 16 * 7 + 12,
        REG_WEIGHT0,
        REG_WEIGHT0 + 32'h7000 + 4 * 1023,
        ID_VALUE,
        VERSION_VALUE,
        QMAP_RESET,
        8,
        8,
        16,
        64,
        600,
        166667,
        100,
        1 << CTRL_PUSH,
        1 << CTRL_ABORT,
        1 << STATUS_BUSY,
        7 << 1,
        1 << STATUS_ABORTING,
        1 << ERR_DESC,
        1 << ERR_OVERFLOW,
        1 << ERR_BUSY,
        1 << ERR_RANGE,
        1 << ERR_ADDR,
        1 << ERR_LATE,
        1 << ERR_MISSED,
        1 << ERR_SATURATE,
        1 << ERR_ADC,
        3,
        1 << 2,
        1 << 3,
        8'hFF << 8,
        8'hFF << 16
    };
    check(
        jrb_tb_header_count() == expected.size(), $sformatf(
        "register header list has %0d values, the bench %0d", jrb_tb_header_count(), expected.size()
        ));
    foreach (expected[i])
    check(jrb_tb_header_value(i) == expected[i], $sformatf(
          "register header value %0d is 0x%0h, the interface document gives 0x%0h",
          i,
          jrb_tb_header_value(
              i
          ),
          expected[i]
          ));
  endfunction

  // Ends a test that cannot go on.
  task automatic bail(input string why);
    /*verilator no_inline_task*/
    $display("[%0d] stopping the test: %s", cycle, why);
    u_sb.final_check();
    report();
    $finish;
  endtask

  // TESTS
  // Every task of the test files begins with the no_inline_task metacomment. Each then becomes
  // a function of its own in the Verilator model instead of being inlined into run_test, which
  // kept the model from building at its default optimization. Their functions stay inline,
  // because some array arguments of an out-of-line function give C++ that does not compile
  // (dv/tests/cases/vl_cond_array_arg.sv).
  `include "jrb_tb_tests.svh"
  `include "jrb_tb_tests_review.svh"
  `include "jrb_tb_tests_abort.svh"
  `include "jrb_tb_tests_cases.svh"
  `include "jrb_tb_tests_ready.svh"
  `include "jrb_tb_tests_regs.svh"
  `include "jrb_tb_tests_rb2.svh"
  `include "jrb_tb_tests_fit.svh"
  `include "jrb_tb_tests_banks.svh"
  `include "jrb_tb_tests_mixed.svh"
  `include "jrb_tb_tests_plan.svh"
  `include "jrb_tb_tests_cov.svh"
  `include "jrb_tb_tests_meet.svh"
  `include "jrb_tb_tests_meet_timing.svh"

  // MAIN
  initial begin
    test_errors = 0;
    checks = 0;
    demod_fd = 0;
    demod_error_max = 0.0;
    windows_compared = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_rb1_e2e";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400000;
    u_plant.configure(int'(seed), 0.0, 200.0, 40.0);
    check(jrb_selftest(0) == 0, "reference model self-test failed");
    check_header();
    cal = default_cal();
    u_sb.cal = cal;
    apply_reset(8);
    u_sb.verbose = $test$plusargs("VERBOSE");
    if (test_name.substr(0, 7) == "top_cov_") run_cov_test(test_name);
    else run_test(test_name);
    u_sb.final_check();
    report();
    $finish;
  end

  // The last line of a dump says whether the run that wrote it passed.
  function automatic void close_dumps(input bit passed);
    /*verilator no_inline_task*/
    if (demod_fd != 0) begin
      $fdisplay(demod_fd, "end %s", passed ? "PASSED" : "FAILED");
      $fclose(demod_fd);
      demod_fd = 0;
    end
    if (u_res.dump_fd != 0) begin
      $fdisplay(u_res.dump_fd, "end %s", passed ? "PASSED" : "FAILED");
      $fclose(u_res.dump_fd);
      u_res.dump_fd = 0;
    end
  endfunction

  task automatic report();
    /*verilator no_inline_task*/
    int errors;
    errors = test_errors + u_sb.errors + u_axil.errors + u_res.errors + u_plant.errors +
        u_ident.errors;
    $display(
        "%s: %0d shots (%0d valid, %0d all ground), %0d reset beats, %0d beats and %0d record beats checked",
        test_name, u_sb.shots_seen, u_sb.shots_valid, u_sb.shots_survived_all,
        u_sb.reset_beats_seen, u_sb.beats_checked, u_sb.records_checked);
    $display(
        "%s: %0d records, %0d AWG packets, %0d stall cycles, %0d plant gates, %0d injected errors, %0d cycles",
        test_name, u_res.records, u_awg.packets, u_awg.stall_cycles, u_plant.gates(),
        u_plant.injected(), cycle);
    $display("%s: %0d RB shots, %0d groups (%0d pairs) compose to the identity on the AWG port",
             test_name, u_ident.shots_checked, u_ident.groups_checked,
             u_ident.pair_groups_checked);
    if (u_sb.feedback_max >= 0)
      $display(
          "%s: feedback latency, last window beat to reset beat: %0d to %0d cycles",
          test_name,
          u_sb.feedback_min,
          u_sb.feedback_max
      );
    if (windows_compared > 0)
      $display(
          "%s: %0d readout windows compared with the model, worst I/Q error %.3g FS",
          test_name,
          windows_compared,
          demod_error_max
      );
    close_dumps(errors == 0);
    if (errors == 0 && u_sb.beats_checked + u_sb.records_checked + checks == 0) begin
      $display("TEST FAILED: %s checked nothing", test_name);
      $fatal(1, "empty test");
    end else if (errors == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s with %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  endtask

endmodule
