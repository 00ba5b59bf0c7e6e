// TEST PLAN
// Each test here aims at points of the test plan that the other tests reach only by chance or
// not at all, and requires at its end that the testbench points it aims at were hit.

function automatic void expect_point(input int point, input string what);
  check(u_cover.hits[point] > 0, $sformatf("cover point not hit: %s", what));
endfunction

function automatic string mode_name(input int mode);
  case (mode)
    MODE_RB1: return "RB1";
    MODE_RB2: return "RB2";
    MODE_ASSIGN1: return "ASSIGN1";
    default: return "ASSIGN2";
  endcase
endfunction

// pairs (4, 0), (5, 1), (6, 2) and (7, 3)
localparam int unsigned PLAN_CROSS_QMAP = {3'd3, 3'd7, 3'd2, 3'd6, 3'd1, 3'd5, 3'd0, 3'd4};

// MODE PAIRS BACK TO BACK
// The chain of modes holds each ordered pair once. A job is pushed as soon as the queue has
// room, which is while the job two places ahead still runs, so every job is queued before the
// job ahead of it starts its last shot. The holdoff is exact, as in top_mixed_modes.
localparam int PLAN_CHAIN = 17;

function automatic job_desc_t chain_job(input int id, input int mode, input int step);
  job_desc_t job;
  bit pairs = mode == MODE_RB2 || mode == MODE_ASSIGN2;
  job = rb_job(id, pairs ? 8'h0F : 8'hFF, 2, 1, 1);
  job.mode = mode;
  job.reset_en = step % 3 == 1;
  job.len[0] = 1;
  job.len[1] = 3 + step;
  case (step % 4)
    1: begin
      job.mask = pairs ? 8'h05 : 8'hA5;
      job.qmap = PLAN_CROSS_QMAP;
    end
    2: begin
      job.ilv_en  = mode <= MODE_RB2;
      job.ilv_idx = 0;
    end
    3: begin
      job.ilv_en  = mode <= MODE_RB2;
      job.ilv_idx = (mode == MODE_RB2) ? C2_CZ : 19;
    end
    default: ;
  endcase
  return job;
endfunction

task automatic test_plan_mode_pairs();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] status;
  int modes[PLAN_CHAIN] = '{0, 0, 1, 1, 2, 2, 3, 3, 0, 2, 0, 3, 1, 3, 2, 1, 0};
  int expected_shots;
  value = default_cal();
  value.rep_delay = 128;
  value.settle = 130;
  u_sb.exact_start = 1;
  u_sb.expect_survival = 1;
  setup(value);
  clear_errors();
  expected_shots = 0;
  for (int step = 0; step < PLAN_CHAIN; step++) begin
    job = chain_job(100 + step, modes[step], step);
    expected_shots += mixed_shots(job);
    do u_axil.read_ok(REG_STATUS, status); while (status[3:1] >= 4);
    push(job);
  end
  wait_done(400000);
  check(u_sb.shots_seen == expected_shots, $sformatf(
        "%0d shots, expected %0d", u_sb.shots_seen, expected_shots));
  for (int earlier = 0; earlier < 4; earlier++)
    for (int later = 0; later < 4; later++)
      expect_point(CP_B2B + 4 * earlier + later, $sformatf(
                   "%s then %s back to back", mode_name(earlier), mode_name(later)));
  check_idle("mode chain");
endtask

// CZ PARTNER WAITS UNDER STALLS
// With the CZ interleaved after every random Clifford, the last layer of the Clifford often has
// more ops on one qubit of the pair than on the other, so that qubit's partner is free first
// and waits for the CZ. The model's beats give each wait, and TREADY is held low on the beat
// in the middle of it.
int plan_wait_windows;

