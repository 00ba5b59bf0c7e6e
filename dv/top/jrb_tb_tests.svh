// Waits for a condition or ends the test.
`define JRB_WAIT_FOR(condition, limit) \
  begin \
    longint waited = 0; \
    while (!(condition) && waited < (limit)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(condition)) bail(`"timed out waiting for condition`"); \
  end

// END TO END
task automatic test_rb1_e2e();
  /*verilator no_inline_task*/
  job_desc_t plain;
  job_desc_t interleaved;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 85;
  u_res.ready_percent  = 70;
  setup(default_cal());
  clear_errors();
  u_axil.write_ok(REG_IRQ_MASK, 32'h7);

  plain = rb_job(11, 8'hFF, 3, 2, 2);
  push(plain);

  interleaved = rb_job(12, 8'hFF, 2, 1, 2);
  interleaved.ilv_en = 1;
  interleaved.ilv_idx = 17;
  interleaved.reset_en = 1;
  interleaved.qmap = {8'h00, 3'd0, 3'd1, 3'd2, 3'd3, 3'd4, 3'd5, 3'd6, 3'd7};
  push(interleaved);

  wait_done(200000);
  begin
    logic [31:0] value;
    u_axil.read_ok(REG_ERR, value);
    check(value == 0, $sformatf("ERR 0x%0h after clean jobs", value));
    u_axil.read_ok(REG_IRQ_STATUS, value);
    check(value[0] == 1, $sformatf("IRQ_STATUS 0x%0h lacks job done", value));
    check(irq == 1, "irq low with job done enabled");
    u_axil.write_ok(REG_IRQ_STATUS, 32'h1);
    u_axil.read_ok(REG_IRQ_STATUS, value);
    check(value[0] == 0, "job done not cleared by W1C");
  end
endtask

// Noisy plant with active reset, stalls and backpressure.
task automatic test_rb1_noise();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_awg.ready_percent = 70;
  u_res.ready_percent = 60;
  u_plant.set_rate(0.03);
  setup(default_cal());
  job = rb_job(21, 8'hFF, 3, 2, 3);
  job.reset_en = 1;
  push(job);
  wait_done(300000);
  check(u_plant.injected() > 0, "noisy plant injected no error");
  check(u_sb.reset_beats_seen == u_sb.shots_seen, "not every shot had its reset beat");
endtask

// REFUSALS
task automatic refuse_desc(input job_desc_t job, input string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  check(u_sb.model_refuses(job), $sformatf("model accepts the descriptor meant as bad: %s", what));
  stage(job);
  push_only(job, RESP_SLVERR);
  expect_err(ERR_DESC, what);
  u_axil.read_ok(REG_STATUS, status);
  check(status == 0, $sformatf("%s: STATUS 0x%0h after a refused push", what, status));
endtask

task automatic test_slverr();
  /*verilator no_inline_task*/
  job_desc_t good;
  job_desc_t bad;
  logic [31:0] value;
  logic [1:0] resp;
  logic [15:0] unmapped[7] = '{16'h01C, 16'h080, 16'h11C, 16'h1A0, 16'h210, 16'h400, 16'h7FFC};
  int unsigned out_of_range[3] = '{0, 3, 256};
  setup(default_cal());
  clear_errors();

  // identity and resets
  u_axil.read_expect(REG_ID, ID_VALUE, RESP_OKAY);
  u_axil.read_expect(REG_VERSION, VERSION_VALUE, RESP_OKAY);

  // unmapped addresses
  foreach (unmapped[i]) begin
    logic [15:0] address = unmapped[i];
    u_axil.read(address, value, resp);
    check(resp === RESP_SLVERR, $sformatf("read of unmapped 0x%0h answered %0d", address, resp));
    expect_err(ERR_ADDR, $sformatf("read 0x%0h", address));
    u_axil.write(address, 32'hFFFF_FFFF, 4'hF, resp);
    check(resp === RESP_SLVERR, $sformatf("write of unmapped 0x%0h answered %0d", address, resp));
    expect_err(ERR_ADDR, $sformatf("write 0x%0h", address));
  end
  u_axil.read_expect(REG_STATUS, 32'h0, RESP_OKAY);

  // calibration range while idle
  foreach (out_of_range[i]) begin
    int unsigned duration = out_of_range[i];
    u_axil.write_expect(REG_DUR_X90, duration, RESP_SLVERR);
    expect_err(ERR_RANGE, $sformatf("DUR_X90 = %0d", duration));
    u_axil.write_expect(REG_DUR_X180, duration, RESP_SLVERR);
    expect_err(ERR_RANGE, $sformatf("DUR_X180 = %0d", duration));
    u_axil.write_expect(REG_DUR_CZ, duration, RESP_SLVERR);
    expect_err(ERR_RANGE, $sformatf("DUR_CZ = %0d", duration));
  end
  u_axil.read_expect(REG_DUR_X90, cal.dur_x90, RESP_OKAY);
  u_axil.read_expect(REG_DUR_X180, cal.dur_x180, RESP_OKAY);
  u_axil.read_expect(REG_DUR_CZ, cal.dur_cz, RESP_OKAY);
  u_axil.write_expect(REG_RO_BEATS, 0, RESP_SLVERR);
  expect_err(ERR_RANGE, "RO_BEATS = 0");
  u_axil.write_expect(REG_RO_BEATS, 1025, RESP_SLVERR);
  expect_err(ERR_RANGE, "RO_BEATS = 1025");
  u_axil.read_expect(REG_RO_BEATS, cal.ro_beats, RESP_OKAY);

  // the limits themselves are taken
  u_axil.write_ok(REG_DUR_X90, 255);
  u_axil.write_ok(REG_DUR_X90, 4);
  u_axil.write_ok(REG_RO_BEATS, 1024);
  u_axil.write_ok(REG_RO_BEATS, 1);
  u_axil.write_ok(REG_RO_BEATS, cal.ro_beats);
  u_axil.write_ok(REG_DUR_X90, cal.dur_x90);
  u_axil.read_expect(REG_ERR, 0, RESP_OKAY);

  // bad descriptors
  good = rb_job(31, 8'h0F, 2, 1, 1);
  check(!u_sb.model_refuses(good), "model refuses the good descriptor");
  bad = good;
  bad.mode = 1;
  bad.mask = 8'h03;
  bad.ilv_en = 1;
  bad.ilv_idx = 11520;
  refuse_desc(bad, "RB2 interleaved index 11520");
  bad.mask = 8'h13;
  bad.ilv_idx = 11519;
  refuse_desc(bad, "RB2 mask bit 4");
  bad = good;
  bad.mask = 0;
  refuse_desc(bad, "empty mask");
  bad = good;
  bad.mode = 3;
  bad.mask = 8'h11;
  refuse_desc(bad, "pair mask bit 4");
  bad = good;
  bad.nlen = 0;
  refuse_desc(bad, "no lengths");
  bad = good;
  bad.nlen = 17;
  refuse_desc(bad, "17 lengths");
  bad = good;
  bad.len[1] = 0;
  refuse_desc(bad, "used length 0");
  bad = good;
  bad.len[0] = 4097;
  refuse_desc(bad, "length 4097");
  bad = good;
  bad.nseq = 0;
  refuse_desc(bad, "no sequences");
  bad = good;
  bad.nseq = 257;
  refuse_desc(bad, "257 sequences");
  bad = good;
  bad.shots = 0;
  refuse_desc(bad, "no shots");
  bad = good;
  bad.ilv_en = 1;
  bad.ilv_idx = 24;
  refuse_desc(bad, "interleaved index 24");
  bad = good;
  bad.qmap = {8'h00, 3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd1, 3'd1, 3'd0};
  bad.mask = 8'h07;
  refuse_desc(bad, "qubit 1 in two groups");

  // allowed corner descriptors are refused by neither side
  good.qmap = {8'h00, 3'd0, 3'd0, 3'd0, 3'd0, 3'd3, 3'd2, 3'd1, 3'd0};
  good.len[5] = 0;
  good.ilv_en = 0;
  good.ilv_idx = 30;
  check(!u_sb.model_refuses(good), "model refuses duplicates in disabled groups");

  // calibration and weights while busy
  good.shots = 40;
  good.nseq  = 4;
  push(good);
  u_axil.write_expect(REG_DUR_X90, 7, RESP_SLVERR);
  expect_err(ERR_BUSY, "DUR_X90 while busy");
  u_axil.write_expect(REG_REP_DELAY, 999, RESP_SLVERR);
  expect_err(ERR_BUSY, "REP_DELAY while busy");
  u_axil.write_expect(REG_DISC_THRESH0 + 4, 5, RESP_SLVERR);
  expect_err(ERR_BUSY, "DISC_THRESH while busy");
  u_axil.write_expect(REG_WEIGHT0 + 16'h1004, 32'h1234_5678, RESP_SLVERR);
  expect_err(ERR_BUSY, "weight write while busy");
  u_axil.read(REG_WEIGHT0 + 16'h1004, value, resp);
  check(resp === RESP_SLVERR, $sformatf("weight read while busy answered %0d", resp));
  expect_err(ERR_BUSY, "weight read while busy");
  u_axil.read_expect(REG_DUR_X90, cal.dur_x90, RESP_OKAY);
  u_axil.read_expect(REG_REP_DELAY, cal.rep_delay, RESP_OKAY);

  // queue overflow: the running job holds its entry
  for (int i = 0; i < 3; i++) begin
    job_desc_t more = rb_job(40 + i, 8'h01, 1, 1, 1);
    push(more);
  end
  u_axil.read_ok(REG_STATUS, value);
  check(value[0] == 1, $sformatf("STATUS 0x%0h not busy with four jobs", value));
  bad = rb_job(49, 8'h01, 1, 1, 1);
  stage(bad);
  push_only(bad, RESP_SLVERR);
  expect_err(ERR_OVERFLOW, "fifth push");

  // abort clears the queue, so the refused job must not appear in the records
  abort();
  wait_done(100000);
  u_axil.read_expect(REG_DUR_X90, cal.dur_x90, RESP_OKAY);
  u_axil.read_expect(REG_WEIGHT0 + 16'h1004, 32'h0000_7FFF, RESP_OKAY);
endtask

// LENGTH LIMITS
task automatic test_len_edges();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());
  job = rb_job(51, 8'hFF, 2, 1, 1);
  job.len[0] = 1;
  job.len[1] = 4096;
  push(job);
  wait_done(300000);
  begin
    logic [31:0] late;
    u_axil.read_ok(REG_LATE_OPS, late);
    check(late == 0, $sformatf("%0d late ops at length 4096", late));
  end
endtask

// INTERLEAVED IDENTITY
task automatic test_ilv_identity();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  setup(default_cal());
  job = rb_job(61, 8'hFF, 3, 2, 2);
  job.ilv_en = 1;
  job.ilv_idx = 0;
  job.len[2] = 60;
  push(job);
  wait_done(200000);
  begin
    logic [31:0] late;
    u_axil.read_ok(REG_LATE_OPS, late);
    check(late == 0, $sformatf("%0d late ops with an identity interleaved gate", late));
  end
endtask

// BACK-TO-BACK JOBS
task automatic test_back_to_back();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.exact_start = 1;
  u_sb.expect_survival = 1;
  setup(default_cal());
  for (int i = 0; i < 3; i++) begin
    job = rb_job(70 + i, (i == 1) ? 8'h5A : 8'hFF, 2, 1, 2);
    job.reset_en = (i == 2);
    push(job);
  end
  wait_done(200000);
endtask

// ABORT
// Idle abort restarts the holdoff only.
task automatic test_abort_idle();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  setup(default_cal());
  repeat (300) @(posedge clk);
  abort();
  repeat (20) @(posedge clk);
  job = rb_job(81, 8'hFF, 1, 1, 2);
  push(job);
  wait_done(50000);
  abort();
  abort();
  job = rb_job(87, 8'h0F, 1, 1, 1);
  push(job);
  wait_done(50000);
endtask

task automatic test_abort();
  /*verilator no_inline_task*/
  job_desc_t job;
  int base;
  logic [31:0] missed_before;
  u_sb.expect_survival = 1;
  setup(default_cal());

  // during gates
  job = rb_job(82, 8'hFF, 2, 2, 3);
  job.len[0] = 40;
  job.len[1] = 80;
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 4 && u_sb.state == 1 && u_sb.beat_index > 20, 100000)
  abort();
  check(in_gates(abort_cycle), "abort meant for the gates landed outside them");
  wait_done(50000);

  // during a window
  job = rb_job(83, 8'hFF, 1, 1, 3);
  job.len[0] = 10;
  base = u_sb.shots_seen;
  u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 2 && u_plant.win_open, 100000)
  abort_in_window(5, "abort in the second window");
  wait_done(50000);
  check_missed(missed_before, 1, "abort in the second window");

  // next job's first shot already issued
  job = rb_job(84, 8'hFF, 1, 1, 2);
  job.len[0] = 30;
  push(job);
  job = rb_job(85, 8'hFF, 1, 1, 2);
  push(job);
  `JRB_WAIT_FOR(
      u_sb.state == 1 && u_sb.current.desc.job_id == 84 && u_sb.current_done && u_sb.beat_index > 5,
      100000)
  abort();
  wait_done(50000);

  // a later job runs exactly as the model says
  job = rb_job(86, 8'hFF, 2, 1, 2);
  push(job);
  wait_done(50000);
endtask

// RESET
task automatic test_reset();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] value;
  logic [1:0] resp;
  u_res.ready_percent = 50;
  setup(default_cal());

  // in mid-job
  job = rb_job(91, 8'hFF, 2, 2, 2);
  job.len[1] = 40;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= 2 && u_sb.state == 1, 100000)
  apply_reset(5);

  // an access in the first cycle out of reset reads reset values
  u_axil.random_order = 0;
  u_axil.immediate = 2;
  fork
    u_axil.read_expect(REG_REP_DELAY, 166667, RESP_OKAY);
    begin
      u_axil.write(REG_CTRL, 32'h1, 4'h1, resp);
      check(resp === RESP_SLVERR, "push of the reset descriptor accepted");
    end
  join
  u_axil.random_order = 1;
  check(u_axil.ar_cycle == u_sb.last_end, $sformatf(
        "read address taken in cycle %0d, reset ended in %0d", u_axil.ar_cycle, u_sb.last_end));
  check(u_axil.aw_cycle == u_sb.last_end, $sformatf(
        "write address taken in cycle %0d, reset ended in %0d", u_axil.aw_cycle, u_sb.last_end));
  expect_err(ERR_DESC, "push after reset");
  u_axil.read_expect(REG_JOB_QMAP, QMAP_RESET, RESP_OKAY);
  u_axil.read_expect(REG_DUR_X90, 8, RESP_OKAY);
  u_axil.read_expect(REG_ERR, 0, RESP_OKAY);

  // the holdoff runs a full REP_DELAY from reset; the weights survive reset
  begin
    cal_t slow = default_cal();
    slow.rep_delay = 700;
    write_cal_registers(slow);
  end
  u_axil.read_expect(REG_WEIGHT0 + 16'h300C, 32'h0000_7FFF, RESP_OKAY);
  job = rb_job(92, 8'hFF, 2, 1, 2);
  push(job);

  // in mid-record
  // TREADY is dropped once a block record's first beat is taken. The handshake of this
  // edge may already have closed the record, so the stop is retried on the next one.
  begin
    int tries = 0;
    int records_before;
    do begin
      u_res.hold_low = 0;
      `JRB_WAIT_FOR(u_res.record.size() == 1 && u_res.record[0][63:60] == 1, 100000)
      u_res.hold_low = 1;
      @(negedge clk);
      tries++;
    end while (u_res.record.size() != 1 && tries < 8);
    check(u_res.record.size() == 1, "result stream not stopped after the first beat of a record");
    repeat (10) @(negedge clk);
    check(m_axis_res_tvalid && u_res.record.size() == 1,
          "second beat of the record not held while TREADY is low");
    apply_reset(3);
    u_res.hold_low = 0;
    check(u_res.cut_records == 1, $sformatf(
          "%0d records cut by reset, expected 1", u_res.cut_records));
    records_before = u_res.records;
    write_cal_registers(default_cal());
    job = rb_job(93, 8'hFF, 2, 1, 2);
    push(job);
    wait_done(100000);
    check(u_res.records - records_before == 2 * 8 + 1, $sformatf(
          "%0d whole records after reset, expected %0d", u_res.records - records_before, 2 * 8 + 1
          ));
    check(u_res.record.size() == 0, "a record is left open after the last job");
  end
endtask

// RESULT STREAM HELD
task automatic test_res_hold();
  /*verilator no_inline_task*/
  job_desc_t job;
  longint held_from;
  setup(default_cal());
  u_res.hold_low = 1;
  job = rb_job(101, 8'hFF, 4, 4, 1);
  push(job);
  held_from = cycle;
  while (cycle - held_from < 30000 && u_sb.shots_seen < 16) @(posedge clk);
  check(u_sb.shots_seen < 16, "every shot ran with the result stream held low");
  repeat (3000) @(posedge clk);
  $display("[%0d] releasing the result stream after %0d shots", cycle, u_sb.shots_seen);
  u_res.hold_low = 0;
  u_res.ready_percent = 80;
  wait_done(100000);
  check(u_res.records == 16 * 8 + 1, $sformatf(
        "%0d records, expected %0d", u_res.records, 16 * 8 + 1));
endtask

// ADC STOPS
task automatic test_adc_stop();
  /*verilator no_inline_task*/
  job_desc_t job;
  int base;
  logic [31:0] value;
  setup(default_cal());
  clear_errors();

  // in mid-window, resumes afterwards
  u_plant.stop_window = u_plant.window_count + 1;
  u_plant.stop_beat = 10;
  u_plant.resume_after = 1;
  job = rb_job(111, 8'hFF, 1, 1, 3);
  job.reset_en = 1;
  push(job);
  wait_done(50000);
  u_axil.read_ok(REG_ADC_MISSING, value);
  check(value == cal.ro_beats - 10, $sformatf(
        "ADC_MISSING %0d, expected %0d", value, cal.ro_beats - 10));
  u_axil.read_ok(REG_MISSED_READOUTS, value);
  check(value == 1, $sformatf("MISSED_READOUTS %0d, expected 1", value));
  u_axil.read_ok(REG_ERR, value);
  check(value[ERR_ADC] == 1, $sformatf("ERR 0x%0h lacks ADC", value));
  clear_errors();

  // stops for good, then abort inside the window
  u_plant.stop_window = u_plant.window_count + 1;
  u_plant.stop_beat = 4;
  u_plant.resume_after = 0;
  job = rb_job(112, 8'hFF, 1, 1, 4);
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 2 && u_plant.win_open, 100000)
  abort_in_window(8, "abort after the ADC stopped");
  wait_done(50000);
  check(u_plant.ro_invalid == 1, "readout with the ADC stopped not reported invalid");
  u_plant.adc_stopped = 0;
  u_plant.stop_window = -1;

  job = rb_job(113, 8'hFF, 1, 1, 2);
  push(job);
  wait_done(50000);
endtask

// WEIGHT WINDOW
// Every word of two rows on two tones, written back to back and read back.
task automatic test_weights();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] pattern;
  setup(default_cal());
  clear_errors();
  for (int q = 0; q < 8; q += 5)
    for (int n = 0; n < 8; n++) begin
      pattern = {16'(n * 4099 + q), 16'(32767 - n * 3 - q)};
      u_axil.write_ok(REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n), pattern);
    end
  for (int q = 0; q < 8; q += 5)
    for (int n = 0; n < 8; n++) begin
      pattern = {16'(n * 4099 + q), 16'(32767 - n * 3 - q)};
      u_axil.read_expect(REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n), pattern, RESP_OKAY);
    end
  u_axil.read_ok(REG_ERR, value);
  check(value == 0, $sformatf("ERR 0x%0h after weight accesses", value));

  // slow writes, one at a time
  for (int n = 0; n < 8; n++) begin
    repeat (20) @(posedge clk);
    u_axil.write_ok(REG_WEIGHT0 + 16'h2000 + 16'(4 * n), 32'h0000_7FFF);
  end
  for (int n = 0; n < 8; n++)
    u_axil.read_expect(REG_WEIGHT0 + 16'h2000 + 16'(4 * n), 32'h7FFF, RESP_OKAY);
  write_weights(cal.ro_beats);
endtask

// ASSIGNMENT
task automatic test_assign();
  /*verilator no_inline_task*/
  job_desc_t job;
  setup(default_cal());
  job = rb_job(121, 8'hFF, 1, 3, 1);
  job.mode = 2;
  push(job);
  wait_done(100000);
  job = rb_job(122, 8'h3C, 1, 2, 2);
  job.mode = 2;
  job.reset_en = 1;
  push(job);
  wait_done(100000);

  // pairs, crossing map
  job = rb_job(123, 8'h0F, 1, 1, 1);
  job.mode = 3;
  job.qmap = {8'h00, 3'd3, 3'd7, 3'd2, 3'd6, 3'd1, 3'd5, 3'd0, 3'd4};
  push(job);
  wait_done(100000);
endtask

// FEEDBACK LATENCY
task automatic test_feedback();
  /*verilator no_inline_task*/
  job_desc_t job;
  setup(default_cal());
  u_plant.set_rate(0.05);
  job = rb_job(131, 8'hFF, 1, 2, 2);
  job.mode = 2;
  job.reset_en = 1;
  push(job);
  job = rb_job(132, 8'hFF, 2, 1, 2);
  job.reset_en = 1;
  push(job);
  wait_done(100000);
  check(u_sb.feedback_max >= 0, "no reset beat seen");
  check(u_sb.feedback_max <= 40, $sformatf(
        "feedback latency %0d cycles, above 40", u_sb.feedback_max));
  $display("feedback figure: %0d cycles from the last window sample to the reset beat",
           u_sb.feedback_max);
endtask

// WINDOW STRADDLING A QUEUED JOB
task automatic test_straddle();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  u_sb.exact_start = 1;
  setup(default_cal());
  job = rb_job(141, 8'hFF, 1, 1, 2);
  job.len[0] = 40;
  push(job);
  job = rb_job(142, 8'hC3, 2, 1, 2);
  stage(job);
  `JRB_WAIT_FOR(u_sb.shots_seen == 2, 100000)
  await_window_beat(3);
  await_write_slot(u_plant.win_first + 3, "push in the last window");
  push_only(job, RESP_OKAY);
  u_axil.random_order = 1;
  check(u_axil.b_cycle == u_plant.win_first + 3 && u_plant.win_open,
        "the second push did not land in the window");
  wait_done(100000);
endtask

task automatic run_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_rb1_e2e": test_rb1_e2e();
    "top_rb1_noise": test_rb1_noise();
    "top_rb2_e2e": test_rb2_e2e();
    "top_rb2_cross": test_rb2_cross();
    "top_rb2_ilv_identity": test_rb2_ilv_identity();
    "top_rb2_ilv_cz": test_rb2_ilv_cz();
    "top_rb2_rejection_boundary": test_rb2_rejection_boundary();
    "top_rb2_backpressure": test_rb2_backpressure();
    "top_rb2_active_reset": test_rb2_active_reset();
    "top_rb2_noise_free": test_rb2_noise_free();
    "top_rb2_mixed": test_rb2_mixed();
    "top_rb2_abort": test_rb2_abort();
    "top_rb2_fast_4096": test_rb2_fast_4096();
    "top_rb2_random": test_rb2_random();
    "top_rb2_ilv_one_sided": test_rb2_ilv_one_sided();
    "top_rb2_reset": test_rb2_reset();
    "top_rb2_abort_random": test_rb2_abort_random();
    "top_rb2_res_hold": test_rb2_res_hold();
    "top_slverr": test_slverr();
    "top_len_edges": test_len_edges();
    "top_ilv_identity": test_ilv_identity();
    "top_back_to_back": test_back_to_back();
    "top_abort": test_abort();
    "top_abort_idle": test_abort_idle();
    "top_weights": test_weights();
    "top_reset": test_reset();
    "top_res_hold": test_res_hold();
    "top_adc_stop": test_adc_stop();
    "top_assign": test_assign();
    "top_assign_banks": test_assign_banks();
    "top_feedback": test_feedback();
    "top_straddle": test_straddle();
    "top_mixed_modes": test_mixed_modes();
    "top_adc_gap_phase": test_adc_gap_phase();
    "top_abort_full_fifo": test_abort_full_fifo();
    "top_reserve_room": test_reserve_room();
    "top_stall_reset_beat": test_stall_reset_beat();
    "top_holdoff_after_reset": test_holdoff_after_reset();
    "top_irb_x90": test_irb_x90();
    "top_irb_4096": test_irb_4096();
    "top_weights_window": test_weights_window();
    "top_rb1_decay": test_rb1_decay();
    "top_rb2_decay": test_rb2_decay();
    "top_irb1_extra": test_irb1_extra();
    "top_irb2_cz": test_irb2_cz();
    "top_abort_long_readout": test_abort_long_readout();
    "top_abort_sweep": test_abort_sweep();
    "top_reset_sweep": test_reset_sweep();
    "top_abort_random": test_abort_random();
    "top_ro_windows": test_ro_windows();
    "top_edges": test_edges();
    "top_rejection_boundary": test_rejection_boundary();
    "top_refill_start": test_refill_start();
    "top_regs_readback": test_regs_readback();
    "top_axil_overlap": test_axil_overlap();
    "top_plan_mode_pairs": test_plan_mode_pairs();
    "top_plan_rb2_cz_stall": test_plan_rb2_cz_stall();
    "top_plan_assign_third": test_plan_assign_third();
    "top_plan_reset_modes": test_plan_reset_modes();
    "top_plan_refusals": test_plan_refusals();
    "top_plan_records": test_plan_records();
    "top_plan_saturation": test_plan_saturation();
    "top_plan_fifo_full": test_plan_fifo_full();
    "top_meet_latency": test_meet_latency();
    "top_meet_weights": test_meet_weights();
    "top_meet_push_read": test_meet_push_read();
    "top_meet_window": test_meet_window();
    "top_meet_reset_weights": test_meet_reset_weights();
    "top_meet_regs": test_meet_regs();
    "top_meet_idle_edge": test_meet_idle_edge();
    "top_meet_status": test_meet_status();
    "top_meet_busy_lag": test_meet_busy_lag();
    "top_meet_abort_unwinding": test_meet_abort_unwinding();
    "top_meet_counter_lag": test_meet_counter_lag();
    "top_meet_abort_first_beat": test_meet_abort_first_beat();
    "top_meet_push_retire": test_meet_push_retire();
    "top_meet_refill_limits": test_meet_refill_limits();
    "top_meet_adc_lag": test_meet_adc_lag();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
