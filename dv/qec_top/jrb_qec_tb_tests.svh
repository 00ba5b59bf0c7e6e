// TRAFFIC SETTINGS
task automatic traffic_random(input int valid_percent, input int ready_percent);
  /*verilator no_inline_task*/
  u_syn.valid_percent = valid_percent;
  u_op.valid_percent = valid_percent;
  u_raw.valid_percent = valid_percent;
  u_op_out.ready_percent = ready_percent;
  u_meas_out.ready_percent = ready_percent;
endtask

// Holds both outputs low for long stretches while the test runs.
bit stretches_on = 0;

task automatic output_stretches();
  /*verilator no_inline_task*/
  stretches_on = 1;
  fork
    while (stretches_on) begin
      repeat ($urandom_range(200, 1500)) @(posedge clk);
      if (!stretches_on) break;
      if ($urandom_range(0, 1)) u_op_out.hold_until = cycle + $urandom_range(500, 3000);
      if ($urandom_range(0, 1)) u_meas_out.hold_until = cycle + $urandom_range(500, 3000);
    end
  join_none
endtask

function automatic void figure(input string what, input real value, input string unit = "");
  if (value == $floor(value)) $display("FIGURE %s: %0d %s", what, longint'(value), unit);
  else $display("FIGURE %s: %0.3f %s", what, value, unit);
endfunction

// MEMORY
task automatic test_zmem_p0();
  /*verilator no_inline_task*/
  run_shots(MEM_Z, 3, 2 * D + 1, 0);
  drain();
  end_checks();
endtask

task automatic test_zmem_p1();
  /*verilator no_inline_task*/
  run_shots(MEM_Z, 8, 3 * D, 10000);
  drain();
  end_checks();
endtask

task automatic test_xmem();
  /*verilator no_inline_task*/
  run_shots(MEM_X, 1, 2 * D + 1, 0);
  run_shots(MEM_X, 6, 3 * D, 10000);
  drain();
  end_checks();
endtask

// Decoders of both types see a PERFECT layer: the beat carries the true syndrome of the type
// that the data measures do not give.
task automatic test_both_perfect();
  /*verilator no_inline_task*/
  run_shots(MEM_Z, 4, 3 * D, 10000, 0, 1);
  run_shots(MEM_X, 4, 3 * D, 10000, 0, 1);
  drain();
  end_checks();
endtask

// BACKPRESSURE
task automatic test_backpressure();
  /*verilator no_inline_task*/
  qec_shot shot;
  traffic_random(50, 40);
  raw_latency_max = 200;
  output_stretches();
  for (int i = 0; i < 8; i++)
    run_shot(i % 3 == 2 ? MEM_X : MEM_Z, 3 * D + i % 3, 10000, 0, 0, shot);
  stretches_on = 0;
  drain(400000);
  traffic_random(100, 100);

  // a full op queue, then a full outcome queue with one more outcome waiting
  u_op_out.hold_until = 64'h7fff_ffff_ffff;
  for (int i = 0; i < 80; i++) send_op(make_op(OPC_H, NDATA + i % (NQ - NDATA), 0, planned_round));
  for (int i = 0; i < 2000 && op_stall_cycles < 50; i++) @(posedge clk);
  u_op_out.hold_until = cycle + 10;
  drain();
  // 65 measures and one outcome more than they need. The pair presented on m_axis_meas may or may
  // not hold its slot, so the 65th measure may wait; its qubit is in |+> and its outcome is chosen,
  // so that the extra outcome may pair with it or be dropped, whichever the timing gives.
  send_op(make_op(OPC_RESET, NQ - 1, 0, planned_round));
  send_op(make_op(OPC_H, NQ - 1, 0, planned_round));
  drain();
  u_meas_out.hold_until = 64'h7fff_ffff_ffff;
  for (int i = 0; i < NQ; i++)
    send_op(make_op(OPC_MZ, NDATA + i % (NQ - NDATA - 1), 0, planned_round));
  send_op(make_op(OPC_MZ, NQ - 1, 0, planned_round));
  begin
    int quiet, last_fwd, last_raw;
    quiet = 0;
    while (quiet < 300) begin
      last_fwd = plant.fwd_next;
      last_raw = plant.raw_fifo.size();
      @(posedge clk);
      if (plant.fwd_next == last_fwd && plant.raw_fifo.size() == last_raw && u_op.idle()) quiet++;
      else quiet = 0;
    end
  end
  if (plant.fwd_next < plant.meas.size()) manual_raw = 1;
  plant.forced_raw.push_back(1);
  u_raw.push(RAW_W'(1), 0, 0);
  for (int i = 0; i < 2000 && raw_stall_cycles < 50; i++) @(posedge clk);
  u_meas_out.hold_until = cycle + 10;
  repeat (400) @(posedge clk);
  foreach (plant.raw_fifo[i]) u_raw.push(RAW_W'(plant.meas[plant.raw_fifo[i]].raw), 0, 0);
  drain();
  end_checks();
  $display("inputs presented and not taken: syndrome %0d, op %0d, raw %0d cycles",
           syn_stall_cycles, op_stall_cycles, raw_stall_cycles);
  check(syn_stall_cycles > 0, "the syndrome stream never saw backpressure");
  check(op_stall_cycles > 0, "the op stream never saw backpressure");
  check(raw_stall_cycles > 0, "the raw outcome stream never saw backpressure");
endtask

// ERRORS
// A stream of noisy rounds closed by FINAL without PERFECT, with no ops.
task automatic bare_stream(input int n, input int p_ppm);
  /*verilator no_inline_task*/
  qec_shot shot;
  shot = plant.plan_shot(MEM_Z, n, p_ppm, planned_round);
  shot.aborted = 1;
  for (int k = 0; k < n; k++) send_beat(shot.beat[k], shot.user[k]);
  send_beat(random_beat(), (1 << SYN_FINAL) | (1 << SYN_X_VALID) | (1 << SYN_Z_VALID));
endtask

function automatic beat_bits_t random_beat();
  return beat_bits_t'({$urandom, $urandom});
endfunction

task automatic expect_error_counts(input int expected[NERR]);
  /*verilator no_inline_task*/
  logic [31:0] bits;
  bits = 0;
  for (int i = 0; i < NERR; i++) begin
    reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * i), expected[i], $sformatf("ERR_COUNT[%0d]", i));
    bits[i] = expected[i] > 0;
  end
  reg_expect(REG_ERR, bits, "ERR");
endtask

// beats without FIRST and no stream open, one with PERFECT alone
task automatic test_err_no_stream();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  send_beat(random_beat(), (1 << SYN_X_VALID) | (1 << SYN_Z_VALID));
  send_beat(random_beat(), (1 << SYN_FINAL) | (1 << SYN_Z_VALID));
  send_beat(random_beat(), 1 << SYN_PERFECT);
  send_beat(random_beat(), 0);
  drain();
  expected[ERR_NO_STREAM] = 4;
  expected[ERR_PERFECT] = 1;
  expect_error_counts(expected);
  reg_expect(REG_ROUND, 4, "ROUND");
  run_shots(MEM_Z, 2, 2 * D, 10000);
  drain();
  expect_error_counts(expected);
  end_checks();
endtask

// PERFECT on a noisy beat inside a stream is taken as an ordinary round
task automatic test_err_perfect();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot shot;
  user_flip[D] = 1 << SYN_PERFECT;
  run_shot(MEM_Z, 3 * D, 10000, 0, 0, shot);
  user_flip[2] = 1 << SYN_PERFECT;
  run_shot(MEM_X, 3 * D, 10000, 0, 0, shot);
  drain();
  expected[ERR_PERFECT] = 2;
  expect_error_counts(expected);
  end_checks();
endtask

// FIRST inside an open stream closes it at the round before
task automatic test_err_first();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot open_shot, shot;
  for (int len = D - 1; len <= 2 * D + 1; len += D / 2 + 1) begin
    open_shot = plant.plan_shot(MEM_Z, len, 10000, planned_round);
    open_shot.aborted = 1;
    for (int k = 0; k < len; k++) send_beat(open_shot.beat[k], open_shot.user[k]);
    run_shot(MEM_Z, 2 * D + 1, 10000, 0, 0, shot);
    expected[ERR_FIRST]++;
  end
  drain();
  expect_error_counts(expected);
  end_checks();
endtask

// unknown opcodes and two-qubit ops on one qubit, among good ops
task automatic test_err_bad_op();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  logic [OP_CODE_W-1:0] bad_codes[5] = '{8'h00, 8'h12, 8'h7F, 8'h80, 8'hFF};
  int q;
  for (int i = 0; i < 60; i++) begin
    q = $urandom_range(NDATA, NQ - 1);
    case (i % 4)
      0: send_op(make_op(bad_codes[i/4%5], q, q + 1, round_next));
      1: send_op(make_op(OPC_CNOT + OP_CODE_W'(i / 4 % 3), q, q, round_next));
      2: send_op(make_op(OPC_H, q, 0, round_next));
      default: send_op(make_op(OPC_X + OP_CODE_W'(i / 4 % 3), q, 0, round_next));
    endcase
    if (i % 4 < 2) expected[ERR_BAD_OP]++;
  end
  for (int i = NDATA; i < NQ; i++) send_op(make_op(i % 2 ? OPC_MX : OPC_MZ, i, 0, round_next));
  drain();
  expect_error_counts(expected);
  run_shots(MEM_Z, 1, 2 * D, 10000);
  drain();
  end_checks();
endtask

// ops stamped before ROUND, measures among them
task automatic test_err_late();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot shot;
  int unsigned first;
  run_shot(MEM_Z, 2 * D, 10000, 0, 0, shot);
  drain();
  first = round_next;
  bare_stream(3 * D, 10000);
  drain();
  for (int i = 0; i < 12; i++) begin
    int q;
    int unsigned stamp;
    q = NDATA + i;
    stamp = first + (i * (round_next - first)) / 12;
    send_op(make_op(OPC_H, q, 0, stamp));
    send_op(make_op(i % 2 ? OPC_MX : OPC_MZ, q, 0, stamp));
    expected[ERR_LATE] += 2;
  end
  send_op(make_op(OPC_MZ, NDATA, 0, round_next));
  drain();
  expect_error_counts(expected);
  run_shot(MEM_Z, 2 * D, 10000, 0, 0, shot);
  drain();
  expect_error_counts(expected);
  end_checks();
endtask

// stamps below the previous op's effective stamp, and one below a previous stamp the rounds
// have passed
task automatic test_err_stamp();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot shot;
  int unsigned base;
  run_shot(MEM_Z, D, 0, 0, 0, shot);
  drain();
  base = round_next;
  send_op(make_op(OPC_X, NDATA, 0, base + 4));
  send_op(make_op(OPC_MZ, NDATA, 0, base + 1));  // takes base + 4
  send_op(make_op(OPC_H, NDATA + 1, 0, base + 2));  // takes base + 4
  send_op(make_op(OPC_MX, NDATA + 1, 0, base + 5));
  send_op(make_op(OPC_MZ, NDATA + 2, 0, 0));  // takes base + 5
  expected[ERR_STAMP] = 3;
  for (int k = 0; k < 6; k++) send_beat(random_beat(), 1 << SYN_X_VALID);
  expected[ERR_NO_STREAM] = 6;
  drain();
  send_op(make_op(OPC_MZ, NDATA + 3, 0, 1));  // base + 5 has been passed and binds no more: late
  expected[ERR_LATE]++;
  drain();
  expect_error_counts(expected);
  end_checks();
endtask

// raw outcomes with no reserved slot waiting
task automatic test_err_unpaired();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  for (int i = 0; i < 5; i++) u_raw.push(RAW_W'($urandom), 0, 0);
  expected[ERR_UNPAIRED] = 5;
  drain();
  expect_error_counts(expected);
  for (int i = 0; i < 8; i++) send_op(make_op(OPC_MZ, NDATA + i, 0, round_next));
  drain();
  u_raw.push(RAW_W'(1), 0, 0);
  expected[ERR_UNPAIRED]++;
  drain();
  run_shots(MEM_Z, 1, 2 * D, 10000);
  drain();
  expect_error_counts(expected);
  end_checks();
endtask


// CLEAR AND RESET
// Clear with measures in flight (a measure presented on m_axis_op, a corrected outcome presented
// on m_axis_meas, outcomes in the readout), then a register read and a transfer on every stream
// input in the first cycle after the clear cycle.
task automatic test_clear_traffic();
  /*verilator no_inline_task*/
  qec_shot shot_a, shot_b;
  longint c, first;
  logic [31:0] data;
  logic [1:0] resp;
  int in_flight;
  int done;

  // corrected outcome held on m_axis_meas
  send_op(make_op(OPC_H, NQ - 1, 0, round_next));
  send_op(make_op(OPC_MZ, NQ - 1, 0, round_next));
  u_meas_out.hold_until = 64'h7fff_ffff_ffff;
  while (!m_axis_meas_tvalid) @(posedge clk);

  // shot A with a slow readout, m_axis_op held after a few data measures
  raw_latency_min = 2000;
  raw_latency_max = 2200;
  fork
    begin
      run_shot(MEM_Z, 3 * D, 10000, 40, 0, shot_a);
      done++;
    end
  join_none
  while (plant.fwd_next < plant.meas.size() - NDATA + 3 || plant.meas.size() < NDATA) @(posedge clk);
  u_op_out.hold_until = 64'h7fff_ffff_ffff;
  while (round_next < D + 3) @(posedge clk);
  while (!m_axis_op_tvalid) @(posedge clk);
  while (s_axis_syn_tvalid) @(posedge clk);
  flush_inputs();
  in_flight = plant.raw_fifo.size();
  check(in_flight > 0, "no outcome in flight at the clear");

  // the clear and the first cycle after it
  c = cycle + 3;
  first = c + 2;
  raw_latency_min = 20;
  raw_latency_max = 60;
  fork
    begin
      u_axil.write_at(c, REG_CTRL, 32'h1, resp);
      done++;
    end
    begin
      u_axil.read_at(first, REG_OPQ_LEVEL, data, resp);
      done++;
    end
    begin
      first_cycle_inputs(first);
      done++;
    end
  join_none
  while (cycle < first - 2) @(posedge clk);
  u_raw.queue[0].not_before = first;
  while (cycle <= first + 1) @(posedge clk);
  check(u_axil.aw_cycle == c && u_axil.w_cycle == c, $sformatf(
        "CTRL write not taken in cycle %0d (AW %0d W %0d)", c, u_axil.aw_cycle, u_axil.w_cycle));
  check(clear_cycle == c + 1, $sformatf("clear in cycle %0d, expected %0d", clear_cycle, c + 1));
  check(u_axil.ar_cycle == first, $sformatf(
        "register read in cycle %0d, expected the first cycle after the clear %0d",
        u_axil.ar_cycle, first));
  check(taken_at(syn_taken, first), "syndrome beat not taken in the first cycle after the clear");
  check(taken_at(op_taken, first), "op not taken in the first cycle after the clear");
  check(taken_at(raw_taken, first), "raw outcome not taken in the first cycle after the clear");

  // outputs held across the clear are delivered
  u_op_out.hold_until = cycle + 50;
  u_meas_out.hold_until = cycle + 60;
  wait (done == 4);
  run_shots(MEM_Z, 2, 2 * D + 1, 10000);
  drain(400000);
  end_checks();
  $display("outcomes in flight at the clear: %0d, discarded: %0d", in_flight,
           plant.expected_discards);
endtask

// A stream of one round and an op of that round, both offered in cycle at.
task automatic first_cycle_inputs(input longint at);
  /*verilator no_inline_task*/
  send_op(make_op(OPC_H, NQ - 2, 0, planned_round), -1, at);
  send_beat(random_beat(), (1 << SYN_FIRST) | (1 << SYN_FINAL) | (1 << SYN_X_VALID) |
            (1 << SYN_Z_VALID), at);
endtask

// Reset in mid-traffic, then a register write and read and a transfer on every stream input in
// the first cycle after reset.
task automatic test_reset_traffic();
  /*verilator no_inline_task*/
  qec_shot shot_a, shot_b;
  longint release_cycle;
  logic [31:0] data;
  logic [1:0] resp;
  fork
    run_shot(MEM_Z, 3 * D, 10000, 40, 0, shot_a);
  join_none
  while (round_next < D + 4) @(posedge clk);
  u_op_out.ready_percent = 50;
  repeat ($urandom_range(3, 30)) @(posedge clk);
  reset_begin(3, release_cycle);
  u_op_out.ready_percent = 100;
  disable fork;
  reset_after_traffic(release_cycle);
endtask

// Offers a transfer on every input, a register write and a read in the first cycle after reset.
task automatic reset_after_traffic(input longint release_cycle);
  /*verilator no_inline_task*/
  qec_shot shot_b;
  logic [31:0] data;
  logic [1:0] resp;
  int done;
  u_syn.start_in_reset = 1;
  u_op.start_in_reset = 1;
  u_raw.start_in_reset = 1;
  u_raw.push(RAW_W'(1), 0, release_cycle);
  done = 0;
  fork
    begin
      first_cycle_inputs(release_cycle);
      done++;
    end
    begin
      u_axil.write_at(release_cycle, REG_IRQ_MASK, 32'h4, resp);
      done++;
    end
    begin
      u_axil.read_at(release_cycle, REG_ROUNDS, data, resp);
      done++;
    end
  join_none
  reset_end(release_cycle);
  while (cycle <= release_cycle + 1) @(posedge clk);
  check(taken_at(syn_taken, release_cycle), "syndrome beat not taken in the first cycle after reset");
  check(taken_at(op_taken, release_cycle), "op not taken in the first cycle after reset");
  check(taken_at(raw_taken, release_cycle), "raw outcome not taken in the first cycle after reset");
  check(u_axil.aw_cycle == release_cycle && u_axil.w_cycle == release_cycle, $sformatf(
        "register write taken in cycles %0d and %0d, expected %0d", u_axil.aw_cycle,
        u_axil.w_cycle, release_cycle));
  check(u_axil.ar_cycle == release_cycle, $sformatf(
        "register read taken in cycle %0d, expected %0d", u_axil.ar_cycle, release_cycle));
  wait (done == 3);
  reg_expect(REG_IRQ_MASK, 32'h4, "IRQ_MASK written in the first cycle after reset");
  run_shots(MEM_Z, 2, 2 * D + 1, 10000);
  drain(400000);
  end_checks();
endtask

// Ports in reset and in the first cycle after it, from idle and from an interrupt.
task automatic test_reset_first_cycle();
  /*verilator no_inline_task*/
  longint release_cycle;
  reg_write(REG_IRQ_MASK, 32'h40);
  u_raw.push(RAW_W'(0), 0, 0);
  while (!irq) @(posedge clk);
  fork
    forever begin
      @(posedge clk);
      if (!rst_n) check(!irq, "irq high in reset");
      if (rst_n && cycle == reset_release)
        check(s_axil_awready && s_axil_wready && s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid && s_axis_syn_tready && s_axis_op_tready && s_axis_meas_tready &&
              !m_axis_op_tvalid && !m_axis_meas_tvalid && !irq,
              $sformatf("first cycle after reset: aw %0b w %0b ar %0b b %0b r %0b syn %0b op %0b meas %0b opv %0b measv %0b irq %0b",
                        s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                        s_axil_rvalid, s_axis_syn_tready, s_axis_op_tready, s_axis_meas_tready,
                        m_axis_op_tvalid, m_axis_meas_tvalid, irq));
    end
  join_none
  reset_begin(5, release_cycle);
  reset_after_traffic(release_cycle);
  reg_expect(REG_ERR, 32'h40, "ERR after the unpaired outcome of the first cycle");
endtask

// Q1: ONE-TYPE PERFECT BEATS
task automatic latency_figure(input string what, input qec_shot shots[$], input longint limit);
  /*verilator no_inline_task*/
  longint worst;
  worst = 0;
  foreach (shots[i]) begin
    longint latency;
    if (shots[i].perfect_cycle < 0 || shots[i].last_out_cycle < 0) begin
      check(0, $sformatf("shot %0d has no latency", shots[i].id));
      continue;
    end
    latency = shots[i].last_out_cycle - shots[i].perfect_cycle;
    if (latency > worst) worst = latency;
    check(latency <= limit, $sformatf(
          "shot %0d (%s memory, rounds %0d to %0d): %0d cycles from the FINAL beat to the last corrected outcome, over %0d",
          shots[i].id, shots[i].kind == MEM_Z ? "Z" : "X", shots[i].r0, shots[i].last, latency,
          limit));
  end
  figure(what, worst, "cycles");
endtask

task automatic test_q1_one_type();
  /*verilator no_inline_task*/
  qec_shot shot, all[$];
  run_shot(MEM_Z, 3 * D, 10000, 0, 0, shot);
  all.push_back(shot);
  drain();
  run_shot(MEM_X, 3 * D, 10000, 0, 0, shot);
  all.push_back(shot);
  drain();
  for (int i = 0; i < 4; i++) begin
    run_shot(i % 2 ? MEM_X : MEM_Z, 3 * D + i, 10000, 0, 0, shot);
    all.push_back(shot);
  end
  drain();
  end_checks();
  latency_figure("Q1 FINAL beat to last corrected outcome, one-type PERFECT", all, 1665);
endtask

// Q2: 49 DATA MEASURES, AND 64 MEASURES PENDING
task automatic test_q2_pending();
  /*verilator no_inline_task*/
  qec_shot shot;
  int base;
  run_shots(MEM_Z, 2, 3 * D, 10000);
  drain();
  check(raw_stall_cycles == 0, "a raw outcome was refused");

  // data measures, the other frame qubits, and one more that must wait for a slot
  base = plant.meas.size();
  for (int q = NDATA; q < NQ; q++) extra_final_qubits.push_back(q);
  extra_final_qubits.push_back(NQ - 1);
  hold_perfect = 1;
  fork
    run_shot(MEM_Z, 2 * D, 10000, 0, 0, shot);
  join_none
  while (plant.meas.size() < base + NQ || plant.fwd_next < base + NQ || plant.raw_fifo.size() > 0)
    @(posedge clk);
  repeat (50) @(posedge clk);
  reg_expect(REG_FLIPQ_LEVEL, NQ, "FLIPQ_LEVEL with 64 measures pending");
  reg_expect(REG_OUTQ_LEVEL, NQ, "OUTQ_LEVEL with 64 measures pending");
  reg_expect_range(REG_OPQ_LEVEL, NQ - 1, NQ, "OPQ_LEVEL with 64 measures pending");
  check(plant.fwd_next == base + NQ, "a 65th measure was forwarded with the flip queue full");
  check(raw_stall_cycles == 0, $sformatf("raw outcomes refused for %0d cycles", raw_stall_cycles));
  hold_perfect = 0;
  drain();
  end_checks();
endtask

// Q3: LOGICAL FAILURES
task automatic test_q3_noisy();
  /*verilator no_inline_task*/
  int shots;
  int p_ppm;
  shots = D == 3 ? 40 : 16;
  p_ppm = D == 3 ? 30000 : 20000;
  run_shots(MEM_Z, shots, 3 * D, p_ppm);
  drain();
  end_checks();
  figure($sformatf("logical failures of a Z memory of %0d rounds at p = %0.1f%%", 3 * D,
                   p_ppm / 10000.0), plant.logical_failures, $sformatf("of %0d shots", shots));
  check(plant.outcomes_compared >= (shots - plant.logical_failures) * NDATA,
        "outcomes of correct shots left unchecked");
endtask

// Q5: LATE AND OUT-OF-ORDER MEASURES AMONG WAITING ONES
task automatic test_q5_order();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot shot;
  logic [OP_W-1:0] start_ops[$];
  logic [OP_W-1:0] final_ops[$];
  int unsigned r0;
  int n;
  beat_bits_t data;
  bit [4:0] user;
  n = 40;
  shot = plant.plan_shot(MEM_Z, n, 10000, planned_round);
  r0 = shot.r0;
  plant.shot_ops(shot, start_ops, final_ops);
  foreach (start_ops[i]) send_op(start_ops[i], shot.id);
  send_op(make_op(OPC_X, NDATA + 1, 0, r0));
  send_op(make_op(OPC_H, NDATA, 0, r0 + 2));
  send_op(make_op(OPC_MZ, NDATA, 0, r0 + 2));  // waits
  while (shot.ops_accepted < start_ops.size()) @(posedge clk);
  for (int k = 0; k < n; k++) send_beat(shot.beat[k], shot.user[k], beat_time(40));
  while (round_next < r0 + 10) @(posedge clk);
  send_op(make_op(OPC_MZ, NDATA + 1, 0, r0 + 3));  // late
  send_op(make_op(OPC_H, NDATA + 2, 0, r0 + 30));
  send_op(make_op(OPC_MX, NDATA + 2, 0, r0 + 30));  // waits
  send_op(make_op(OPC_MZ, NDATA + 3, 0, r0 + 5));  // takes r0 + 30
  expected[ERR_LATE] = 1;
  expected[ERR_STAMP] = 1;
  while (round_next < r0 + 35) @(posedge clk);
  send_op(make_op(OPC_X, NDATA + 4, 0, r0 + 12));  // r0 + 30 passed: keeps r0 + 12, late
  send_op(make_op(OPC_MZ, NDATA + 4, 0, r0 + 12));  // late
  send_op(make_op(OPC_MZ, NDATA + 5, 0, r0 + 36));  // waits
  send_op(make_op(OPC_MX, NDATA + 6, 0, r0 + 33));  // takes r0 + 36
  expected[ERR_LATE] += 2;
  expected[ERR_STAMP] += 1;
  foreach (final_ops[i]) send_op(final_ops[i], shot.id);
  while (!plant.finals_ready(shot)) @(posedge clk);
  plant.perfect_beat(shot, data, user);
  perfect_wait.push_back(shot);
  send_beat(data, user, beat_time(40));
  drain();
  expect_error_counts(expected);
  end_checks();
endtask

// FRAME RULES
// Each op class on frame bits set at random, with the frame read back after the queues drain.
function automatic logic [OP_W-1:0] random_op(input opclass_e cls);
  int a, b;
  logic [OP_CODE_W-1:0] code;
  a = $urandom_range(0, NQ - 1);
  b = (a + $urandom_range(1, NQ - 1)) % NQ;
  case (cls)
    OPCLASS_PAULI: code = OPC_X + OP_CODE_W'($urandom_range(0, 2));
    OPCLASS_CLIFFORD1: code = OPC_H + OP_CODE_W'($urandom_range(0, 4));
    OPCLASS_CLIFFORD2: code = OPC_CNOT + OP_CODE_W'($urandom_range(0, 2));
    OPCLASS_ROTATION: code = OPC_T + OP_CODE_W'($urandom_range(0, 2));
    OPCLASS_MEASURE: code = OPC_MZ + OP_CODE_W'($urandom_range(0, 1));
    default: code = OPC_RESET;
  endcase
  return make_op(code, a, b, round_next, $urandom_range(0, 255)) |
      (OP_W'($urandom_range(0, 3)) << 46) | (OP_W'($urandom_range(0, 3)) << 54);
endfunction

task automatic check_frame(input string when);
  /*verilator no_inline_task*/
  logic [31:0] lo, hi, zlo, zhi;
  mask_t model_x, model_z;
  plant.checkpoint();
  reg_read(REG_FRAME_X_LO, lo);
  reg_read(REG_FRAME_X_HI, hi);
  reg_read(REG_FRAME_Z_LO, zlo);
  reg_read(REG_FRAME_Z_HI, zhi);
  u_sb.exp_frame(model_x, model_z);
  check({hi, lo} == model_x && {zhi, zlo} == model_z, $sformatf(
        "%s: frame X %016h Z %016h, the model X %016h Z %016h", when, {hi, lo}, {zhi, zlo},
        model_x, model_z));
  check({hi, lo} == plant.frame.fx && {zhi, zlo} == plant.frame.fz, $sformatf(
        "%s: frame X %016h Z %016h, the plant's frame X %016h Z %016h", when, {hi, lo},
        {zhi, zlo}, plant.frame.fx, plant.frame.fz));
endtask

task automatic test_frame_ops();
  /*verilator no_inline_task*/
  opclass_e classes[6] = '{OPCLASS_PAULI, OPCLASS_CLIFFORD1, OPCLASS_CLIFFORD2, OPCLASS_ROTATION,
                           OPCLASS_MEASURE, OPCLASS_RESET};
  traffic_random(70, 60);
  for (int q = 0; q < NQ; q++) if ($urandom_range(0, 1)) send_op(make_op(OPC_H, q, 0, round_next));
  foreach (classes[c]) begin
    for (int i = 0; i < 48; i++) send_op(random_op(OPCLASS_PAULI));
    for (int i = 0; i < 48; i++) send_op(random_op(classes[c]));
    drain();
    check_frame(classes[c].name());
  end
  for (int i = 0; i < 400; i++) send_op(random_op(opclass_e'($urandom_range(1, 6))));
  drain();
  traffic_random(100, 100);
  end_checks();
endtask

`include "jrb_qec_tb_tests_meet.svh"
`include "jrb_qec_tb_tests_rate.svh"
`include "jrb_qec_tb_tests_mutants.svh"

// TEST LIST
task automatic run_test(input string name);
  /*verilator no_inline_task*/
  do_reset();
  case (name)
    "qec_stream_done_each": test_stream_done_each();
    "qec_zmem_p0": test_zmem_p0();
    "qec_zmem_p1": test_zmem_p1();
    "qec_xmem": test_xmem();
    "qec_both_perfect": test_both_perfect();
    "qec_backpressure": test_backpressure();
    "qec_err_no_stream": test_err_no_stream();
    "qec_err_perfect": test_err_perfect();
    "qec_err_first": test_err_first();
    "qec_err_bad_op": test_err_bad_op();
    "qec_err_late": test_err_late();
    "qec_err_stamp": test_err_stamp();
    "qec_err_unpaired": test_err_unpaired();
    "qec_clear_traffic": test_clear_traffic();
    "qec_reset_traffic": test_reset_traffic();
    "qec_reset_first_cycle": test_reset_first_cycle();
    "qec_q1_one_type": test_q1_one_type();
    "qec_q2_pending": test_q2_pending();
    "qec_q3_noisy": test_q3_noisy();
    "qec_q5_order": test_q5_order();
    "qec_frame_ops": test_frame_ops();
    "qec_meet_op_beat": test_meet_op_beat();
    "qec_meet_frame_read": test_meet_frame_read();
    "qec_meet_counter_read": test_meet_counter_read();
    "qec_meet_clear_input": test_meet_clear_input();
    "qec_meet_clear_output": test_meet_clear_output();
    "qec_meet_raw_first": test_meet_raw_first();
    "qec_meet_err_w1c": test_meet_err_w1c();
    "qec_meet_counters": test_meet_counters();
    "qec_meet_clear_counters": test_meet_clear_counters();
    "qec_meet_config_first": test_meet_config_first();
    "qec_window_worst": test_window_worst();
    "qec_throughput": test_throughput();
    "qec_latency": test_latency();
    "qec_latency_chain": test_latency_chain();
    "qec_d7_memory": test_d7_memory();
    "qec_regs": test_regs();
    "qec_random_mix": test_random_mix();
    "qec_random_clear": test_random_clear();
    "qec_random_ops": test_random_ops();
    "qec_plan_errors": test_plan_errors();
    "qec_plan_late": test_plan_late();
    "qec_plan_queues": test_plan_queues();
    "qec_plan_corrq": test_plan_corrq();
    "qec_plan_clear": test_plan_clear();
    "qec_plan_last_rows": test_plan_last_rows();
    "qec_plan_carry": test_plan_carry();
    default: begin
      errors++;
      $error("unknown test %s", name);
    end
  endcase
endtask
