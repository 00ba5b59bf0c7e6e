// FIRST SHOT AFTER A REFILL
function automatic job_desc_t ground_job(input int id);
  job_desc_t job = rb_job(id, 8'hFF, 1, 1, 1);
  job.mode = 2;
  return job;
endfunction

// The job is staged ahead, so that the PUSH follows the write by a single AXI write.
task automatic refill_then_push(input job_desc_t job, input logic [15:0] address,
                                input logic [31:0] value, input int read_lag, input string label);
  /*verilator no_inline_task*/
  logic [31:0] missed_before;
  logic [31:0] missed_after;
  longint write_cycle;
  int invalid_before;
  int base;
  stage(job);
  u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
  invalid_before = u_plant.invalid_readouts;
  base = u_sb.shots_seen;
  u_axil.random_order = 0;
  u_axil.write_ok(address, value);
  write_cycle = u_axil.b_cycle;
  if (read_lag < 0) begin
    u_axil.immediate = 1;
    push_only(job, RESP_OKAY);
  end else begin
    fork
      begin
        logic [31:0] word;
        logic [ 1:0] resp;
        u_axil.read(REG_WEIGHT0 + 16'(32'h1000 * 6 + 4 * 9), word, resp);
        check(resp === RESP_OKAY && word === weight_shadow[6][9], $sformatf(
              "%s: weight read answered %0d with 0x%0h", label, resp, word));
      end
      begin
        repeat (read_lag) @(negedge clk);
        push_only(job, RESP_OKAY);
      end
    join
  end
  u_axil.random_order = 1;
  `JRB_WAIT_FOR(u_sb.shots_seen > base, 5000)
  $display("[%0d] %s: PUSH %0d cycles and first shot %0d cycles after the write", cycle, label,
           u_axil.b_cycle - write_cycle, u_sb.shot_start_cycle - write_cycle);
  wait_done(50000);
  u_axil.read_ok(REG_MISSED_READOUTS, missed_after);
  check(missed_after == missed_before, $sformatf(
        "%s: MISSED_READOUTS went from %0d to %0d", label, missed_before, missed_after));
  check(u_plant.invalid_readouts == invalid_before, $sformatf(
        "%s: the plant saw an invalid readout", label));
  check_window_iq(8'hFF, label);
endtask

// Aborts a job in mid-window and pushes the staged job at once, in a separate CTRL write or
// in the same one.
task automatic abort_then_push(input job_desc_t running, input job_desc_t next,
                               input bit same_write, input string label);
  /*verilator no_inline_task*/
  logic [31:0] missed_before;
  logic [31:0] missed_after;
  logic [1:0] resp;
  int invalid_before;
  int base;
  base = u_sb.shots_seen;
  push(running);
  stage(next);
  u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
  invalid_before = u_plant.invalid_readouts;
  // Window beat 6, from the second shot on. With RO_DELAY 0 an aimed write still reaches it
  // when the window is first seen in the cycle after the MEAS handshake.
  `JRB_WAIT_FOR(u_sb.shots_seen >= 2 + base, 20000)
  if (same_write) begin
    bit order = u_axil.random_order;
    await_window_beat(6);
    base = u_sb.shots_seen;
    await_write_slot(u_plant.win_first + 6, label);
    u_axil.write(REG_CTRL, 32'h3, 4'h1, resp);
    u_axil.random_order = order;
    check(resp === RESP_OKAY, $sformatf("%s: PUSH with ABORT answered %0d", label, resp));
    check(u_axil.b_cycle == u_plant.win_first + 6, $sformatf(
          "%s: PUSH with ABORT took effect in cycle %0d, aimed at %0d", label, u_axil.b_cycle,
          u_plant.win_first + 6));
    abort_cycle = u_axil.b_cycle;
    u_sb.note_abort(u_axil.b_cycle);
    u_sb.add_job(next, u_axil.b_cycle);
  end else begin
    await_window_beat(6);
    base = u_sb.shots_seen;
    abort_in_window(6, label);
    push_only(next, RESP_OKAY);
  end
  `JRB_WAIT_FOR(u_sb.shots_seen > base, 5000)
  $display("[%0d] %s: first shot %0d cycles after the abort", cycle, label,
           u_sb.shot_start_cycle - abort_cycle);
  wait_done(50000);
  u_axil.read_ok(REG_MISSED_READOUTS, missed_after);
  check(u_plant.invalid_readouts == invalid_before + 1, $sformatf(
        "%s: the plant closed %0d windows early, expected 1",
        label,
        u_plant.invalid_readouts - invalid_before
        ));
  check(missed_after == missed_before + 1, $sformatf(
        "%s: MISSED_READOUTS went from %0d to %0d, expected one for the aborted window",
        label,
        missed_before,
        missed_after
        ));
endtask

task automatic test_refill_start();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  int unsigned ftw;
  int coef;
  int thresh;
  value = default_cal();
  value.ro_delay = 0;
  value.rep_delay = 6;
  value.settle = 6;
  setup(value);
  repeat (100) @(posedge clk);

  // new FTW on tone 2, at a bin of the window that no other tone uses
  ftw = int'(longint'(real'(22) / real'(6 * value.ro_beats) * 4294967296.0));
  u_plant.set_tone(2, ftw, tone_phase_reg[2]);
  u_plant.calibrate(2, coef, thresh);
  u_axil.write_ok(REG_DISC_COEF0 + 16'(4 * 2), coef);
  u_axil.write_ok(REG_DISC_THRESH0 + 16'(4 * 2), thresh);
  tone_ftw_reg[2] = ftw;
  refill_then_push(ground_job(141), REG_NCO_FTW0 + 16'(4 * 2), ftw, -1, "NCO_FTW2 write");
  repeat (100) @(posedge clk);

  // one weight word of tone 5
  weight_shadow[5][3] = 32'h0400_7000;
  refill_then_push(ground_job(142), REG_WEIGHT0 + 16'(32'h1000 * 5 + 4 * 3), 32'h0400_7000, -1,
                   "weight write");
  repeat (100) @(posedge clk);

  // weight reads landing in the refill
  for (int lag = 1; lag < 4; lag++) begin
    weight_shadow[5][3] = 32'h0400_7000 + lag;
    refill_then_push(ground_job(150 + lag), REG_WEIGHT0 + 16'(32'h1000 * 5 + 4 * 3),
                     weight_shadow[5][3], lag, $sformatf("weight write, read ahead by %0d", lag));
    repeat (100) @(posedge clk);
  end

  // abort in mid-window, then PUSH
  job = rb_job(143, 8'hFF, 1, 1, 6);
  job.len[0] = 4;
  abort_then_push(job, ground_job(144), 1'b0, "ABORT then PUSH");
  repeat (100) @(posedge clk);
  job = rb_job(145, 8'hFF, 1, 1, 6);
  job.len[0] = 4;
  abort_then_push(job, ground_job(146), 1'b1, "ABORT with PUSH");
endtask
