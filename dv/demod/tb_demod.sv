// Unit testbench of the demodulator against the double-precision reference model.
module tb_demod;
  import jrb_pkg::*;
  import jrb_model_dpi::*;

  localparam real FULL_SCALE = 32768.0 * 3.0 * 2047.0 * 1000.0 * 32767.0 / 32768.0;
  localparam real BOUND = 1.0 / 16384.0;  // of full scale
  localparam real DESIGN_BOUND = 1.0 / 32768.0;  // worst case of the error split
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned IQ_LATENCY = DEMOD_LATENCY;  // last window beat to iq.valid
  localparam int unsigned PRIME_CYCLES = 32;
  localparam int unsigned READY_CYCLES = 11;  // weight write request to first window beat
  localparam int unsigned ABORT_READY_CYCLES = 13;  // abort closing a window to first beat
  localparam int unsigned REFILL_CYCLES = 10;  // restart of the prefetch to meas.ready
  localparam longint ACC_MAX = (longint'(1) <<< (ACC_W - 1)) - 1;
  localparam int unsigned WATCHDOG = 4_000_000;

  typedef enum int {
    SAMPLES_TONE,  // full-scale tone at the frequency of one tone
    SAMPLES_RANDOM,
    SAMPLES_EXTREME,  // only -2048 and 2047
    SAMPLES_CONST,  // -2048 on every lane
    SAMPLES_ZERO
  } samples_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic adc_valid;
  logic [NLANE*SAMPLE_W-1:0] adc_data;

  jrb_meas_if meas_bus ();
  jrb_flush_if flush_bus ();
  jrb_iq_if iq_bus ();
  jrb_wt_if wt_bus ();
  jrb_status_if status_bus ();

  jrb_demod u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc_valid(adc_valid),
      .adc_data (adc_data),
      .meas     (meas_bus.demod),
      .flush    (flush_bus.dst),
      .iq       (iq_bus.src),
      .wt       (wt_bus.demod),
      .status   (status_bus.demod)
  );

  always #1.5 clk = ~clk;

  // CYCLE COUNT AND MONITORS
  // Inputs are driven and outputs sampled at the falling edge, both labelled with the
  // number of rising edges seen so far.
  longint cycle = 0;
  longint win_end_cycles[$];
  longint iq_cycles[$];
  longint rvalid_cycles[$];
  longint saturated_cycles[$];
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  typedef struct {
    logic [NQ-1:0][ACC_W-1:0] i;
    logic [NQ-1:0][ACC_W-1:0] q;
    tag_t tag;
    logic invalid;
  } readout_t;
  readout_t readouts_seen[$];

  always @(negedge clk) begin
    if (rst_n) begin
      if (meas_bus.win_end) win_end_cycles.push_back(cycle);
      if (iq_bus.valid) begin
        iq_cycles.push_back(cycle);
        readouts_seen.push_back('{iq_bus.i, iq_bus.q, iq_bus.tag, iq_bus.invalid});
      end
      if (wt_bus.rvalid) rvalid_cycles.push_back(cycle);
      if (status_bus.acc_saturated) saturated_cycles.push_back(cycle);
    end
  end

  initial begin
    #(3.0 * WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $error("watchdog");
    $finish;
  end

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $error("%s", what);
  endtask

  // STIMULUS STATE
  int weight_i[NQ][WEIGHT_DEPTH];
  int weight_q[NQ][WEIGHT_DEPTH];
  int sample[WEIGHT_DEPTH][NLANE];
  bit beat_valid[WEIGHT_DEPTH];
  real worst = 0.0;
  int readouts = 0;

  task automatic idle_inputs();
    meas_bus.meas = 1'b0;
    meas_bus.tag = '0;
    flush_bus.abort = 1'b0;
    flush_bus.flush = 1'b0;
    flush_bus.keep_valid = 1'b0;
    flush_bus.keep_id = '0;
    wt_bus.req = 1'b0;
    wt_bus.we = 1'b0;
    wt_bus.qubit = '0;
    wt_bus.row = '0;
    wt_bus.wdata = '0;
    adc_valid = 1'b0;
    adc_data = '0;
  endtask

  // Beats outside a window carry random data so that any leak shows as an error.
  task automatic noise_inputs();
    adc_valid = 1'($urandom);
    adc_data  = {$urandom, $urandom, $urandom};
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) begin
      @(negedge clk);
      noise_inputs();
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(PRIME_CYCLES);
  endtask

  // HOST WEIGHT ACCESS
  function automatic logic [WROW_W-1:0] row_data(input int q, input int row);
    logic [WROW_W-1:0] data;
    for (int j = 0; j < 4; j++) begin
      data[32*j+:32] = {16'(weight_q[q][4*row+j]), 16'(weight_i[q][4*row+j])};
    end
    return data;
  endfunction

  task automatic write_row(input int q, input int row, input logic [WROW_W-1:0] data);
    @(negedge clk);
    noise_inputs();
    wt_bus.req = 1'b1;
    wt_bus.we = 1'b1;
    wt_bus.qubit = QW'(q);
    wt_bus.row = 8'(row);
    wt_bus.wdata = data;
    @(negedge clk);
    noise_inputs();
    wt_bus.req = 1'b0;
    wt_bus.we  = 1'b0;
  endtask

  task automatic load_weights();
    for (int q = 0; q < NQ; q++) begin
      for (int row = 0; row < WROW_DEPTH; row++) begin
        @(negedge clk);
        noise_inputs();
        wt_bus.req = 1'b1;
        wt_bus.we = 1'b1;
        wt_bus.qubit = QW'(q);
        wt_bus.row = 8'(row);
        wt_bus.wdata = row_data(q, row);
      end
    end
    @(negedge clk);
    wt_bus.req = 1'b0;
    wt_bus.we  = 1'b0;
    wait_cycles(PRIME_CYCLES);
  endtask

  // Reads are issued back to back; each answer must come exactly READ_LATENCY cycles
  // after its request and hold the whole row.
  task automatic read_rows(input int q[$], input int row[$], input logic [WROW_W-1:0] want[$]);
    longint issued[$];
    logic [WROW_W-1:0] got[$];
    rvalid_cycles.delete();
    fork
      begin
        for (int r = 0; r < q.size(); r++) begin
          @(negedge clk);
          noise_inputs();
          wt_bus.req = 1'b1;
          wt_bus.we = 1'b0;
          wt_bus.qubit = QW'(q[r]);
          wt_bus.row = 8'(row[r]);
          wt_bus.wdata = {$urandom, $urandom, $urandom, $urandom};
          issued.push_back(cycle);
        end
        @(negedge clk);
        wt_bus.req = 1'b0;
      end
      begin
        while (got.size() < q.size()) begin
          @(negedge clk);
          if (wt_bus.rvalid) got.push_back(wt_bus.rdata);
          if (cycle > issued[0] + q.size() + 10) break;
        end
      end
    join
    wait_cycles(4);
    if (got.size() != q.size() || rvalid_cycles.size() != q.size()) begin
      fail($sformatf("%0d read answers for %0d reads", rvalid_cycles.size(), q.size()));
      return;
    end
    for (int r = 0; r < q.size(); r++) begin
      if (rvalid_cycles[r] != issued[r] + READ_LATENCY)
        fail($sformatf("read %0d answered after %0d cycles", r, rvalid_cycles[r] - issued[r]));
      for (int j = 0; j < 4; j++) begin
        if (got[r][32*j+:32] !== want[r][32*j+:32])
          fail($sformatf(
               "tone %0d row %0d word %0d read %h, wrote %h",
               q[r],
               row[r],
               j,
               got[r][32*j+:32],
               want[r][32*j+:32]
               ));
      end
    end
  endtask

  // CONFIGURATION
  task automatic set_tones(input int unsigned ftw[NQ], input int unsigned phase[NQ]);
    for (int q = 0; q < NQ; q++) begin
      cfg.ftw[q]   = ftw[q];
      cfg.phase[q] = phase[q];
    end
  endtask

  task automatic set_window(input int beats, input int delay);
    @(negedge clk);
    cfg.ro_beats = RO_BEATS_W'(beats);
    cfg.ro_delay = RO_DELAY_W'(delay);
    wait_cycles(PRIME_CYCLES);
  endtask

  task automatic fill_weights(input int kind);
    for (int q = 0; q < NQ; q++) begin
      for (int n = 0; n < WEIGHT_DEPTH; n++) begin
        unique case (kind)
          0: begin  // full-scale real weight, the full-scale definition
            weight_i[q][n] = 32767;
            weight_q[q][n] = 0;
          end
          1: begin
            weight_i[q][n] = int'(16'($urandom)) - 32768;
            weight_q[q][n] = int'(16'($urandom)) - 32768;
          end
          default: begin  // largest magnitude
            weight_i[q][n] = -32768;
            weight_q[q][n] = -32768;
          end
        endcase
      end
    end
  endtask

  task automatic fill_samples(input samples_e kind, input int beats, input int tone);
    int unsigned sig_phase;
    real theta;
    sig_phase = $urandom;
    for (int n = 0; n < beats; n++) begin
      beat_valid[n] = 1'b1;
      for (int k = 0; k < NLANE; k++) begin
        unique case (kind)
          SAMPLES_TONE: begin
            theta = 2.0 * 3.141592653589793 *
                real'(32'(sig_phase + 32'(6 * n + k) * cfg.ftw[tone])) / 4294967296.0;
            sample[n][k] = $rtoi($floor(2047.0 * $cos(theta) + 0.5));
          end
          SAMPLES_RANDOM:  sample[n][k] = int'($urandom_range(4095)) - 2048;
          SAMPLES_EXTREME: sample[n][k] = $urandom_range(1) ? 2047 : -2048;
          SAMPLES_CONST:   sample[n][k] = -2048;
          default:         sample[n][k] = 0;
        endcase
      end
    end
  endtask

  // WINDOW
  // Runs one readout: MEAS at T_M, beats from T_M + RO_DELAY, an optional abort at
  // window beat abort_at or at delay cycle abort_early, then checks timing, flags and
  // I/Q against the model.
  task automatic run_window(input int beats, input int delay, input int abort_at = -1,
                            input bit expect_invalid = 1'b0, input bit check_values = 1'b1,
                            input bit expect_saturation = 1'b0, input int abort_early = -1,
                            input bit release_reset = 1'b0, input int settle = IQ_LATENCY + 4);
    longint t_m;
    longint t_close;
    int integrated;
    int missing;
    longint missing_before;
    tag_t tag;
    chandle dm[NQ];
    real want_i[NQ];
    real want_q[NQ];
    real err;
    bit invalid;
    bit silent;

    tag = tag_t'($bits(tag_t)'({$urandom, $urandom, $urandom}));
    integrated = abort_at >= 0 ? abort_at : beats;
    missing = 0;
    silent = 1'b1;
    for (int n = 0; n < integrated; n++) begin
      missing += !beat_valid[n];
      for (int k = 0; k < NLANE; k++) if (beat_valid[n] && sample[n][k] != 0) silent = 1'b0;
    end
    invalid = expect_invalid || abort_at >= 0 || missing != 0;
    missing_before = status_bus.adc_missing;
    win_end_cycles.delete();
    iq_cycles.delete();
    saturated_cycles.delete();

    @(negedge clk);
    noise_inputs();
    if (release_reset) rst_n = 1'b1;
    t_m = cycle;
    meas_bus.meas = 1'b1;
    meas_bus.tag = tag;
    for (int c = 0; c < delay + beats; c++) begin
      if (c > 0) begin
        @(negedge clk);
        noise_inputs();
        meas_bus.meas = 1'b0;
        meas_bus.tag  = tag_t'($bits(tag_t)'({$urandom, $urandom, $urandom}));
      end
      if (c >= delay) begin
        adc_valid = beat_valid[c-delay];
        for (int k = 0; k < NLANE; k++)
        adc_data[SAMPLE_W*k+:SAMPLE_W] = SAMPLE_W'(sample[c-delay][k]);
        if (!beat_valid[c-delay]) adc_data = {$urandom, $urandom, $urandom};
        if (c - delay == abort_at) begin
          flush_bus.abort = 1'b1;
          break;
        end
      end else if (c == abort_early) begin
        flush_bus.abort = 1'b1;  // during the delay it must have no effect
      end else begin
        flush_bus.abort = 1'b0;
      end
    end
    t_close = abort_at >= 0 ? t_m + delay + abort_at : t_m + delay + beats - 1;
    @(negedge clk);
    noise_inputs();
    meas_bus.meas   = 1'b0;
    flush_bus.abort = 1'b0;
    wait_cycles(settle);

    // timing
    if (win_end_cycles.size() != 1 || win_end_cycles[0] != t_close + 1)
      fail($sformatf("win_end at %p, expected %0d", win_end_cycles, t_close + 1));
    if (iq_cycles.size() != 1 || iq_cycles[0] != t_close + IQ_LATENCY) begin
      fail($sformatf("iq.valid at %p, expected %0d", iq_cycles, t_close + IQ_LATENCY));
      return;
    end

    // flags and counts
    if (iq_bus.invalid !== invalid)
      fail($sformatf("invalid %b, expected %b", iq_bus.invalid, invalid));
    if (iq_bus.tag !== tag) fail("tag differs from the MEAS tag");
    if (status_bus.adc_missing - missing_before != 32'(missing))
      fail($sformatf(
           "adc_missing grew by %0d, expected %0d", status_bus.adc_missing - missing_before, missing
           ));
    if (expect_saturation != (saturated_cycles.size() != 0))
      fail($sformatf("acc_saturated pulses %0d", saturated_cycles.size()));
    if (!check_values) return;

    // values
    for (int q = 0; q < NQ; q++) begin
      dm[q] = jrb_dm_new(cfg.ftw[q], cfg.phase[q]);
      for (int n = 0; n < integrated; n++) begin
        jrb_dm_beat(dm[q], int'(beat_valid[n]), sample[n][0], sample[n][1], sample[n][2],
                    sample[n][3], sample[n][4], sample[n][5], weight_i[q][n], weight_q[q][n]);
      end
      want_i[q] = jrb_dm_i(dm[q]);
      want_q[q] = jrb_dm_q(dm[q]);
      jrb_dm_free(dm[q]);
      if (status_bus.last_i[q] !== iq_bus.i[q] || status_bus.last_q[q] !== iq_bus.q[q])
        fail($sformatf("tone %0d last readout registers differ from I/Q", q));
      if (expect_saturation) begin
        if (want_i[q] >= 2.0 ** 39 && longint'(signed'(iq_bus.i[q])) != ACC_MAX)
          fail($sformatf("tone %0d I %0d did not saturate", q, signed'(iq_bus.i[q])));
        continue;
      end
      // rounding must not bias a silent window
      if (silent && (iq_bus.i[q] != '0 || iq_bus.q[q] != '0))
        fail($sformatf(
             "tone %0d I/Q %0d, %0d for a silent window",
             q,
             signed'(iq_bus.i[q]),
             signed'(iq_bus.q[q])
             ));
      err = (real'(longint'(signed'(iq_bus.i[q]))) - want_i[q]) / FULL_SCALE;
      if (err < 0.0) err = -err;
      if (err > worst) worst = err;
      if (err > BOUND)
        fail($sformatf(
             "tone %0d I %0d, model %.1f, error %.3g FS", q, signed'(iq_bus.i[q]), want_i[q], err));
      err = (real'(longint'(signed'(iq_bus.q[q]))) - want_q[q]) / FULL_SCALE;
      if (err < 0.0) err = -err;
      if (err > worst) worst = err;
      if (err > BOUND)
        fail($sformatf(
             "tone %0d Q %0d, model %.1f, error %.3g FS", q, signed'(iq_bus.q[q]), want_q[q], err));
    end
    readouts++;
  endtask

  // BACK-TO-BACK WINDOWS
  // Each MEAS comes in the cycle after the previous window's last beat, so up to
  // eight readouts are in flight at once.
  task automatic run_burst(input int count, input int beats, input int delay);
    tag_t tag[$];
    int burst[$][WEIGHT_DEPTH][NLANE];
    longint t_first;
    chandle dm;
    real want;
    real err;
    int span;

    span = delay + beats;
    win_end_cycles.delete();
    iq_cycles.delete();
    readouts_seen.delete();
    for (int w = 0; w < count; w++) begin
      fill_samples(SAMPLES_RANDOM, beats, 0);
      burst.push_back(sample);
      tag.push_back(tag_t'($bits(tag_t)'({$urandom, $urandom, $urandom})));
    end
    for (int c = 0; c < count * span; c++) begin
      @(negedge clk);
      noise_inputs();
      if (c == 0) t_first = cycle;
      meas_bus.meas = c % span == 0;
      meas_bus.tag  = meas_bus.meas ? tag[c/span] : tag_t'($bits(tag_t)'({$urandom, $urandom}));
      if (c % span >= delay) begin
        adc_valid = 1'b1;
        for (int k = 0; k < NLANE; k++)
        adc_data[SAMPLE_W*k+:SAMPLE_W] = SAMPLE_W'(burst[c/span][c%span-delay][k]);
      end
    end
    @(negedge clk);
    meas_bus.meas = 1'b0;
    wait_cycles(IQ_LATENCY + 4);

    if (iq_cycles.size() != count || win_end_cycles.size() != count) begin
      fail($sformatf(
           "%0d readouts and %0d window ends for %0d windows",
           iq_cycles.size(),
           win_end_cycles.size(),
           count
           ));
      return;
    end
    for (int w = 0; w < count; w++) begin
      if (win_end_cycles[w] != t_first + w * span + span)
        fail($sformatf("window %0d ended at %0d", w, win_end_cycles[w] - t_first));
      if (iq_cycles[w] != t_first + w * span + span - 1 + IQ_LATENCY)
        fail($sformatf("readout %0d at %0d", w, iq_cycles[w] - t_first));
      if (readouts_seen[w].tag !== tag[w] || readouts_seen[w].invalid !== 1'b0)
        fail($sformatf("readout %0d has the wrong tag or flag", w));
      for (int q = 0; q < NQ; q++) begin
        dm = jrb_dm_new(cfg.ftw[q], cfg.phase[q]);
        for (int n = 0; n < beats; n++) begin
          jrb_dm_beat(dm, 1, burst[w][n][0], burst[w][n][1], burst[w][n][2], burst[w][n][3],
                      burst[w][n][4], burst[w][n][5], weight_i[q][n], weight_q[q][n]);
        end
        want = jrb_dm_i(dm);
        err  = (real'(longint'(signed'(readouts_seen[w].i[q]))) - want) / FULL_SCALE;
        if (err < 0.0) err = -err;
        if (err > worst) worst = err;
        if (err > BOUND) fail($sformatf("readout %0d tone %0d I error %.3g FS", w, q, err));
        want = jrb_dm_q(dm);
        err  = (real'(longint'(signed'(readouts_seen[w].q[q]))) - want) / FULL_SCALE;
        if (err < 0.0) err = -err;
        if (err > worst) worst = err;
        if (err > BOUND) fail($sformatf("readout %0d tone %0d Q error %.3g FS", w, q, err));
        jrb_dm_free(dm);
      end
      readouts++;
    end
  endtask

  // TONE SETS
  // Edge words: no rotation, half and quarter turns, a wrap between every pair of lanes,
  // about one wrap a beat, and the largest word.
  task automatic edge_tones(input bit random_phase);
    int unsigned ftw  [NQ];
    int unsigned phase[NQ];
    ftw = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h4000_0000,
        32'hF000_0000,
        32'h2AAA_AAAB,
        32'hFFFF_FFFF,
        $urandom,
        $urandom
    };
    for (int q = 0; q < NQ; q++) phase[q] = random_phase ? $urandom : 32'hFFFF_F000;
    set_tones(ftw, phase);
  endtask

  task automatic random_tones();
    int unsigned ftw  [NQ];
    int unsigned phase[NQ];
    for (int q = 0; q < NQ; q++) begin
      ftw[q]   = $urandom;
      phase[q] = $urandom;
    end
    set_tones(ftw, phase);
  endtask

  // TESTS
  task automatic test_accuracy();
    fill_weights(0);
    load_weights();
    for (int round = 0; round < 4; round++) begin
      if (round % 2 == 0) edge_tones(round != 0);
      else random_tones();
      set_window(1000, round * 7);
      for (int q = 0; q < NQ; q++) begin
        fill_samples(SAMPLES_TONE, 1000, q);
        run_window(1000, round * 7);
        wait_cycles(20);
      end
      fill_samples(SAMPLES_RANDOM, 1000, 0);
      run_window(1000, round * 7);
      fill_samples(SAMPLES_EXTREME, 1000, 0);
      run_window(1000, round * 7);
    end

    // random and largest weights, then the shortest and longest windows
    for (int kind = 1; kind <= 2; kind++) begin
      fill_weights(kind);
      load_weights();
      edge_tones(1'b1);
      set_window(1000, 3);
      fill_samples(SAMPLES_TONE, 1000, 3);
      run_window(1000, 3);
      fill_samples(SAMPLES_EXTREME, 1000, 0);
      run_window(1000, 3);
    end
    random_tones();
    set_window(1, 0);
    for (int r = 0; r < 8; r++) begin
      fill_samples(SAMPLES_EXTREME, 1, 0);
      run_window(1, 0);
    end
    set_window(WEIGHT_DEPTH, 1);
    fill_samples(SAMPLES_ZERO, WEIGHT_DEPTH, 0);
    run_window(WEIGHT_DEPTH, 1);
    fill_samples(SAMPLES_RANDOM, WEIGHT_DEPTH, 0);
    run_window(WEIGHT_DEPTH, 1);
    fill_samples(SAMPLES_TONE, WEIGHT_DEPTH, 5);
    run_window(WEIGHT_DEPTH, 1);
  endtask

  task automatic test_gaps();
    fill_weights(1);
    load_weights();
    random_tones();
    set_window(1000, 5);
    for (int r = 0; r < 6; r++) begin
      fill_samples(SAMPLES_RANDOM, 1000, 0);
      unique case (r)
        0: beat_valid[0] = 1'b0;
        1: beat_valid[999] = 1'b0;
        2: for (int n = 600; n < 1000; n++) beat_valid[n] = 1'b0;  // ADC stops
        3: for (int n = 0; n < 1000; n++) beat_valid[n] = 1'($urandom_range(3) != 0);
        4: ;  // a clean window after the gaps
        default: for (int n = 0; n < 1000; n++) beat_valid[n] = 1'b0;
      endcase
      run_window(1000, 5);
    end
    set_window(1, 0);
    fill_samples(SAMPLES_RANDOM, 1, 0);
    beat_valid[0] = 1'b0;
    run_window(1, 0);
  endtask

  // A MEAS in the cycle after an abort closed a window finds the buffer not yet
  // realigned, so its readout is marked invalid.
  task automatic abort_then_meas();
    tag_t tag[2];
    longint t_abort;
    readouts_seen.delete();
    iq_cycles.delete();
    win_end_cycles.delete();
    for (int w = 0; w < 2; w++) tag[w] = tag_t'($bits(tag_t)'({$urandom, $urandom, $urandom}));
    for (int c = 0; c < 8; c++) begin
      @(negedge clk);
      noise_inputs();
      adc_valid = 1'b1;
      meas_bus.meas = c == 0 || c == 3;
      meas_bus.tag = tag[c/3];
      flush_bus.abort = c == 2;
      if (c == 2) t_abort = cycle;
    end
    @(negedge clk);
    meas_bus.meas   = 1'b0;
    flush_bus.abort = 1'b0;
    wait_cycles(IQ_LATENCY + 20);
    if (win_end_cycles.size() != 2 || win_end_cycles[0] != t_abort + 1
        || win_end_cycles[1] != t_abort + 17)
      fail($sformatf("window ends %p after an abort at %0d", win_end_cycles, t_abort));
    if (readouts_seen.size() != 2 || iq_cycles[0] != t_abort + IQ_LATENCY
        || iq_cycles[1] != t_abort + 16 + IQ_LATENCY) begin
      fail($sformatf("readouts at %p after an abort at %0d", iq_cycles, t_abort));
      return;
    end
    for (int w = 0; w < 2; w++) begin
      if (readouts_seen[w].tag !== tag[w] || readouts_seen[w].invalid !== 1'b1)
        fail($sformatf("readout %0d after the abort has the wrong tag or flag", w));
    end
  endtask

  task automatic test_abort();
    fill_weights(1);
    load_weights();
    random_tones();
    set_window(1000, 10);
    fill_samples(SAMPLES_RANDOM, 1000, 0);
    beat_valid[300] = 1'b0;
    beat_valid[500] = 1'b0;  // the closing beat is not a missing one
    run_window(1000, 10, 500);
    wait_cycles(PRIME_CYCLES);
    fill_samples(SAMPLES_RANDOM, 1000, 0);
    run_window(1000, 10);  // realigned after the early close
    run_window(1000, 10, 0);
    wait_cycles(PRIME_CYCLES);
    run_window(1000, 10, 999);
    wait_cycles(PRIME_CYCLES);
    run_window(1000, 10, -1, 1'b0, 1'b1, 1'b0, 4);  // abort during the delay is ignored
    run_window(1000, 10, -1, 1'b0, 1'b1, 1'b0, 0);
    run_window(1000, 10, 1);
    wait_cycles(PRIME_CYCLES);

    // After an abort in cycle A the buffer is ready for a first beat at A + 13.
    set_window(16, 0);
    fill_samples(SAMPLES_RANDOM, 16, 0);
    run_window(16, 0, 5, 1'b0, 1'b1, 1'b0, -1, 1'b0, ABORT_READY_CYCLES - 3);
    run_window(16, 0, -1, 1'b1, 1'b0);
    wait_cycles(PRIME_CYCLES);
    run_window(16, 0, 5, 1'b0, 1'b1, 1'b0, -1, 1'b0, ABORT_READY_CYCLES - 2);
    run_window(16, 0);
    wait_cycles(PRIME_CYCLES);
    abort_then_meas();
    wait_cycles(PRIME_CYCLES);
    run_window(16, 0);
    wait_cycles(PRIME_CYCLES);
    set_window(1, 0);
    run_window(1, 0, 0);
    wait_cycles(PRIME_CYCLES);
    run_window(1, 0);
  endtask

  // Writes and reads back rows of every tone, then integrates with the written weights,
  // with reads arriving while the buffer refills.
  task automatic test_weights();
    int q[$];
    int row[$];
    logic [WROW_W-1:0] want[$];
    int rows[$] = '{0, 1, 2, 127, 128, 254, 255};
    for (int t = 0; t < NQ; t++) begin
      foreach (rows[i]) begin
        for (int n = 4 * rows[i]; n < 4 * rows[i] + 4; n++) begin
          weight_i[t][n] = int'(16'($urandom)) - 32768;
          weight_q[t][n] = int'(16'($urandom)) - 32768;
        end
        write_row(t, rows[i], row_data(t, rows[i]));
      end
    end
    for (int t = 0; t < NQ; t++) begin
      foreach (rows[i]) begin
        q.push_back(t);
        row.push_back(rows[i]);
        want.push_back(row_data(t, rows[i]));
      end
    end
    read_rows(q, row, want);

    fill_weights(1);
    load_weights();
    random_tones();
    set_window(16, 0);
    fill_samples(SAMPLES_RANDOM, 16, 0);
    q = '{3};
    row = '{2};
    want = '{row_data(3, 2)};
    write_row(3, 2, row_data(3, 2));
    read_rows(q, row, want);
    wait_cycles(PRIME_CYCLES);
    run_window(16, 0);

    // a read between two row fetches of the refill must not leave its row behind
    for (int gap = 4; gap < 20; gap++) begin
      q = '{gap % NQ};
      row = '{gap};
      want = '{row_data(gap % NQ, gap)};
      write_row(0, 1, row_data(0, 1));
      wait_cycles(gap);
      read_rows(q, row, want);
      wait_cycles(PRIME_CYCLES);
      run_window(16, 0);
    end
    // The first beat may come READY_CYCLES after the write request, and earlier
    // windows are marked invalid.
    write_row(5, 0, row_data(5, 0));
    wait_cycles(READY_CYCLES - 3);
    run_window(16, 0, -1, 1'b1, 1'b0);
    wait_cycles(PRIME_CYCLES);
    write_row(5, 0, row_data(5, 0));
    wait_cycles(READY_CYCLES - 2);
    run_window(16, 0);
    cfg.ro_delay = RO_DELAY_W'(READY_CYCLES - 2);
    write_row(6, 0, row_data(6, 0));
    run_window(16, READY_CYCLES - 2);
    set_window(16, 1);
    write_row(6, 0, row_data(6, 0));
    wait_cycles(READY_CYCLES - 3);
    run_window(16, 1);
    wait_cycles(PRIME_CYCLES);
    test_ready_edge();
  endtask

  // READY
  // meas.ready must fall in the cycle that restarts the prefetch and rise exactly when a
  // window opened at once is integrated, which the windows opened in its first cycle and in
  // the cycle before show.
  task automatic count_to_ready(output int cycles);
    cycles = 0;
    while (!meas_bus.ready && cycles < PRIME_CYCLES) begin
      @(negedge clk);
      noise_inputs();
      cycles++;
    end
  endtask

  task automatic restart_prefetch(input bit by_write);
    if (by_write) begin
      write_row(5, 0, row_data(5, 0));
    end else begin
      @(negedge clk);
      noise_inputs();
      cfg.ftw[2] = cfg.ftw[2] + 32'h0010_0000;
    end
    #0.1;
    if (meas_bus.ready) fail("meas.ready high in the cycle that restarts the prefetch");
  endtask

  task automatic test_ready_edge();
    int cycles;
    set_window(16, 0);
    fill_samples(SAMPLES_RANDOM, 16, 0);
    for (int by_write = 0; by_write < 2; by_write++) begin
      restart_prefetch(by_write[0]);
      count_to_ready(cycles);
      if (cycles != REFILL_CYCLES)
        fail($sformatf(
             "meas.ready rose %0d cycles after the restart, expected %0d", cycles, REFILL_CYCLES));
      wait_cycles(PRIME_CYCLES);
      restart_prefetch(by_write[0]);
      wait_cycles(REFILL_CYCLES - 1);
      run_window(16, 0);
      wait_cycles(PRIME_CYCLES);
      restart_prefetch(by_write[0]);
      wait_cycles(REFILL_CYCLES - 2);
      run_window(16, 0, -1, 1'b1, 1'b0);
      wait_cycles(PRIME_CYCLES);
    end
  endtask

  task automatic test_saturation();
    int unsigned ftw  [NQ];
    int unsigned phase[NQ];
    fill_weights(2);
    load_weights();
    for (int q = 0; q < NQ; q++) begin
      ftw[q]   = 0;
      phase[q] = 32'h2000_0000;
    end
    set_tones(ftw, phase);
    set_window(WEIGHT_DEPTH, 2);
    fill_samples(SAMPLES_CONST, WEIGHT_DEPTH, 0);
    run_window(WEIGHT_DEPTH, 2, -1, 1'b0, 1'b1, 1'b1);
    fill_samples(SAMPLES_CONST, 900, 0);
    set_window(900, 2);
    run_window(900, 2);
  endtask

  task automatic test_burst();
    fill_weights(1);
    load_weights();
    random_tones();
    set_window(1, 0);
    run_burst(20, 1, 0);
    set_window(3, 0);
    run_burst(10, 3, 0);
    set_window(2, 2);
    run_burst(10, 2, 2);
    set_window(9, 5);
    run_burst(6, 9, 5);
  endtask

  // Reset in mid-window and in mid-read drops both; the first cycle after reset
  // takes a read and a MEAS, whose window comes before the prefetch is primed.
  task automatic test_reset();
    longint t_req;
    fill_weights(1);
    load_weights();
    random_tones();
    set_window(100, 0);
    fill_samples(SAMPLES_RANDOM, 100, 0);
    run_window(100, 0);

    win_end_cycles.delete();
    iq_cycles.delete();
    rvalid_cycles.delete();
    @(negedge clk);
    meas_bus.meas = 1'b1;
    @(negedge clk);
    meas_bus.meas = 1'b0;
    wt_bus.req = 1'b0;
    repeat (50) @(negedge clk) noise_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk) noise_inputs();
    if (win_end_cycles.size() != 0 || iq_cycles.size() != 0 || rvalid_cycles.size() != 0)
      fail("a window or read cut by reset still answered");
    rst_n = 1'b1;
    wt_bus.req = 1'b1;
    wt_bus.we = 1'b0;
    wt_bus.qubit = QW'(6);
    wt_bus.row = 8'(77);
    t_req = cycle;
    @(negedge clk);
    wt_bus.req = 1'b0;
    repeat (5) @(negedge clk) noise_inputs();
    if (rvalid_cycles.size() != 1 || rvalid_cycles[0] != t_req + READ_LATENCY)
      fail($sformatf("read in the first cycle after reset answered at %p", rvalid_cycles));
    else if (wt_bus.rdata !== row_data(6, 77)) fail("read after reset returned wrong data");
    if (status_bus.adc_missing != 0) fail("adc_missing not cleared by reset");
    if (win_end_cycles.size() != 0 || iq_cycles.size() != 0)
      fail("a window cut by reset closed after the reset");

    rvalid_cycles.delete();
    @(negedge clk);
    wt_bus.req = 1'b1;
    @(negedge clk);
    wt_bus.req = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk) noise_inputs();
    if (rvalid_cycles.size() != 0) fail("a read cut by reset still answered");
    repeat (3) @(negedge clk) noise_inputs();
    run_window(100, 0, -1, 1'b1, 1'b0, 1'b0, -1, 1'b1);
    wait_cycles(PRIME_CYCLES);
    run_window(100, 0);
  endtask

  initial begin
    string name;
    cfg = '0;
    cfg.ro_beats = RO_BEATS_W'(600);
    cfg.ro_delay = RO_DELAY_W'(64);
    idle_inputs();
    if (!$value$plusargs("TEST=%s", name)) name = "accuracy";
    reset_dut();
    case (name)
      "accuracy":   test_accuracy();
      "gaps":       test_gaps();
      "abort":      test_abort();
      "weights":    test_weights();
      "saturation": test_saturation();
      "reset":      test_reset();
      "burst":      test_burst();
      default:      fail({"unknown test ", name});
    endcase
    wait_cycles(10);
    $display("demod %s: %0d readouts checked, worst error %.3g FS (2^%.2f), bound 2^-14", name,
             readouts, worst, worst > 0.0 ? $ln(worst) / $ln(2.0) : -99.0);
    if (worst > DESIGN_BOUND) fail("worst error above the design's own bound of 2^-15 FS");
    if (errors == 0 && readouts > 0) $display("TEST PASSED");
    else begin
      if (readouts == 0) $display("no readout was checked");
      $display("TEST FAILED: %0d errors", errors);
      $error("demod %s failed", name);
    end
    $finish;
  end

endmodule