function automatic void cz_waits(input chandle model, ref int beats[$]);
  int free_at[8];
  longint unsigned data;
  foreach (free_at[q]) free_at[q] = 0;
  beats.delete();
  for (int t = 0; t < jrb_shot_beats(model); t++) begin
    data = longint'(jrb_shot_beat(model, t));

    // a qubit free before the beat of its CZ waited for its partner
    for (int q = 0; q < 8; q++) begin
      if (data[8*q+:3] == 3'd4 && free_at[q] < t) begin
        int wait_beat = free_at[q] + (t - 1 - free_at[q]) / 2;
        plan_wait_windows++;
        if (wait_beat >= 2) beats.push_back(wait_beat);
      end
    end

    for (int q = 0; q < 8; q++) begin
      case (int'(data[8*q+:3]))
        1, 2: free_at[q] = t + int'(cal.dur_x90);
        3: free_at[q] = t + int'(cal.dur_x180);
        4: free_at[q] = t + int'(cal.dur_cz);
        default: ;
      endcase
    end
  end
  beats.sort();
endfunction

task automatic aim_cz_waits();
  /*verilator no_inline_task*/
  int seen = u_sb.shots_seen;
  int beats[$];
  forever begin
    @(negedge clk);
    if (u_sb.shots_seen == seen) continue;
    seen = u_sb.shots_seen;
    u_awg.aim_beats.delete();
    if (u_sb.current.desc.mode != MODE_RB2) continue;
    cz_waits(u_sb.current.model, beats);
    u_awg.aim_hold = $urandom_range(1, 6);
    foreach (beats[i]) u_awg.aim_beats.push_back(beats[i]);
  end
endtask

task automatic test_plan_rb2_cz_stall();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  u_res.ready_percent  = 70;
  setup(default_cal());
  clear_errors();
  plan_wait_windows = 0;
  fork
    aim_cz_waits();
  join_none
  job = rb2_job(401, 8'h0F, 2, 2, '{3, 10});
  job.ilv_en = 1;
  job.ilv_idx = C2_CZ;
  job.reset_en = 1;
  push(job);
  job = rb2_job(402, 8'h0F, 1, 2, '{6, 1});
  job.qmap = pair_qmap('{3, 4, 7, 0, 1, 6, 2, 5});
  job.ilv_en = 1;
  job.ilv_idx = C2_CZ;
  push(job);
  job = rb2_job(403, 8'h06, 1, 2, '{12});
  push(job);
  wait_done(800000);
  disable fork;
  $display("[%0d] %0d CZ partner waits in the model's beats, %0d held, %0d stall cycles", cycle,
           plan_wait_windows, u_awg.aim_holds, u_awg.stall_cycles);
  check(u_awg.aim_holds >= 40, $sformatf("only %0d stalls inside CZ partner waits",
                                         u_awg.aim_holds));
  check(u_sb.shots_survived_all == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots read all ground", u_sb.shots_survived_all, u_sb.shots_seen));
  rb2_finish(0);
endtask

// THIRD ASSIGNMENT JOB WITH EIGHT GROUPS
// As in top_assign_banks, a long RB shot lets the queue fill with short assignment jobs. The
// second assignment job has one group, so its last shot is issued while the first job's
// records are still queued, and the third job, with eight groups, is then held at fetch
// until the first has retired.
task automatic run_third_held(input int index, input int first_mode, input int fourth_mode);
  /*verilator no_inline_task*/
  job_desc_t jobs[BANK_JOBS];
  int first_shot[BANK_JOBS];
  int last_shot[BANK_JOBS];
  int total_shots;
  longint shot_first[$];
  longint shot_meas[$];
  logic [31:0] status;
  string label;
  int base_id;

  label = $sformatf("variant %0d (first job %s, fourth job %s)", index, mode_name(first_mode),
                    mode_name(fourth_mode));
  base_id = 200 + 8 * index;
  jobs[0] = rb_job(base_id, 8'h01, 1, 1, 1);
  jobs[0].len[0] = 600;
  jobs[1] = bank_assign_job(base_id + 1, first_mode, first_mode == MODE_ASSIGN2 ? 8'h0F : 8'hFF);
  jobs[2] = bank_assign_job(base_id + 2, MODE_ASSIGN1, 8'h01);
  jobs[3] = bank_assign_job(base_id + 3, MODE_ASSIGN1, 8'hFF);
  jobs[4] = bank_assign_job(base_id + 4, fourth_mode, fourth_mode == MODE_ASSIGN2 ? 8'h0F : 8'hFF);
  total_shots = 0;
  for (int j = 0; j < BANK_JOBS; j++) begin
    first_shot[j] = total_shots;
    total_shots += bank_job_shots(jobs[j]);
    last_shot[j] = total_shots - 1;
  end

  fork
    begin
      bit in_packet = 0;
      forever begin
        @(posedge clk);
        if (m_axis_awg_tvalid && !in_packet && m_axis_awg_tuser) shot_first.push_back(cycle);
        if (m_axis_awg_tvalid) in_packet = 1;
        if (m_axis_awg_tvalid && m_axis_awg_tready && m_axis_awg_tlast) begin
          shot_meas.push_back(cycle);
          in_packet = 0;
        end
      end
    end
  join_none

  for (int j = 0; j < BANK_JOBS - 1; j++) push(jobs[j]);
  stage(jobs[BANK_JOBS-1]);
  do u_axil.read_ok(REG_STATUS, status); while (status[3:1] >= 4 && cycle < watchdog_limit);
  push_only(jobs[BANK_JOBS-1], RESP_OKAY);
  wait_done(100000);
  disable fork;

  check(shot_first.size() == total_shots && shot_meas.size() == total_shots, $sformatf(
        "%s: %0d shot starts and %0d MEAS beats, expected %0d",
        label,
        shot_first.size(),
        shot_meas.size(),
        total_shots
        ));
  if (shot_first.size() != total_shots || shot_meas.size() != total_shots) return;

  // The second job's shots end before the first job can retire, so without the fetch rule the
  // third job would be fetched while both are held.
  begin
    longint retire = shot_meas[last_shot[1]] + BANK_STATE_LATENCY + bank_record_beats(jobs[1]);
    check(shot_meas[last_shot[2]] < retire, $sformatf(
          "%s: job %0d ended its shots at %0d, after job %0d could retire at %0d",
          label,
          jobs[2].job_id,
          shot_meas[last_shot[2]],
          jobs[1].job_id,
          retire
          ));
  end

  // fetch rule, as in top_assign_banks
  for (int j = 3; j < BANK_JOBS; j++) begin
    longint earliest = shot_meas[last_shot[j-2]] + BANK_STATE_LATENCY +
        bank_record_beats(jobs[j-2]);
    check(shot_first[first_shot[j]] >= earliest, $sformatf(
          "%s: job %0d started at %0d, job %0d retires after %0d",
          label,
          jobs[j].job_id,
          shot_first[first_shot[j]],
          jobs[j-2].job_id,
          earliest
          ));
  end
  $display("[%0d] %s: job %0d started %0d cycles after job %0d's last MEAS", cycle, label,
           jobs[3].job_id, shot_first[first_shot[3]] - shot_meas[last_shot[2]], jobs[2].job_id);
endtask

task automatic test_plan_assign_third();
  /*verilator no_inline_task*/
  cal_t value;
  value = default_cal();
  value.rep_delay = 0;
  value.settle = 0;
  value.ro_delay = 0;
  value.ro_beats = 1;
  value.dur_x180 = 4;
  setup(value);
  clear_errors();
  run_third_held(0, MODE_ASSIGN2, MODE_ASSIGN1);
  run_third_held(1, MODE_ASSIGN1, MODE_ASSIGN2);
  check_idle("third assignment job");
endtask

// RESET WITH A JOB OF EACH MODE OPEN
// Reset lands while the third shot of a job is in flight. The bench then accesses the port in
// the first cycle out of reset, calibrates again and runs a job of the same mode to the model.
task automatic test_plan_reset_modes();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  int base;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  u_res.ready_percent  = 60;
  value = default_cal();
  setup(value);
  for (int mode = 0; mode < 4; mode++) begin
    bit pairs = mode == MODE_RB2 || mode == MODE_ASSIGN2;
    string label = $sformatf("reset in %s", mode_name(mode));
    job = rb_job(410 + 2 * mode, pairs ? 8'h0F : 8'hFF, 2, 3, 2);
    job.mode = mode;
    job.len[0] = 2;
    job.len[1] = 12;
    job.reset_en = mode % 2;
    base = u_sb.shots_seen;
    push(job);
    `JRB_WAIT_FOR(u_sb.shots_seen >= base + 3 && u_sb.state != 0, 200000)
    apply_reset(2 + mode);
    access_after_reset(mode);
    write_cal_registers(value);
    job = rb_job(411 + 2 * mode, pairs ? 8'h0F : 8'hFF, 1, 1, 2);
    job.mode = mode;
    job.len[0] = 3;
    base = u_sb.shots_seen;
    push(job);
    wait_done(100000);
    check(u_sb.shots_seen > base, $sformatf("%s: no shot after reset", label));
    check_idle(label);
    expect_point(CP_RESET_MID + mode, label);
  end
endtask

// REFUSALS AND A FULL JOB QUEUE
// Each reason alone, in the order of the checks where two apply, and OVERFLOW with DESC
// from one PUSH.
task automatic test_plan_refusals();
  /*verilator no_inline_task*/
  job_desc_t job;
  job_desc_t bad;
  logic [31:0] value;
  logic [1:0] resp;
  setup(default_cal());
  clear_errors();

  // idle
  u_axil.read(16'h01C, value, resp);
  check(resp === RESP_SLVERR, $sformatf("read of unmapped 0x01C answered %0d", resp));
  expect_err(ERR_ADDR, "read of 0x01C");
  u_axil.write(16'h7FFC, 32'h1, 4'hF, resp);
  check(resp === RESP_SLVERR, $sformatf("write of unmapped 0x7FFC answered %0d", resp));
  expect_err(ERR_ADDR, "write of 0x7FFC");
  u_axil.write_expect(REG_DUR_CZ, 3, RESP_SLVERR);
  expect_err(ERR_RANGE, "DUR_CZ = 3");
  u_axil.write_ok(REG_RO_BEATS, 1024);
  u_axil.write(REG_RO_BEATS, 32'h0000_0800, 4'b0010, resp);
  check(resp === RESP_SLVERR, $sformatf("RO_BEATS merged to 2048 answered %0d", resp));
  expect_err(ERR_RANGE, "RO_BEATS byte 1 merged to 2048");
  u_axil.read_expect(REG_RO_BEATS, 1024, RESP_OKAY);
  u_axil.write_ok(REG_RO_BEATS, cal.ro_beats);
  bad = rb_job(420, 8'h00, 1, 1, 1);
  refuse_desc(bad, "empty mask");

  // busy: BUSY before RANGE, ADDR before BUSY
  job = rb_job(421, 8'hFF, 2, 4, 6);
  job.len[1] = 30;
  push(job);
  u_axil.write_expect(REG_DUR_X90, 300, RESP_SLVERR);
  expect_err(ERR_BUSY, "DUR_X90 = 300 while busy");
  u_axil.read(REG_WEIGHT0 + 16'h2010, value, resp);
  check(resp === RESP_SLVERR, $sformatf("weight read while busy answered %0d", resp));
  expect_err(ERR_BUSY, "weight read while busy");
  u_axil.write(16'h0400, 32'h1, 4'hF, resp);
  check(resp === RESP_SLVERR, $sformatf("write of unmapped 0x400 answered %0d", resp));
  expect_err(ERR_ADDR, "write of 0x400 while busy");

  // the running job and three more fill the queue
  for (int i = 0; i < 3; i++) push(rb_job(422 + i, 8'h01, 1, 1, 1));
  u_axil.read_ok(REG_STATUS, value);
  check(value[STATUS_BUSY] == 1 && value[3:1] == 4, $sformatf(
        "STATUS 0x%0h with four jobs queued", value));
  bad = rb_job(426, 8'h01, 1, 1, 1);
  stage(bad);
  push_only(bad, RESP_SLVERR);
  expect_err(ERR_OVERFLOW, "fifth push");
  bad.mask = 0;
  stage(bad);
  push_only(bad, RESP_SLVERR);
  u_axil.read_ok(REG_ERR, value);
  check(value == ((1 << ERR_OVERFLOW) | (1 << ERR_DESC)), $sformatf(
        "ERR 0x%0h after a bad fifth push, expected OVERFLOW and DESC", value));
  u_axil.write_ok(REG_ERR, value);
  u_axil.read_ok(REG_STATUS, value);
  check(value[3:1] == 4, $sformatf("STATUS 0x%0h after the refused pushes", value));

  // an abort that closes a window sets MISSED, which is no refusal
  abort();
  wait_done(100000);
  u_axil.read_expect(REG_DUR_X90, cal.dur_x90, RESP_OKAY);
  u_axil.read_ok(REG_ERR, value);
  check((value & ~(32'h1 << ERR_MISSED)) == 0, $sformatf("ERR 0x%0h after the abort", value));
  expect_point(CP_REFUSE_DESC + ERR_ADDR, "ADDR");
  expect_point(CP_REFUSE_DESC + ERR_BUSY, "BUSY");
  expect_point(CP_REFUSE_DESC + ERR_RANGE, "RANGE");
  expect_point(CP_REFUSE_DESC + ERR_DESC, "DESC");
  expect_point(CP_REFUSE_DESC + ERR_OVERFLOW, "OVERFLOW");
  expect_point(CP_REFUSE_OVERFLOW_DESC, "OVERFLOW and DESC");
  expect_point(CP_JOB_QUEUE_FULL, "four jobs in STATUS");
endtask

// EVERY RECORD TYPE
// The noise-free plant leaves exactly the prepared qubits excited, so the reset beats of an
// ASSIGN2 job flip the first qubit of each pair alone for state 1 and the second for state 2.
task automatic test_plan_records();
  /*verilator no_inline_task*/
  job_desc_t job;
  int base;
  u_sb.expect_survival = 1;
  u_res.ready_percent  = 80;
  setup(default_cal());
  clear_errors();

  // completed jobs
  push(rb_job(430, 8'hFF, 2, 1, 2));
  job = rb_job(431, 8'h5A, 1, 2, 1);
  job.mode = MODE_ASSIGN1;
  job.reset_en = 1;
  push(job);
  job = rb_job(432, 8'h0F, 1, 1, 2);
  job.mode = MODE_ASSIGN2;
  job.reset_en = 1;
  job.qmap = PLAN_CROSS_QMAP;
  push(job);
  wait_done(200000);
  check(u_sb.reset_beats_seen == 2 * 2 + 4 * 2, $sformatf(
        "%0d reset beats, expected %0d", u_sb.reset_beats_seen, 2 * 2 + 4 * 2));
  expect_point(CP_RESET_X180_FIRST, "reset X180 on the first qubit of a pair alone");
  expect_point(CP_RESET_X180_SECOND, "reset X180 on the second qubit of a pair alone");

  // an RB2 job aborted in its gates, with a queued job dropped behind it
  job = rb2_job(433, 8'h0F, 2, 3, '{4, 9});
  base = u_sb.shots_seen;
  push(job);
  push(rb_job(434, 8'h0F, 1, 1, 1));
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 4 && u_sb.state == 1, 200000)
  abort();
  wait_done(100000);

  // assignment jobs aborted after some shots
  job = rb_job(435, 8'h3C, 1, 4, 2);
  job.mode = MODE_ASSIGN1;
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 3 && u_sb.state != 0, 200000)
  abort();
  wait_done(100000);
  job = rb_job(436, 8'h0A, 1, 2, 1);
  job.mode = MODE_ASSIGN2;
  job.reset_en = 1;
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 2 && u_sb.state != 0, 200000)
  abort();
  wait_done(100000);

  expect_point(CP_REC_BLOCK, "block record");
  expect_point(CP_REC_BLOCK_ABORTED, "aborted block record");
  expect_point(CP_REC_ASSIGN1, "single-qubit assignment record");
  expect_point(CP_REC_ASSIGN2, "pair assignment record");
  expect_point(CP_REC_ASSIGN_ABORTED, "aborted assignment record");
  expect_point(CP_REC_JOBEND_DONE, "job-end record, done");
  expect_point(CP_REC_JOBEND_ABORTED, "job-end record, aborted with shots");
  expect_point(CP_REC_JOBEND_DROPPED, "job-end record, dropped");
  check_idle("records");
endtask

// ACCUMULATOR SATURATION
// Every lane at full scale, with tone 0 at a phase of +45 degrees, tone 1 at -45 degrees and
// weights of magnitude sqrt(2) at 45 degrees, so that I of tone 0 and Q of tone 1 pass 2^39
// within 1,000 beats while the other component of each stays near zero. Only qubit 2 is
// measured, and its tone keeps unit weights. Its I and Q then sit near zero, where the model
// and the design may round to different sides of a threshold, so its threshold is set above
// any projection and it always reads 0.
localparam longint PLAN_ACC_MAX = (longint'(1) << 39) - 1;
localparam longint PLAN_ACC_MIN = -(longint'(1) << 39);
localparam int PLAN_SAT_BEATS = 1000;

task automatic check_saturated(input int q, input bit on_q, input string label);
  /*verilator no_inline_task*/
  real model_i;
  real model_q;
  real model_over;
  real model_other;
  real error;
  longint design_i;
  longint design_q;
  longint design_over;
  longint design_other;
  longint wanted;
  model_iq(q, model_i, model_q);
  read_iq(q, design_i, design_q);
  model_over = on_q ? model_q : model_i;
  model_other = on_q ? model_i : model_q;
  design_over = on_q ? design_q : design_i;
  design_other = on_q ? design_i : design_q;
  check(model_over > real'(PLAN_ACC_MAX) || model_over < real'(PLAN_ACC_MIN), $sformatf(
        "%s: tone %0d %s of the model %.4g does not pass 2^39", label, q, on_q ? "Q" : "I",
        model_over));
  wanted = model_over > 0.0 ? PLAN_ACC_MAX : PLAN_ACC_MIN;
  check(design_over == wanted, $sformatf(
        "%s: tone %0d %s %0d, expected the saturated %0d (model %.4g)", label, q,
        on_q ? "Q" : "I", design_over, wanted, model_over));
  error = (real'(design_other) - model_other) / jrb_dm_full_scale();
  if (error < 0.0) error = -error;
  check(error * 16384.0 <= 1.0, $sformatf(
        "%s: tone %0d %s %0d, model %.1f, error %.3g FS", label, q, on_q ? "I" : "Q",
        design_other, model_other, error));
  $display("[%0d] %s: tone %0d %s %0d (model %.4g), the other component %0d (model %.1f)", cycle,
           label, q, on_q ? "Q" : "I", design_over, model_over, design_other, model_other);
endtask

task automatic test_plan_saturation();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] register;
  int levels[2] = '{-2048, 2047};
  value = default_cal();
  value.ro_beats = PLAN_SAT_BEATS;
  value.rep_delay = 2000;
  write_cal_registers(value);
  set_tone_reg(0, 0, 32'h2000_0000);
  set_tone_reg(1, 0, 32'hE000_0000);
  u_axil.write_ok(REG_DISC_COEF0 + 8, 32'h0000_0001);
  u_axil.write_ok(REG_DISC_THRESH0 + 8, 32'h7FFF_FFFF);
  for (int n = 0; n < PLAN_SAT_BEATS; n++) begin
    write_weight(0, n, 32'h7FFF_7FFF);
    write_weight(1, n, 32'h7FFF_7FFF);
    write_weight(2, n, 32'h0000_7FFF);
  end
  clear_errors();
  foreach (levels[i]) begin
    string label = $sformatf("every sample at %0d", levels[i]);
    u_plant.fixed_samples = 1;
    u_plant.fixed_value = levels[i];
    job = rb_job(440 + i, 8'h04, 1, 1, 1);
    job.mode = MODE_ASSIGN1;
    push(job);
    wait_done(100000);
    check_saturated(0, 0, label);
    check_saturated(1, 1, label);
    check_window_iq(8'h04, label);
    u_axil.read_ok(REG_ERR, register);
    check(register == (1 << ERR_SATURATE), $sformatf(
          "%s: ERR 0x%0h, expected SATURATE alone", label, register));
    clear_errors();
  end

  // the same window at half scale stays inside the range and sets nothing
  u_plant.fixed_value = -1024;
  push(rb_job(442, 8'h04, 1, 1, 1));
  wait_done(100000);
  u_plant.fixed_samples = 0;
  check_window_iq(8'h07, "every sample at -1024");
  u_axil.read_ok(REG_ERR, register);
  check(register == 0, $sformatf("ERR 0x%0h after a window inside the range", register));
endtask

// FULL RESULT FIFO
// With the result stream held, four single-shot jobs of 17, 17, 17 and 13 record beats fill
// the 64-beat FIFO exactly and retire. The shot of a fifth job must then wait for room until
// the stream moves.
task automatic test_plan_fifo_full();
  /*verilator no_inline_task*/
  logic [31:0] status;
  int shots_before;
  longint released;
  setup(default_cal());
  clear_errors();
  u_res.hold_low = 1;
  push(rb_job(450, 8'hFF, 1, 1, 1));
  push(rb_job(451, 8'hFF, 1, 1, 1));
  push(rb_job(452, 8'hFF, 1, 1, 1));
  push(rb_job(453, 8'h3F, 1, 1, 1));
  `JRB_WAIT_FOR(u_sb.shots_seen == 4 && u_sb.state == 0, 100000)
  do u_axil.read_ok(REG_STATUS, status); while (status[3:1] != 0 && cycle < watchdog_limit);
  check(status == 0, $sformatf("STATUS 0x%0h with every job retired", status));
  check(u_res.records == 0 && m_axis_res_tvalid, "the held stream took a record or shows none");

  push(rb_job(454, 8'h01, 1, 1, 1));
  shots_before = u_sb.shots_seen;
  repeat (3000) @(posedge clk);
  check(u_sb.shots_seen == shots_before, "a shot started with the result FIFO full");
  u_axil.read_ok(REG_STATUS, status);
  check(status[STATUS_BUSY] == 1 && status[3:1] == 1, $sformatf(
        "STATUS 0x%0h with one job waiting for room", status));

  released = cycle;
  u_res.hold_low = 0;
  wait_done(50000);
  check(u_sb.shots_seen == shots_before + 1, $sformatf(
        "%0d shots after the release, expected 1", u_sb.shots_seen - shots_before));
  check(u_sb.shot_start_cycle > released, "the held shot started before the result stream moved");
  check(u_res.records == 3 * 9 + 7 + 2, $sformatf("%0d records, expected %0d", u_res.records,
                                                  3 * 9 + 7 + 2));
  check_idle("full result FIFO");
endtask
