// SHARED STEPS
function automatic cal_t short_cal(input int rep_delay, input int ro_delay, input int ro_beats);
  cal_t value = default_cal();
  value.dur_x180 = 4;
  value.rep_delay = rep_delay;
  value.settle = rep_delay;
  value.ro_delay = ro_delay;
  value.ro_beats = ro_beats;
  return value;
endfunction

// The engine must be idle as seen from the ports: nothing queued, no abort unwinding, a
// calibration write accepted and no late op.
task automatic check_idle(input string label);
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] late;
  u_axil.read_ok(REG_STATUS, status);
  check(status[STATUS_BUSY] == 0 && status[3:1] == 0 && status[STATUS_ABORTING] == 0, $sformatf(
        "%s: STATUS 0x%0h, expected idle", label, status));
  u_axil.write_ok(REG_SETTLE, cal.settle);
  u_axil.read_ok(REG_LATE_OPS, late);
  check(late == 0, $sformatf("%s: %0d late ops", label, late));
  check(u_sb.idle() && u_sb.expected_records.size() == 0, $sformatf(
        "%s: the scoreboard still expects work", label));
endtask

// PUSH and ABORT in one CTRL write. The abort goes first, then the push is a new job.
task automatic push_with_abort(input job_desc_t job);
  /*verilator no_inline_task*/
  logic [1:0] resp;
  stage(job);
  u_axil.write(REG_CTRL, 32'h3, 4'h1, resp);
  check(resp === RESP_OKAY, $sformatf("PUSH with ABORT answered %0d", resp));
  if (resp !== RESP_OKAY) return;
  abort_cycle = u_axil.b_cycle;
  check(u_plant.abort_seen_cycle == u_axil.b_cycle, $sformatf(
        "plant took the abort in cycle %0d, B was presented in %0d",
        u_plant.abort_seen_cycle,
        u_axil.b_cycle
        ));
  u_sb.note_abort(u_axil.b_cycle);
  u_sb.add_job(job, u_axil.b_cycle);
endtask

// AIMED HOST WRITES
// A write presented at a falling edge with AW and W together is taken at the next rising edge
// and answered 3 cycles later, so the falling edge 3 cycles ahead of the target is waited for.
// The aim holds only with the port idle, as it is between the sequential accesses of a test.
localparam int WRITE_B_LEAD = 3;

task automatic await_write_slot(input longint target, input string label);
  /*verilator no_inline_task*/
  do @(negedge clk); while (cycle + WRITE_B_LEAD < target);
  check(cycle + WRITE_B_LEAD == target, $sformatf(
        "%s: aimed at cycle %0d, which had passed at %0d", label, target, cycle));
  u_axil.random_order = 0;
  u_axil.immediate = 1;
endtask

// ABORT taking effect exactly in cycle target.
task automatic abort_at(input longint target, input string label);
  /*verilator no_inline_task*/
  bit order = u_axil.random_order;
  await_write_slot(target, label);
  abort();
  u_axil.random_order = order;
  check(abort_cycle == target, $sformatf(
        "%s: abort took effect in cycle %0d, aimed at %0d", label, abort_cycle, target));
endtask

