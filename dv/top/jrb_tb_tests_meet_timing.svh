// PUSH MEETING A RETIRE
// Four one-shot jobs fill the queue, the first with a long sequence, and a fifth PUSH is aimed
// at each cycle around the first job's retire. The retire follows the writing of the job's
// job-end record and has no cycle of its own at the ports, so the sweep is placed around the
// cycle the job-end beat is first presented, measured in a first pass. Every pass runs jobs of
// the same shape from an idle engine with the result stream ready, so the retire keeps its
// distance to that beat. A PUSH up to the retire cycle is refused with OVERFLOW alone and queues
// nothing, and every later one is accepted and runs.
localparam int RETIRE_SWEEP = 8;  // PUSH offsets on either side of the job-end beat
localparam int RETIRE_LENGTH = 60;  // Cliffords of the first job

function automatic job_desc_t retire_job(input int id, input int length);
  job_desc_t job = rb_job(id, 8'h01, 1, 1, 1);
  job.len[0] = length;
  return job;
endfunction

// Stages a job that differs from the staged one only in its id, seed and length.
task automatic restage_retire_job(input job_desc_t job);
  /*verilator no_inline_task*/
  u_axil.write_ok(REG_JOB_MODE, job_mode_word(job));
  u_axil.write_ok(REG_JOB_SEED_LO, job.seed_lo);
  u_axil.write_ok(REG_JOB_SEED_HI, job.seed_hi);
  u_axil.write_ok(REG_JOB_LEN0, job.len[0]);
endtask

// One pass. With aim set, the fifth PUSH takes effect lag + offset cycles after the first
// job's last window beat. The job-end beat is returned as cycles after that window beat.
task automatic retire_pass(input int pass, input bit aim, input longint lag, input int offset,
                           output longint jobend_lag, output logic [1:0] resp);
  /*verilator no_inline_task*/
  job_desc_t jobs[5];
  longint jobend;
  longint window_last;
  longint push_cycle;
  logic [31:0] status;
  logic [31:0] err;
  int base;
  string label;
  label = aim ? $sformatf("PUSH %0d cycles after the job-end beat", offset) : "first pass";
  for (int i = 0; i < 5; i++) jobs[i] = retire_job(720 + 5 * pass + i, i == 0 ? RETIRE_LENGTH : 1);
  base = u_sb.shots_seen;
  jobend = -1;
  resp = RESP_OKAY;

  // four jobs, then the fifth staged
  push(jobs[0]);
  for (int i = 1; i < 4; i++) begin
    restage_retire_job(jobs[i]);
    push_only(jobs[i], RESP_OKAY);
  end
  restage_retire_job(jobs[4]);
  u_axil.read_ok(REG_STATUS, status);
  check(status[3:1] == 4 && u_sb.shots_seen <= base + 1, $sformatf(
        "%s: STATUS 0x%0h with %0d shots started, expected four jobs and the first running",
        label, status, u_sb.shots_seen - base));

  fork
    while (jobend < 0) begin
      @(posedge clk);
      if (m_axis_res_tvalid && m_axis_res_tdata[63:60] == 4'd3 &&
          m_axis_res_tdata[59:52] == 8'(jobs[0].job_id))
        jobend = cycle;
    end
  join_none

  `JRB_WAIT_FOR(u_sb.shots_seen > base && u_plant.win_open, 20000)
  window_last = u_plant.win_last;
  if (aim) begin
    await_write_slot(window_last + lag + longint'(offset), label);
    u_axil.write(REG_CTRL, 32'h1, 4'h1, resp);
    u_axil.random_order = 1;
    push_cycle = u_axil.b_cycle;
    check(push_cycle == window_last + lag + longint'(offset), $sformatf(
          "%s: PUSH took effect in cycle %0d, aimed at %0d", label, push_cycle,
          window_last + lag + longint'(offset)));
    check(resp === RESP_OKAY || resp === RESP_SLVERR, $sformatf(
          "%s: PUSH answered %0d", label, resp));
    if (resp === RESP_OKAY) u_sb.add_job(jobs[4], push_cycle);
    u_axil.read_ok(REG_ERR, err);
    check(err == (resp === RESP_OKAY ? 0 : 32'h1 << ERR_OVERFLOW), $sformatf(
          "%s: ERR 0x%0h after a PUSH answered %0d", label, err, resp));
    u_axil.write_ok(REG_ERR, err);
  end
  `JRB_WAIT_FOR(jobend >= 0, 20000)
  jobend_lag = jobend - window_last;
  if (aim)
    $display("[%0d] %s: answered %0d, job-end beat %0d cycles after the last window beat",
             cycle, label, resp, jobend_lag);
  wait_done(50000);
  check_idle(label);
endtask

task automatic test_meet_push_retire();
  /*verilator no_inline_task*/
  logic [1:0] resp;
  longint lag;
  longint measured;
  int first_accepted;
  int refused;
  setup(default_cal());
  clear_errors();
  retire_pass(0, 1'b0, 0, 0, lag, resp);
  $display("[%0d] job-end beat of the first job %0d cycles after its last window beat", cycle,
           lag);

  first_accepted = 99;
  refused = 0;
  for (int offset = -RETIRE_SWEEP; offset <= RETIRE_SWEEP; offset++) begin
    string label = $sformatf("PUSH %0d cycles after the job-end beat", offset);
    retire_pass(1 + offset + RETIRE_SWEEP, 1'b1, lag, offset, measured, resp);
    check(measured == lag, $sformatf(
          "%s: job-end beat %0d cycles after the last window beat, %0d in the first pass", label,
          measured, lag));
    if (resp === RESP_OKAY && first_accepted == 99) first_accepted = offset;
    if (resp !== RESP_OKAY) refused++;
    check(!(resp !== RESP_OKAY && first_accepted != 99), $sformatf(
          "%s: refused, though a PUSH %0d cycles after the job-end beat was accepted", label,
          first_accepted));
  end
  $display("[%0d] first PUSH accepted %0d cycles after the job-end beat was presented", cycle,
           first_accepted);
  check(refused > 0 && first_accepted != 99, $sformatf(
        "%0d PUSHes refused and the first accepted at %0d, so the sweep missed the retire",
        refused, first_accepted));
endtask

// FIRST SHOT AFTER A REFILL
// A write that restarts the refill must complete before the PUSH, because calibration and
// weight writes are refused once a job is queued. Each write is followed by the PUSH of an
// assignment job in the first cycle the port takes it, or by a weight read and the PUSH one
// cycle behind it, which then waits for the read's word. The first shot may wait for the refill
// only up to 12 cycles after the write's B (17 with a weight read in the refill), so it must
// start by then or no later than the same PUSH after a write that restarts nothing. A write
// that takes effect in its B cycle restarts the refill there, and ready weights come 10 cycles
// later, so the first shot after an NCO or RO_BEATS write is also presented no earlier than 12
// cycles after the B. The first window must then match the model with the new settings.
localparam int REFILL_LIMIT = 12;
localparam int REFILL_READ_LIMIT = 17;
localparam int REFILL_READ_LAGS = 3;  // weight read 1 to 3 cycles after the write's B

task automatic refill_wait(input logic [15:0] address, input logic [31:0] value,
                           input int read_lag, input int id, input string label,
                           output int wait_cycles);
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] missed_before;
  logic [31:0] missed_after;
  logic [31:0] err;
  logic [1:0] resp;
  logic [1:0] push_resp;
  longint write_cycle;
  int base;
  int window;
  job = ground_job(id);
  stage(job);
  u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
  repeat (cal.rep_delay + 20) @(posedge clk);
  base = u_sb.shots_seen;
  window = u_plant.window_count;

  @(negedge clk);
  u_axil.write_timed(address, value, 0, 0, resp);
  write_cycle = u_axil.b_cycle;
  check(resp === RESP_OKAY, $sformatf("%s: write answered %0d", label, resp));
  fork
    begin
      repeat (read_lag) @(negedge clk);
      u_axil.write_timed(REG_CTRL, 32'h1, 0, 0, push_resp);
      check(push_resp === RESP_OKAY, $sformatf("%s: PUSH answered %0d", label, push_resp));
      if (push_resp === RESP_OKAY) u_sb.add_job(job, u_axil.b_cycle);
    end
    if (read_lag > 0) begin
      logic [31:0] word;
      logic [ 1:0] read_resp;
      repeat (read_lag - 1) @(negedge clk);
      u_axil.read_timed(weight_address(6, 9), word, read_resp);
      check(u_axil.ar_cycle == write_cycle + read_lag, $sformatf(
            "%s: weight read AR in cycle %0d, write B in %0d", label, u_axil.ar_cycle,
            write_cycle));
      check(read_resp === RESP_OKAY && word === weight_shadow[6][9], $sformatf(
            "%s: weight read answered %0d with 0x%0h", label, read_resp, word));
    end
  join
  if (read_lag > 0)
    check(u_axil.b_cycle >= u_axil.r_cycle, $sformatf(
          "%s: PUSH answered in cycle %0d, before the weight read returned its word in %0d",
          label, u_axil.b_cycle, u_axil.r_cycle));
  `JRB_WAIT_FOR(u_sb.shots_seen > base, 5000)
  wait_cycles = int'(u_sb.shot_start_cycle - write_cycle);
  $display("[%0d] %s: PUSH %0d cycles and first shot %0d cycles after the write's B", cycle,
           label, u_axil.b_cycle - write_cycle, wait_cycles);

  // the first window, read back before the second shot
  `JRB_WAIT_FOR(u_plant.window_count > window, 5000)
  repeat (20) @(posedge clk);
  check_window_iq(8'hFF, label);
  check(u_sb.shots_seen == base + 1, $sformatf(
        "%s: the second shot started before the first window was read", label));
  wait_done(50000);
  u_axil.read_ok(REG_MISSED_READOUTS, missed_after);
  check(missed_after == missed_before, $sformatf(
        "%s: MISSED_READOUTS went from %0d to %0d", label, missed_before, missed_after));
  u_axil.read_ok(REG_ERR, err);
  check(err == 0, $sformatf("%s: ERR 0x%0h", label, err));
endtask

task automatic check_refill_wait(input int wait_cycles, input int reference, input int limit,
                                 input bit takes_effect_at_b, input string label);
  /*verilator no_inline_task*/
  int latest;
  latest = reference > limit ? reference : limit;
  check(wait_cycles <= latest, $sformatf(
        "%s: first shot %0d cycles after the write's B, allowed %0d (refill %0d, PUSH alone %0d)",
        label, wait_cycles, latest, limit, reference));
  if (takes_effect_at_b)
    check(wait_cycles >= REFILL_LIMIT, $sformatf(
          "%s: first shot %0d cycles after the write's B, before the refilled weights", label,
          wait_cycles));
endtask

task automatic test_meet_refill_limits();
  /*verilator no_inline_task*/
  cal_t value;
  int plain;
  int with_read[REFILL_READ_LAGS+1];
  int wait_cycles;
  int unsigned word;
  value = default_cal();
  value.rep_delay = 600;
  setup(value);
  write_weights(32);
  clear_errors();

  // a calibration write that restarts nothing, alone and with a weight read behind it
  refill_wait(REG_SETTLE, cal.settle, 0, 760, "SETTLE write", plain);
  for (int lag = 1; lag <= REFILL_READ_LAGS; lag++)
    refill_wait(REG_SETTLE, cal.settle, lag, 760 + lag, $sformatf(
                "SETTLE write, weight read %0d cycles after it", lag), with_read[lag]);

  // tone settings
  word = tone_ftw(3, 24) + 32'h0012_3457;
  tone_ftw_reg[3] = word;
  refill_wait(REG_NCO_FTW0 + 16'(4 * 3), word, 0, 764, "NCO_FTW3 write", wait_cycles);
  check_refill_wait(wait_cycles, plain, REFILL_LIMIT, 1'b1, "NCO_FTW3 write");
  word = tone_phase_reg[5] + 32'h4000_0000;
  tone_phase_reg[5] = word;
  refill_wait(REG_NCO_PHASE0 + 16'(4 * 5), word, 0, 765, "NCO_PHASE5 write", wait_cycles);
  check_refill_wait(wait_cycles, plain, REFILL_LIMIT, 1'b1, "NCO_PHASE5 write");

  // window length, longer and back
  refill_wait(REG_RO_BEATS, 30, 0, 766, "RO_BEATS write of 30", wait_cycles);
  check_refill_wait(wait_cycles, plain, REFILL_LIMIT, 1'b1, "RO_BEATS write of 30");
  refill_wait(REG_RO_BEATS, 24, 0, 767, "RO_BEATS write of 24", wait_cycles);
  check_refill_wait(wait_cycles, plain, REFILL_LIMIT, 1'b1, "RO_BEATS write of 24");

  // one weight word
  weight_shadow[4][17] = 32'h0C00_6100;
  refill_wait(weight_address(4, 17), weight_shadow[4][17], 0, 768, "weight write", wait_cycles);
  check_refill_wait(wait_cycles, plain, REFILL_LIMIT, 1'b0, "weight write");

  // weight reads landing in the refill
  for (int lag = 1; lag <= REFILL_READ_LAGS; lag++) begin
    string label = $sformatf("weight write, weight read %0d cycles after it", lag);
    weight_shadow[4][18] = 32'h0A00_5000 + 32'(lag);
    refill_wait(weight_address(4, 18), weight_shadow[4][18], lag, 768 + lag, label, wait_cycles);
    check_refill_wait(wait_cycles, with_read[lag], REFILL_READ_LIMIT, 1'b0, label);
  end
  word = tone_ftw_reg[3] + 32'h0000_2000;
  tone_ftw_reg[3] = word;
  refill_wait(REG_NCO_FTW0 + 16'(4 * 3), word, 2, 772, "NCO_FTW3 write, read 2 cycles behind",
              wait_cycles);
  check_refill_wait(wait_cycles, with_read[2], REFILL_READ_LIMIT, 1'b1,
                    "NCO_FTW3 write, read 2 cycles behind");
  check_idle("refill limits");
endtask

// ERR.ADC BEHIND ADC_MISSING
// One window beat is missing in each pass, and one read per pass, aimed k cycles after the
// missing beat, samples ADC_MISSING or ERR. The counter is read through an input register, so
// a read whose AR comes in the cycle the counter changes already sees the new count, and
// ERR.ADC, set two cycles after the counter changes, is first seen by a read one cycle later.
localparam int ADC_LAG_SPAN = 24;
localparam int ADC_GAP_BEAT = 6;

task automatic test_meet_adc_lag();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] data;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] missed_before;
  logic [31:0] err;
  logic [1:0] resp;
  longint gap;
  int first_seen[2];
  value = default_cal();
  value.ro_delay = 16;
  setup(value);
  clear_errors();
  first_seen = '{-1, -1};
  for (int target = 0; target < 2; target++)
  for (int k = 0; k <= ADC_LAG_SPAN; k++) begin
    string label = $sformatf("%s read %0d cycles after the missing beat",
                             target == 0 ? "ADC_MISSING" : "ERR", k);
    bit seen;
    u_axil.read_ok(REG_ADC_MISSING, count_before);
    u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
    u_plant.gap_window = u_plant.window_count;
    u_plant.gap_beat = ADC_GAP_BEAT;
    job = rb_job(780 + (ADC_LAG_SPAN + 1) * target + k, 8'h01, 1, 1, 1);
    push(job);
    `JRB_WAIT_FOR(u_plant.win_open, 20000)
    gap = u_plant.win_first + ADC_GAP_BEAT;
    do @(negedge clk); while (cycle < gap + k);
    u_axil.read_timed(target == 0 ? REG_ADC_MISSING : REG_ERR, data, resp);
    check(resp === RESP_OKAY && u_axil.ar_cycle == gap + k, $sformatf(
          "%s: AR in cycle %0d, missing beat in %0d, answered %0d", label, u_axil.ar_cycle, gap,
          resp));
    seen = target == 0 ? data == count_before + 1 : data[ERR_ADC];
    if (target == 0)
      check(data == count_before || data == count_before + 1, $sformatf(
            "%s: ADC_MISSING %0d, %0d before the window", label, data, count_before));
    if (seen && first_seen[target] < 0) first_seen[target] = k;
    check(!(first_seen[target] >= 0 && !seen), $sformatf(
          "%s: not seen, though a read %0d cycles after the missing beat saw it", label,
          first_seen[target]));
    wait_done(20000);
    u_plant.gap_window = -1;
    check(u_plant.capture_beats == int'(cal.ro_beats) && !u_plant.capture_valid[ADC_GAP_BEAT],
          $sformatf("%s: the window lacks its missing beat", label));
    u_axil.read_ok(REG_ADC_MISSING, count_after);
    check(count_after == count_before + 1, $sformatf(
          "%s: ADC_MISSING went from %0d to %0d", label, count_before, count_after));
    check_missed(missed_before, 1, label);
    u_axil.read_ok(REG_ERR, err);
    check(err == ((32'h1 << ERR_ADC) | (32'h1 << ERR_MISSED)), $sformatf(
          "%s: ERR 0x%0h, expected ADC and MISSED", label, err));
    u_axil.write_ok(REG_ERR, err);
  end
  $display("[%0d] the missing beat is first seen %0d cycles after it in ADC_MISSING and %0d in ERR",
           cycle, first_seen[0], first_seen[1]);
  check(first_seen[0] >= 0 && first_seen[1] >= 0,
        "the sweep did not reach the ADC_MISSING or ERR change");
  check(first_seen[1] - first_seen[0] == 1, $sformatf(
        "ERR.ADC first seen %0d cycles after the ADC_MISSING change, expected 1",
        first_seen[1] - first_seen[0]));
endtask
