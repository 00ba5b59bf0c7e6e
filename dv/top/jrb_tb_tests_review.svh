localparam int FB_CYCLES = jrb_pkg::FB_LATENCY;

// MISSING ADC BEAT
// FTW = 2^30 turns the phase by 1.5 cycles a beat, so a window that slipped by one beat
// would integrate tone 0 with the wrong sign from the gap on.
task automatic test_adc_gap_phase();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] register;
  int gap_window;
  int invalid_before;
  value = default_cal();
  value.ro_beats = 1000;
  value.rep_delay = 2000;
  write_cal_registers(value);
  set_tone_reg(0, 32'h4000_0000, 32'h0765_4321);
  write_weights(value.ro_beats);
  clear_errors();

  // one missing beat after window beat 499 of the second shot
  gap_window = u_plant.window_count + 1;
  u_plant.gap_window = gap_window;
  u_plant.gap_beat = 500;
  job = rb_job(151, 8'hFF, 1, 1, 3);
  job.reset_en = 1;
  push(job);
  `JRB_WAIT_FOR(u_plant.window_count > gap_window, 100000)
  repeat (40) @(posedge clk);
  check(u_plant.capture_window == gap_window && u_plant.capture_beats == 1000,
        "gapped window not captured whole");
  check(!u_plant.capture_valid[500] && u_plant.capture_valid[499] && u_plant.capture_valid[501],
        "the gap is not exactly window beat 500");
  check_window_iq(8'hFF, "gap at beat 500");
  wait_done(100000);
  u_axil.read_ok(REG_MISSED_READOUTS, register);
  check(register == 1, $sformatf("MISSED_READOUTS %0d, expected 1", register));
  u_axil.read_ok(REG_ADC_MISSING, register);
  check(register == 1, $sformatf("ADC_MISSING %0d, expected 1", register));
  u_axil.read_ok(REG_ERR, register);
  check(register == ((1 << ERR_MISSED) | (1 << ERR_ADC)), $sformatf(
        "ERR 0x%0h, expected MISSED and ADC alone", register));
  check(u_sb.reset_beats_seen == 3, $sformatf("%0d reset beats, expected 3", u_sb.reset_beats_seen
        ));
  check(u_sb.feedback_min == FB_CYCLES && u_sb.feedback_max == FB_CYCLES, $sformatf(
        "reset beats %0d to %0d cycles after the last window beat, expected %0d",
        u_sb.feedback_min,
        u_sb.feedback_max,
        FB_CYCLES
        ));
  clear_errors();

  // random single-beat gaps in other windows
  u_plant.gap_window = -1;
  u_plant.gap_percent = 50;
  invalid_before = u_plant.invalid_readouts;
  job = rb_job(152, 8'hFF, 2, 2, 2);
  job.reset_en = 1;
  push(job);
  wait_done(200000);
  u_plant.gap_percent = 0;
  check(u_plant.invalid_readouts > invalid_before, "no window drew a gap");
  u_axil.read_ok(REG_ADC_MISSING, register);
  check(register == u_plant.missing_beats, $sformatf(
        "ADC_MISSING %0d, the plant dropped %0d beats", register, u_plant.missing_beats));
  u_axil.read_ok(REG_MISSED_READOUTS, register);
  check(register == u_plant.invalid_readouts, $sformatf(
        "MISSED_READOUTS %0d, the plant spoiled %0d readouts", register, u_plant.invalid_readouts));
  check(u_sb.feedback_max == FB_CYCLES, $sformatf(
        "a reset beat %0d cycles after the last window beat", u_sb.feedback_max));
  $display("[%0d] %0d of %0d readouts had a missing beat", cycle, u_plant.invalid_readouts,
           u_sb.shots_seen);
endtask

// ABORT WITH A FULL RESULT FIFO
// Jobs of 17, 17 and 13 record beats leave exactly the 17 beats that an eight-group shot
// reserves, so the abort's partial records fill the FIFO and the dropped jobs must wait.
task automatic fill_result_fifo(input int length, input int shots);
  /*verilator no_inline_task*/
  job_desc_t job;
  u_res.hold_low = 1;
  push(rb_job(201, 8'hFF, 1, 1, 1));
  push(rb_job(202, 8'hFF, 1, 1, 1));
  push(rb_job(203, 8'h3F, 1, 1, 1));
  job = rb_job(204, 8'hFF, 2, 1, shots);
  job.len[0] = length;
  job.len[1] = length;
  push(job);
  `JRB_WAIT_FOR(u_sb.state == 1 && u_sb.current.desc.job_id == 204 && u_sb.beat_index > 2, 100000)
endtask

// Jobs that differ only in id and seed take four writes each, so the pushes fit in one shot.
task automatic push_staged(input job_desc_t job, input logic [1:0] expected);
  /*verilator no_inline_task*/
  u_axil.write_ok(REG_JOB_MODE, job_mode_word(job));
  push_only(job, expected);
endtask

task automatic test_abort_full_fifo();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] status;
  logic [1:0] resp;
  int shots_before;
  longint released;
  setup(default_cal());
  clear_errors();
  fill_result_fifo(300, 20);
  shots_before = u_sb.shots_seen;

  // three more jobs fill the queue, a fourth is refused, all inside the running shot
  job = rb_job(205, 8'h0F, 1, 1, 1);
  stage(job);
  for (int i = 0; i < 4; i++) begin
    job.job_id  = 205 + i;
    job.seed_lo = rb_job(205 + i, 8'h0F, 1, 1, 1).seed_lo;
    job.seed_hi = rb_job(205 + i, 8'h0F, 1, 1, 1).seed_hi;
    u_axil.write_ok(REG_JOB_SEED_LO, job.seed_lo);
    u_axil.write_ok(REG_JOB_SEED_HI, job.seed_hi);
    push_staged(job, (i < 3) ? RESP_OKAY : RESP_SLVERR);
  end
  expect_err(ERR_OVERFLOW, "push with four jobs queued");
  check(u_sb.shots_seen == shots_before && u_sb.state == 1,
        "the running shot ended before the abort");
  abort();

  // the running shot ends, its partial records take the room it reserved
  `JRB_WAIT_FOR(u_sb.state == 0, 20000)
  repeat (200) @(posedge clk);
  shots_before = u_sb.shots_seen;
  u_axil.read_ok(REG_STATUS, status);
  check(status[STATUS_BUSY] == 1, $sformatf(
        "STATUS 0x%0h not busy with dropped jobs waiting", status));
  $display("[%0d] STATUS 0x%0h with three dropped jobs waiting for room", cycle, status);

  // a push takes the fourth entry, a fifth is refused, a second abort does nothing
  push(rb_job(209, 8'h03, 1, 1, 1));
  job = rb_job(210, 8'h03, 1, 1, 1);
  stage(job);
  push_only(job, RESP_SLVERR);
  expect_err(ERR_OVERFLOW, "push with three dropped jobs and one new job queued");
  u_axil.write(REG_CTRL, 32'h2, 4'h1, resp);
  check(resp === RESP_OKAY, $sformatf("second ABORT answered %0d", resp));
  repeat (3000) @(posedge clk);
  check(u_sb.shots_seen == shots_before, "a shot started while the dropped jobs wait for room");

  released = cycle;
  u_res.hold_low = 0;
  wait_done(50000);
  check(u_sb.shots_seen == shots_before + 1, $sformatf(
        "%0d shots after the release, expected 1", u_sb.shots_seen - shots_before));
  check(u_sb.shot_start_cycle > released, "job 209 started before the result stream moved");
  check(u_res.records == 9 + 9 + 7 + 9 + 3 + 3, $sformatf("%0d records, expected 40", u_res.records
        ));
endtask

// With the result stream held, a shot starts only when the room it reserves is free on top of
// what the last counted shot of its job still holds. Draining one job's records (17 beats)
// must let the next shot go while the stream is held again.
task automatic test_reserve_room();
  /*verilator no_inline_task*/
  int shots_before;
  int records_before;
  longint start;
  setup(default_cal());
  fill_result_fifo(30, 3);
  for (int i = 0; i < 3; i++) push(rb_job(205 + i, 8'h0F, 1, 1, 1));

  // run until the held stream stops every shot
  do begin
    shots_before = u_sb.shots_seen;
    repeat (3000) @(posedge clk);
  end while (u_sb.shots_seen != shots_before && cycle < 200000);
  check(u_sb.shots_seen == shots_before, "shots kept starting with the result stream held");

  // the eight block records and the job-end record of job 201
  records_before = u_res.records;
  u_res.hold_low = 0;
  while (u_res.records < records_before + 9) @(posedge clk);
  u_res.hold_low = 1;
  start = cycle;
  while (u_sb.shots_seen == shots_before && cycle - start < 5000) @(posedge clk);
  check(u_sb.shots_seen > shots_before, $sformatf(
        "no shot in %0d cycles after 17 beats were freed", cycle - start));

  u_res.hold_low = 0;
  wait_done(50000);
endtask

// TREADY STALLS AROUND THE READOUT
task automatic stall_awg(input int cycles);
  /*verilator no_inline_task*/
  u_awg.hold_low = 1;
  repeat (cycles) @(posedge clk);
  u_awg.hold_low = 0;
endtask

task automatic test_stall_reset_beat();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] register;
  int first_window;
  value = default_cal();
  value.ro_beats = 100;
  setup(value);
  job = rb_job(161, 8'hFF, 1, 1, 3);
  job.len[0] = 6;
  job.reset_en = 1;
  first_window = u_plant.window_count;
  push(job);

  // in the middle of the first window
  `JRB_WAIT_FOR(u_plant.win_open && cycle >= u_plant.win_first + 50, 100000)
  stall_awg(30);

  // over the second reset beat
  `JRB_WAIT_FOR(u_plant.window_count == first_window + 2, 100000)
  repeat (10) @(posedge clk);
  stall_awg(30);

  // over the third shot's MEAS beat
  `JRB_WAIT_FOR(u_sb.shots_seen == 3 && u_sb.state == 1 && u_sb.beat_index >= 2, 100000)
  stall_awg(30);
  wait_done(50000);

  check(u_sb.reset_beats_seen == 3, $sformatf("%0d reset beats, expected 3", u_sb.reset_beats_seen
        ));
  check(u_sb.feedback_min == FB_CYCLES && u_sb.feedback_max == FB_CYCLES, $sformatf(
        "reset beats %0d to %0d cycles after the last window beat, expected %0d",
        u_sb.feedback_min,
        u_sb.feedback_max,
        FB_CYCLES
        ));
  check(u_awg.stall_cycles >= 40, $sformatf(
        "only %0d stall cycles, the stalls missed the beats", u_awg.stall_cycles));
  u_axil.read_ok(REG_AWG_STALLS, register);
  check(register == u_awg.stall_cycles, $sformatf(
        "AWG_STALLS %0d, the bench counted %0d", register, u_awg.stall_cycles));
endtask

// HOLDOFF AFTER RESET
task automatic test_holdoff_after_reset();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [1:0] resp;
  int shots_before;
  longint waited;
  value = default_cal();
  value.rep_delay = 100000;
  u_sb.exact_start = 1;
  u_sb.expect_survival = 1;
  setup(value);
  job = rb_job(171, 8'hFF, 1, 2, 2);
  job.len[0] = 20;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen == 1 && u_sb.state == 1 && u_sb.beat_index > 3, 150000)
  apply_reset(4);

  // the first access out of reset is a PUSH of the reset descriptor
  u_axil.random_order = 0;
  u_axil.immediate = 1;
  u_axil.write(REG_CTRL, 32'h1, 4'h1, resp);
  u_axil.random_order = 1;
  check(resp === RESP_SLVERR, "push of the reset descriptor accepted");
  check(u_axil.aw_cycle == reset_release_cycle, $sformatf(
        "push taken in cycle %0d, reset ended in %0d", u_axil.aw_cycle, reset_release_cycle));
  expect_err(ERR_DESC, "push in the first cycle after reset");

  // the delay is written again after reset, the job comes 2,000 cycles after release
  write_cal_registers(value);
  while (cycle < reset_release_cycle + 2000) @(posedge clk);
  shots_before = u_sb.shots_seen;
  job = rb_job(172, 8'hFF, 1, 1, 1);
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen > shots_before, 120000)
  waited = u_sb.shot_start_cycle - reset_release_cycle;
  check(waited >= 100000, $sformatf(
        "first shot %0d cycles after release, REP_DELAY is 100000", waited));
  $display("[%0d] first shot after reset started %0d cycles after release", cycle, waited);
  wait_done(20000);
endtask

// INTERLEAVED X90 AT LENGTH 1
function automatic void append_ops(ref int ops[$], input int index);
  int decomposition = jrb_c1_dec(index);
  if (decomposition[13:12] >= 1) ops.push_back(decomposition[9:7]);
  if (decomposition[13:12] >= 2) ops.push_back(decomposition[4:2]);
endfunction

function automatic string ops_text(input int ops[$]);
  string text = "";
  foreach (ops[i]) text = {text, $sformatf(" %0d", ops[i])};
  return text;
endfunction

task automatic test_irb_x90();
  /*verilator no_inline_task*/
  job_desc_t job;
  int played[8][$];
  int shot;
  bit in_shot;
  int x90_decomposition;
  u_sb.expect_survival = 1;
  setup(default_cal());
  x90_decomposition = jrb_c1_dec(16);
  check(x90_decomposition == ((1 << 12) | (1 << 7)), $sformatf(
        "C(16) decomposes as 0x%0h, not a lone X90", x90_decomposition));
  job = rb_job(181, 8'hFF, 1, 6, 2);
  job.len[0] = 1;
  job.ilv_en = 1;
  job.ilv_idx = 16;
  push(job);
  shot = 0;
  in_shot = 0;
  while (shot < 12) begin
    longint start = cycle;
    while (!(m_axis_awg_tvalid && m_axis_awg_tready) && cycle - start < 20000) @(posedge clk);
    if (!(m_axis_awg_tvalid && m_axis_awg_tready)) bail("AWG stream silent");
    if (m_axis_awg_tuser) begin
      in_shot = 1;
      for (int q = 0; q < 8; q++) played[q].delete();
    end
    if (in_shot)
      for (int q = 0; q < 8; q++) begin
        int op = m_axis_awg_tdata[8*q+:3];
        if (op != 0 && op != 5) played[q].push_back(op);
      end
    if (in_shot && m_axis_awg_tlast) begin
      int sequence_index = shot / 2;
      for (int g = 0; g < 8; g++) begin
        int unsigned s0, s1, s2, s3;
        chandle lane;
        int first;
        int recovery;
        int expected[$];
        jrb_block_state(job.seed_lo, job.seed_hi, g, 0, sequence_index, s0, s1, s2, s3);
        lane  = jrb_lane_new(0, s0, s1, s2, s3);
        first = jrb_lane_next(lane);
        jrb_lane_free(lane);
        recovery = jrb_c1_inv(jrb_c1_mul(16, first));
        check(recovery == jrb_recovery(0, 1, 16, 1, job.seed_lo, job.seed_hi, g, 0, sequence_index),
              $sformatf(
              "group %0d sequence %0d: recovery differs from jrb_recovery", g, sequence_index));
        append_ops(expected, first);
        append_ops(expected, 16);
        append_ops(expected, recovery);
        check(played[g] == expected, $sformatf(
              "shot %0d qubit %0d: ops%s, expected C(%0d) X90 C(%0d) as%s",
              shot,
              g,
              ops_text(
                  played[g]
              ),
              first,
              recovery,
              ops_text(
                  expected
              )
              ));
      end
      shot++;
      in_shot = 0;
    end
    @(posedge clk);
  end
  wait_done(50000);
endtask

// LENGTH 4096 WITH AN IDENTITY INTERLEAVED GATE AT 4-CYCLE PULSES
task automatic test_irb_4096();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] register;
  value = default_cal();
  value.dur_x90 = 4;
  value.dur_x180 = 4;
  u_sb.expect_survival = 1;
  setup(value);
  clear_errors();
  job = rb_job(191, 8'hFF, 1, 1, 2);
  job.len[0] = 4096;
  job.ilv_en = 1;
  job.ilv_idx = 0;
  push(job);
  wait_done(200000);
  u_axil.read_ok(REG_LATE_OPS, register);
  check(register == 0, $sformatf("%0d late ops", register));
  u_axil.read_ok(REG_ERR, register);
  check(register[ERR_LATE] == 0, $sformatf("ERR 0x%0h has LATE", register));
  check(u_sb.beats_checked > 2 * 4096 * 3, $sformatf(
        "%0d beats for two shots of 4,096 Cliffords", u_sb.beats_checked));
endtask

// WEIGHT ROWS THEN WINDOWS
// Qubit 0 alone is measured and keeps unit weights, so its discrimination holds. The other
// tones integrate the same samples with arbitrary weights, FTW and phase.
function automatic logic [31:0] weight_pattern(input int q, input int n, input int round);
  case ((n + q + round) % 6)
    0: return 32'h8000_7FFF;
    1: return 32'h7FFF_8000;
    2: return {16'(-n * 1311 - q), 16'(n * 977 + round)};
    default: return $urandom;
  endcase
endfunction

task automatic test_weights_window();
  /*verilator no_inline_task*/
  job_desc_t job;
  string path;
  logic [31:0] register;
  int unsigned odd_ftw[4] = '{32'h4000_0000, 32'h7FFF_FFFF, 32'hD555_5555, 32'h0000_0000};
  setup(default_cal());
  clear_errors();
  if ($value$plusargs("DEMOD_DUMP=%s", path)) begin
    demod_fd = $fopen(path, "w");
    check(demod_fd != 0, $sformatf("cannot write %s", path));
  end

  // every word of the window's rows and of the last row, then read back
  for (int q = 1; q < 8; q++) begin
    for (int n = 0; n < int'(cal.ro_beats); n++) write_weight(q, n, weight_pattern(q, n, 0));
    for (int n = 1020; n < 1024; n++) write_weight(q, n, weight_pattern(q, n, 0));
  end
  for (int q = 0; q < 8; q++) begin
    for (int n = 0; n < int'(cal.ro_beats); n++)
    u_axil.read_expect(REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n), weight_shadow[q][n], RESP_OKAY);
    for (int n = 1020; n < 1024; n++)
    if (q > 0)
      u_axil.read_expect(REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n), weight_shadow[q][n], RESP_OKAY);
  end

  for (int round = 0; round < 4; round++) begin
    // new weights, written one word at a time inside each row, and new tones
    if (round > 0)
      for (int q = 1; q < 8; q++)
      for (int n = int'(cal.ro_beats) - 1; n >= 0; n -= 2)
      write_weight(q, n, weight_pattern(q, n, round));
    for (int q = 1; q < 8; q++)
    set_tone_reg(q, (q % 2 == 0) ? odd_ftw[(q/2+round)%4] : $urandom, $urandom);
    for (int q = 1; q < 8; q += 3)
    u_axil.read_expect(REG_WEIGHT0 + 16'(32'h1000 * q + 4 * round), weight_shadow[q][round],
                       RESP_OKAY);
    if (round == 2) begin
      u_plant.gap_window = u_plant.window_count;
      u_plant.gap_beat   = 7;
    end
    job = rb_job(221 + round, 8'h01, 1, 1, 1);
    push(job);
    wait_done(50000);
    check(u_plant.capture_beats == int'(cal.ro_beats), "window not captured whole");
    check_window_iq(8'hFF, $sformatf("round %0d", round));
  end
  u_plant.gap_window = -1;
  u_axil.read_ok(REG_ERR, register);
  check(register == ((1 << ERR_MISSED) | (1 << ERR_ADC)), $sformatf(
        "ERR 0x%0h, expected MISSED and ADC from the gapped round", register));

  // a near full-scale tone over a 1,000-beat window, the accuracy case
  begin
    cal_t value = default_cal();
    value.ro_beats = 1000;
    u_plant.configure(int'(seed), 0.0, 2000.0, 8.0);
    write_cal_registers(value);
    for (int n = 0; n < 1000; n++) begin
      write_weight(0, n, 32'h0000_7FFF);
      write_weight(1, n, weight_pattern(1, n, 4));
    end
    job = rb_job(225, 8'h01, 1, 1, 1);
    push(job);
    wait_done(50000);
    check(u_plant.capture_beats == 1000, "long window not captured whole");
    check_window_iq(8'h03, "full scale");
  end
endtask

// NOISY RB FOR THE DECAY FIT
// Writes the pulses each group plays in every block, so the fit can tell the draw of
// sequences from the draw of errors.
task automatic dump_block_pulses();
  /*verilator no_inline_task*/
  int seen = u_sb.shots_seen;
  forever begin
    @(posedge clk);
    if (u_sb.shots_seen == seen) continue;
    seen = u_sb.shots_seen;
    if (u_res.dump_fd == 0 || jrb_shot_num(u_sb.current.model) != 0) continue;
    for (int g = 0; g < 8; g++) begin
      int pulses = 0;
      for (int i = 0; i < jrb_shot_ncliff(u_sb.current.model, g); i++) begin
        int decomposition = jrb_c1_dec(jrb_shot_cliff(u_sb.current.model, g, i));
        pulses += decomposition[13:12];
      end
      $fdisplay(u_res.dump_fd, "pulses %0d %0d %0d", jrb_shot_length(u_sb.current.model), g,
                pulses);
    end
  end
endtask

// Short windows and a 16-cycle delay keep the shot overhead near 40 cycles, because the
// fit needs about 20,000 readouts a length to pin the decay to 3% (one sigma).
task automatic test_rb1_decay();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  string path;
  real rate;
  int lengths[6] = '{2, 5, 9, 14, 22, 40};
  if (!$value$plusargs("RATE=%f", rate)) rate = 0.1;
  value = default_cal();
  value.ro_delay = 2;
  value.ro_beats = 8;
  value.rep_delay = 16;
  u_res.ready_percent = 90;
  u_awg.ready_percent = 98;
  setup(value);
  if ($value$plusargs("RECORD_DUMP=%s", path)) begin
    u_res.dump_fd = $fopen(path, "w");
    check(u_res.dump_fd != 0, $sformatf("cannot write %s", path));
    $fdisplay(u_res.dump_fd, "rate %.6f", rate);
  end
  u_plant.set_rate(rate);
  job = rb_job(231, 8'hFF, 6, 48, 50);
  foreach (lengths[i]) job.len[i] = lengths[i];
  push(job);
  fork
    dump_block_pulses();
  join_none
  wait_done(2200000);
  disable fork;
  check(u_plant.injected() > 0, "noisy plant injected no error");
  check(u_res.records == 6 * 48 * 8 + 1, $sformatf("%0d records", u_res.records));
endtask