// Waits for a window, placed by the MEAS handshake on the AWG port and RO_DELAY, whose beat n
// is still far enough ahead for an aimed write.
task automatic await_window_beat(input int n);
  /*verilator no_inline_task*/
  `JRB_WAIT_FOR(u_plant.win_open && u_plant.win_first + n >= cycle + 1 + WRITE_B_LEAD, 200000)
endtask

// ABORT in window beat n.
task automatic abort_in_window(input int n, input string label);
  /*verilator no_inline_task*/
  await_window_beat(n);
  abort_at(u_plant.win_first + n, label);
  check(!u_plant.win_open && u_plant.ro_last_cycle == abort_cycle, $sformatf(
        "%s: the abort in cycle %0d did not close the window", label, abort_cycle));
endtask

// MISSED_READOUTS must have grown by exactly the readouts the plant spoiled.
task automatic check_missed(input logic [31:0] start, input int expected, input string label);
  /*verilator no_inline_task*/
  logic [31:0] now;
  u_axil.read_ok(REG_MISSED_READOUTS, now);
  check(now - start == expected, $sformatf(
        "%s: MISSED_READOUTS went from %0d to %0d, expected %0d more", label, start, now,
        expected));
endtask

// Aborts only when no earlier abort is unwinding, because the design ignores such an abort
// and the plant would still close the window.
task automatic abort_when_settled();
  /*verilator no_inline_task*/
  logic [31:0] status;
  do u_axil.read_ok(REG_STATUS, status); while (status[STATUS_ABORTING]);
  abort();
endtask

// ABORT IN THE READOUT OF A LONG SEQUENCE
task automatic test_abort_long_readout();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] missed_before;
  u_sb.expect_survival = 1;
  setup(default_cal());
  job = rb_job(95, 8'hFF, 1, 1, 3);
  job.len[0] = 200;
  u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen == 1 && u_plant.win_open, 100000)
  abort_in_window(2, "abort in the first window");
  wait_done(50000);
  check(u_plant.ro_invalid == 1, "readout cut by the abort not reported invalid");
  check_missed(missed_before, 1, "abort in the first window");
  check_idle("after the abort");

  job = rb_job(96, 8'hFF, 1, 1, 1);
  job.len[0] = 5;
  push(job);
  wait_done(50000);
  check(u_sb.shots_seen == 2, $sformatf("%0d shots, expected 2", u_sb.shots_seen));
  check_idle("after the next job");
endtask

// ABORT SWEEP
typedef enum int {
  PHASE_GATES,
  PHASE_DELAY,
  PHASE_WINDOW,
  PHASE_RESET_WAIT,
  PHASE_HOLDOFF
} abort_phase_e;

// Where an abort or reset landed, judged from the plant's window and the scoreboard's shot state.
function automatic abort_phase_e event_phase(input longint at);
  longint first = u_plant.win_open ? u_plant.win_first : u_plant.ro_meas_cycle + cal.ro_delay;
  longint meas = u_plant.win_open ? u_plant.win_meas : u_plant.ro_meas_cycle;
  longint last = u_plant.win_open ? u_plant.win_last : u_plant.ro_last_cycle;
  if (at >= meas && at < first) return PHASE_DELAY;
  if (at >= first && at <= last) return PHASE_WINDOW;
  if (u_sb.state == 1) return PHASE_GATES;  // shot beats
  if (u_sb.state == 3) return PHASE_RESET_WAIT;  // reset beat due
  return PHASE_HOLDOFF;
endfunction

function automatic bit in_gates(input longint at);
  return event_phase(at) == PHASE_GATES;
endfunction

// One abort per pass, placed a given number of cycles after the start of the first, second or
// third shot of a four-shot job, so the offsets cover the gates, the MEAS beat, the readout
// delay, the window, the wait for the reset beat and the holdoff. A short job queued behind it
// is dropped, and the next pass shows that the engine starts clean. With +TWO_QUBIT both jobs
// are RB2 on pairs, and because their gates run longer than the span the offsets count from
// the MEAS handshake instead, reaching the next shot's gates after the holdoff.
task automatic test_abort_sweep();
  /*verilator no_inline_task*/
  job_desc_t first_job;
  job_desc_t second_job;
  int span;
  int step;
  int passes;
  int base;
  bit long_sequences;
  bit two_qubit;
  int phase_count[5];
  abort_phase_e phase;
  logic [31:0] missed_before;
  int invalid_before;
  u_sb.expect_survival = 1;
  u_axil.random_order  = 0;
  u_res.ready_percent  = 60;
  if (!$value$plusargs("SPAN=%d", span)) span = 100;
  if (!$value$plusargs("STEP=%d", step)) step = 1;
  foreach (phase_count[i]) phase_count[i] = 0;
  long_sequences = $test$plusargs("LONG_SEQUENCES");
  two_qubit = $test$plusargs("TWO_QUBIT");
  // An abort write takes at least 4 cycles, so counted from the MEAS handshake a readout delay
  // of 4 would never be hit.
  setup(short_cal(16, two_qubit ? 12 : 4, 6));
  passes = 0;
  for (int reset_on = 1; reset_on >= 0; reset_on--) begin
    for (int offset = 0; offset < span; offset += step) begin
      first_job = rb_job(1 + passes % 200, 8'hFF, 2, 1, 2);
      first_job.len[0] = long_sequences ? 60 : 1;
      first_job.len[1] = long_sequences ? 150 : 3;
      first_job.reset_en = reset_on;
      second_job = rb_job(201 + passes % 50, 8'h0F, 1, 1, 1);
      second_job.len[0] = 1;
      second_job.reset_en = reset_on;
      if (two_qubit) begin
        first_job.mode = 1;
        first_job.mask = 8'h0F;
        first_job.len[0] = long_sequences ? 20 : 1;
        first_job.len[1] = long_sequences ? 60 : 2;
        first_job.ilv_en = passes % 4 == 3;
        first_job.ilv_idx = $urandom_range(0, 11519);
        second_job.mode = 1;
        second_job.mask = 8'h03;
      end
      base = u_sb.shots_seen;
      u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
      invalid_before = u_plant.invalid_readouts;
      push(first_job);
      push(second_job);
      `JRB_WAIT_FOR(u_sb.shots_seen >= base + 1 + passes % 3, 20000)
      if (two_qubit) `JRB_WAIT_FOR(u_sb.state == 2, 20000)  // MEAS beat taken
      repeat (offset) @(posedge clk);
      abort();
      phase = event_phase(abort_cycle);
      phase_count[phase]++;
      wait_done(20000);

      // only an abort inside a window spoils a readout
      check(u_plant.invalid_readouts - invalid_before == (phase == PHASE_WINDOW), $sformatf(
            "pass %0d: abort in phase %s, %0d readouts invalid", passes, phase.name(),
            u_plant.invalid_readouts - invalid_before));
      check_missed(missed_before, phase == PHASE_WINDOW, $sformatf("pass %0d", passes));
      check_idle($sformatf("pass %0d, reset %0d, offset %0d", passes, reset_on, offset));
      passes++;
    end
  end

  // a clean job after the last abort
  first_job = rb_job(250, two_qubit ? 8'h0F : 8'hFF, 1, 1, 2);
  first_job.mode = two_qubit ? 1 : 0;
  first_job.len[0] = 7;
  first_job.reset_en = 1;
  push(first_job);
  wait_done(20000);
  check_idle("last job");
  $display(
      "[%0d] %0d aborts: %0d in gates, %0d in the readout delay, %0d in the window, %0d before a reset beat, %0d in the holdoff",
      cycle, passes, phase_count[PHASE_GATES], phase_count[PHASE_DELAY], phase_count[PHASE_WINDOW],
      phase_count[PHASE_RESET_WAIT], phase_count[PHASE_HOLDOFF]);
  foreach (phase_count[i]) begin
    phase = abort_phase_e'(i);
    check(phase_count[i] > 0, $sformatf("no abort in phase %s", phase.name()));
  end
endtask

// RESET SWEEP
`define JRB_WAIT_FALLING(condition, limit) \
  begin \
    longint waited = 0; \
    while (!(condition) && waited < (limit)) begin \
      @(negedge clk); \
      waited++; \
    end \
    if (!(condition)) bail(`"timed out waiting for condition`"); \
  end

// Reset from the falling edge the caller waits at, so the next rising edge is the first one in
// reset, then held for the given cycles.
task automatic reset_now(input int cycles);
  /*verilator no_inline_task*/
  rst_n = 0;
  u_axil.idle();
  u_plant.discard();
  abort_cycle = -1;
  repeat (cycles) @(negedge clk);
  rst_n = 1;
  reset_release_cycle = cycle;
endtask

localparam int AIM_RECORD = 5;  // after the five shot phases

// Waits at falling edges for the aimed point of the running job, judged from the AWG port,
// the readout window it implies and the result stream. The offset moves the point inside its
// phase from pass to pass.
task automatic await_reset_point(input int aim, input int offset);
  /*verilator no_inline_task*/
  case (aim)
    PHASE_GATES: `JRB_WAIT_FALLING(u_sb.state == 1 && u_sb.beat_index >= offset % 2, 20000)
    PHASE_DELAY:
    `JRB_WAIT_FALLING(u_plant.win_open && cycle == u_plant.win_meas + 1 + offset % (cal.ro_delay - 1),
                      20000)
    PHASE_WINDOW:
    `JRB_WAIT_FALLING(u_plant.win_open && cycle == u_plant.win_first + offset % cal.ro_beats, 20000)
    PHASE_RESET_WAIT:
    `JRB_WAIT_FALLING(u_sb.state == 3 && cycle == u_plant.ro_last_cycle + 2 + offset % 20, 20000)
    PHASE_HOLDOFF: begin
      // the end of a shot seen from here, not one that ended while the jobs were staged
      `JRB_WAIT_FALLING(u_sb.state != 0, 20000)
      `JRB_WAIT_FALLING(u_sb.state == 0, 20000)
      repeat (offset % 8) @(negedge clk);
    end
    default: `JRB_WAIT_FALLING(u_res.record.size() > 0, 20000)
  endcase
endtask

// The first accesses out of reset, a read and a write in the first cycle. The write is a
// calibration write, or on some passes a PUSH of the reset descriptor.
task automatic access_after_reset(input int pass);
  /*verilator no_inline_task*/
  logic [1:0] resp;
  bit push_first = pass % 3 == 2;
  u_axil.random_order = 0;
  u_axil.immediate = 2;
  fork
    u_axil.read_expect(REG_STATUS, 32'h0, RESP_OKAY);
    if (push_first) u_axil.write(REG_CTRL, 32'h1, 4'h1, resp);
    else u_axil.write(REG_REP_DELAY, 16, 4'hF, resp);
  join
  u_axil.random_order = 1;
  check(u_axil.ar_cycle == reset_release_cycle && u_axil.aw_cycle == reset_release_cycle,
        $sformatf("pass %0d: AR in cycle %0d and AW in %0d, reset ended in %0d", pass,
                  u_axil.ar_cycle, u_axil.aw_cycle, reset_release_cycle));
  check(resp === (push_first ? RESP_SLVERR : RESP_OKAY), $sformatf(
        "pass %0d: first %s after reset answered %0d", pass, push_first ? "PUSH" : "REP_DELAY write",
        resp));
  if (push_first) expect_err(ERR_DESC, $sformatf("pass %0d: PUSH in the first cycle", pass));
  else u_axil.read_expect(REG_ERR, 32'h0, RESP_OKAY);
endtask

// Each pass pushes two jobs and aims reset at one point of the first: the gates of a shot, the
// readout delay, the window, the wait for a reset beat, the holdoff, or a record whose first
// beat has been taken on the slow result stream. Some passes abort at that point and reset
// during the unwinding. With +TWO_QUBIT the first job and the job after reset are RB2 on pairs.
// The engine is calibrated again right after reset and must run a job to the model.
task automatic test_reset_sweep();
  /*verilator no_inline_task*/
  job_desc_t job;
  int span;
  int step;
  int shots_before;
  int cuts_before;
  int phase_count[5];
  int cut_records;
  int aim;
  int offset;
  bit with_abort;
  bit two_qubit;
  cal_t value;
  abort_phase_e phase;
  abort_phase_e aimed;
  u_sb.expect_survival = 1;
  foreach (phase_count[i]) phase_count[i] = 0;
  cut_records = 0;
  if (!$value$plusargs("SPAN=%d", span)) span = 42;
  if (!$value$plusargs("STEP=%d", step)) step = 1;
  two_qubit = $test$plusargs("TWO_QUBIT");
  u_res.ready_percent = 40;
  value = short_cal(16, 6, 8);
  setup(value);
  for (int pass = 0; pass < span; pass++) begin
    aim = pass % 6;
    offset = (pass / 6) * step;
    with_abort = pass % 4 == 1;
    job = rb_job(3, two_qubit ? 8'h0F : 8'hFF, 2, 1, 2);
    job.mode = two_qubit ? 1 : 0;
    job.len[0] = 1;
    job.len[1] = 4;
    job.reset_en = (aim == PHASE_RESET_WAIT) || (pass % 2 == 1);
    if (two_qubit) begin
      job.ilv_en  = pass % 5 == 4;
      job.ilv_idx = $urandom_range(0, 11519);
    end
    push(job);
    job = rb_job(4, 8'h0F, 1, 1, 1);
    job.mode = 3;
    job.reset_en = aim == PHASE_RESET_WAIT;
    push(job);

    await_reset_point(aim, offset);
    if (with_abort) begin
      abort();
      repeat (3) @(negedge clk);
    end
    phase = event_phase(cycle);
    phase_count[phase]++;
    aimed = abort_phase_e'(aim);
    if (!with_abort && aim != AIM_RECORD)
      check(phase == aimed, $sformatf(
            "pass %0d: reset aimed at %s landed in %s", pass, aimed.name(), phase.name()));
    cuts_before = u_res.cut_records;
    reset_now(1 + pass % 3);
    if (u_res.cut_records > cuts_before) cut_records++;
    if (!with_abort && aim == AIM_RECORD)
      check(u_res.cut_records > cuts_before, $sformatf("pass %0d: the reset cut no record", pass));

    access_after_reset(pass);
    write_cal_registers(value);
    job = rb_job(5, two_qubit ? 8'h0F : 8'hFF, 1, 1, 2);
    job.mode = two_qubit ? 1 : 0;
    job.len[0] = 2;
    job.reset_en = 1;
    shots_before = u_sb.shots_seen;
    push(job);
    wait_done(20000);
    check(u_sb.shots_seen == shots_before + 2, $sformatf(
          "pass %0d: %0d shots after reset, expected 2", pass, u_sb.shots_seen - shots_before));
    check_idle($sformatf("pass %0d after reset", pass));
  end
  $display(
      "[%0d] %0d resets: %0d in gates, %0d in the readout delay, %0d in the window, %0d before a reset beat, %0d in the holdoff, %0d in a record",
      cycle, span, phase_count[PHASE_GATES], phase_count[PHASE_DELAY], phase_count[PHASE_WINDOW],
      phase_count[PHASE_RESET_WAIT], phase_count[PHASE_HOLDOFF], cut_records);
  foreach (phase_count[i]) begin
    phase = abort_phase_e'(i);
    check(phase_count[i] > 0, $sformatf("no reset in phase %s", phase.name()));
  end
  check(cut_records > 0, "no reset cut a record");
endtask

// RANDOM ABORTS, PUSHES AND BACKPRESSURE
// With two_qubit set the mode is any of the four, RB2 included.
function automatic job_desc_t random_job(input int id, input bit two_qubit);
  job_desc_t job;
  int mode;
  bit pairs;
  if (two_qubit) mode = $urandom_range(0, 3);
  else begin
    mode = $urandom_range(0, 2);
    mode = (mode == 1) ? 3 : mode;
  end
  pairs = mode == 1 || mode == 3;
  job = rb_job(id, pairs ? $urandom_range(1, 15) : $urandom_range(1, 255), $urandom_range(1, 4),
               $urandom_range(1, 3), $urandom_range(1, 3));
  job.mode = mode;
  for (int i = 0; i < 16; i++) job.len[i] = $urandom_range(1, 12);
  // two-qubit Cliffords take several times as many beats, so their long sequence is shorter
  if ($urandom_range(0, 9) == 0) job.len[0] = (mode == 1) ? $urandom_range(40, 150) :
      $urandom_range(100, 400);
  job.reset_en = $urandom_range(0, 1);
  job.ilv_en   = (mode <= 1) && ($urandom_range(0, 2) == 0);
  job.ilv_idx  = (mode == 1) ? $urandom_range(0, 11519) : $urandom_range(0, 23);
  return job;
endfunction

task automatic test_abort_random();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] status;
  int rounds;
  int aborts;
  bit two_qubit;
  two_qubit = $test$plusargs("TWO_QUBIT");
  u_sb.expect_survival = 1;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  setup(short_cal(16, $urandom_range(0, 3), 8));
  u_plant.gap_percent = 5;
  aborts = 0;
  for (int round = 0; round < rounds; round++) begin
    int jobs = $urandom_range(1, 6);
    u_res.ready_percent = $urandom_range(0, 3) == 0 ? 3 : 70;
    u_awg.ready_percent = $urandom_range(0, 2) == 0 ? 60 : 100;
    for (int j = 0; j < jobs; j++) begin
      u_axil.read_ok(REG_STATUS, status);
      if (status[3:1] >= 4) begin
        repeat ($urandom_range(50, 400)) @(posedge clk);
        continue;
      end
      job = random_job($urandom_range(0, 7), two_qubit);
      if ($urandom_range(0, 7) == 0 && status[STATUS_BUSY] && !status[STATUS_ABORTING]) begin
        push_with_abort(job);
        aborts++;
      end else push(job);
      repeat ($urandom_range(0, 200)) @(posedge clk);
      if ($urandom_range(0, 5) == 0) begin
        abort_when_settled();
        aborts++;
      end
    end
    u_res.ready_percent = 70;
    wait_done(two_qubit ? 800000 : 200000);
    check_idle($sformatf("round %0d", round));
  end
  $display("[%0d] %0d rounds, %0d aborts", cycle, rounds, aborts);
endtask

// WINDOWS OF 1 AND 1,024 BEATS
// Eight tones in a one-beat window alias onto each other, so states often differ from the
// qubits. The plant predicts them with the model's discriminator, and active reset makes the
// design's decisions visible on the AWG port.
task automatic check_states_against_iq(input string label);
  /*verilator no_inline_task*/
  longint design_i;
  longint design_q;
  int state;
  for (int q = 0; q < 8; q++) begin
    if (!u_plant.ro_mask[q]) continue;
    read_iq(q, design_i, design_q);
    state = jrb_disc(
        design_i,
        design_q,
        int'(u_plant.reg_coef[q][15:0]),
        int'(u_plant.reg_coef[q][31:16]),
        int'(u_plant.reg_thresh[q])
    );
    check(state == int'(u_plant.ro_states[q]), $sformatf(
          "%s: tone %0d reads %0d on the design's I/Q, the plant predicted %0d",
          label,
          q,
          state,
          u_plant.ro_states[q]
          ));
  end
endtask

task automatic test_ro_windows();
  /*verilator no_inline_task*/
  job_desc_t job;
  int beats[3] = '{1, 1, 1024};
  int delays[3] = '{0, 3, 1};
  int misread_before;
  u_sb.expect_survival = 0;
  u_awg.ready_percent  = 70;
  foreach (beats[i]) begin
    setup(short_cal(40, delays[i], beats[i]));
    misread_before = u_plant.misread_readouts;
    for (int shot = 0; shot < 3; shot++) begin
      job = rb_job(70 + 3 * i + shot, 8'hFF, 1, 1, 1);
      job.len[0] = 3;
      job.reset_en = 1;
      push(job);
      // hold the MEAS beat for a few cycles
      if (shot == 1) begin
        int stalls_before = u_awg.stall_cycles;
        `JRB_WAIT_FOR(u_sb.state == 1, 100000)
        u_awg.last_hold = 5;
        `JRB_WAIT_FOR(u_sb.state != 1, 100000)
        check(u_awg.last_hold == 0 && u_awg.stall_cycles >= stalls_before + 5,
              "the MEAS beat was not held");
      end
      wait_done(100000);
      check(u_plant.ro_invalid == 0, $sformatf("window of %0d beats read invalid", beats[i]));
      check_window_iq(8'hFF, $sformatf("window of %0d beats, delay %0d", beats[i], delays[i]));
      check_states_against_iq($sformatf("window of %0d beats", beats[i]));
    end
    $display("[%0d] %0d beats: %0d of 3 readouts differ from the qubits", cycle, beats[i],
             u_plant.misread_readouts - misread_before);
    check_idle($sformatf("after %0d-beat windows", beats[i]));
  end
endtask

// EDGE VALUES
task automatic edge_jobs(input bit reset_on);
  /*verilator no_inline_task*/
  job_desc_t job;
  job = rb_job(5, 8'hFF, 2, 2, 2);
  job.len[0] = 1;
  job.len[1] = 2;
  job.reset_en = reset_on;
  push(job);
  job = rb_job(6, 8'hFF, 1, 1, 3);
  job.len[0] = 1;
  push(job);
  job = rb_job(7, 8'hFF, 1, 1, 1);
  job.mode = 2;
  job.reset_en = 1;
  push(job);
  job = rb_job(8, 8'h0F, 1, 2, 1);
  job.mode = 3;
  job.reset_en = reset_on;
  push(job);
  wait_done(200000);
endtask

task automatic test_edges();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  u_sb.expect_survival = 1;

  // smallest holdoff and readout delay
  setup(short_cal(0, 1, 8));
  edge_jobs(1);
  check_idle("smallest holdoff");

  // window beat 0 in the MEAS handshake cycle
  setup(short_cal(0, 0, 8));
  edge_jobs(0);
  check_idle("readout delay 0");

  // abort on the last window beat and on the first
  setup(short_cal(16, 8, 8));
  u_axil.random_order = 0;
  for (int last = 1; last >= 0; last--) begin
    logic [31:0] missed_before;
    u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
    job = rb_job(9, 8'hFF, 1, 1, 2);
    job.len[0] = 2;
    push(job);
    `JRB_WAIT_FOR(u_sb.shots_seen > 0 && u_plant.win_open, 20000)
    abort_in_window(last ? int'(cal.ro_beats) - 1 : 0, last ? "abort on the last window beat" :
                    "abort on the first window beat");
    wait_done(20000);
    check(u_plant.ro_invalid == 1, "readout cut by the abort not reported invalid");
    check_missed(missed_before, 1, "abort on a window edge");
    check_idle("abort on a window edge");
  end

  // longest op durations
  value = short_cal(4, 2, 8);
  value.dur_x90 = 255;
  value.dur_x180 = 255;
  value.dur_cz = 255;
  setup(value);
  edge_jobs(1);
  check_idle("longest durations");
endtask
