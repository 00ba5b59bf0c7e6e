// TEST PLAN
// Each test here aims at points of the test plan that the other tests reach only by chance or
// not at all, and requires at its end that the testbench points it aims at were hit.

function automatic void expect_point(input string name);
  int count;
  count = u_cover.hits_of(name);
  check(count > 0, $sformatf("cover point %s not hit (%0d)", name, count));
endfunction

localparam logic [SYN_USER_W-1:0] PLAN_BOTH = (1 << SYN_X_VALID) | (1 << SYN_Z_VALID);
localparam logic [SYN_USER_W-1:0] PLAN_ONE_ROUND = PLAN_BOTH | (1 << SYN_FIRST) |
    (1 << SYN_FINAL);

// Streams of one round with no defects move both frontiers on by one round each.
task automatic plan_quiet_rounds(input int count);
  /*verilator no_inline_task*/
  for (int i = 0; i < count; i++) send_beat('0, PLAN_ONE_ROUND);
endtask

task automatic plan_wait_syn_idle();
  /*verilator no_inline_task*/
  for (int i = 0; i < 100000 && !u_syn.idle(); i++) @(posedge clk);
  repeat (2) @(posedge clk);
endtask

// ERROR COUNTERS
// Every error case once or twice, each counter read back, and a stream of one round.
task automatic test_plan_errors();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot shot, open_shot;
  int unsigned first;

  // outcomes with nothing reserved
  for (int i = 0; i < 2; i++) u_raw.push(RAW_W'($urandom), 0, 0);
  expected[ERR_UNPAIRED] = 2;
  drain();

  // beats with no open stream, one of them with PERFECT
  send_beat(random_beat(), PLAN_BOTH);
  send_beat(random_beat(), (1 << SYN_PERFECT) | (1 << SYN_Z_VALID));
  expected[ERR_NO_STREAM] = 2;
  expected[ERR_PERFECT] = 1;

  // a stream of one round, then PERFECT without FINAL inside a stream
  send_beat(random_beat(), PLAN_ONE_ROUND);
  user_flip[2] = 1 << SYN_PERFECT;
  run_shot(MEM_Z, 2 * D, 10000, 0, 0, shot);
  expected[ERR_PERFECT]++;

  // FIRST inside an open stream
  open_shot = plant.plan_shot(MEM_Z, D, 10000, planned_round);
  open_shot.aborted = 1;
  for (int k = 0; k < D; k++) send_beat(open_shot.beat[k], open_shot.user[k]);
  run_shot(MEM_Z, 2 * D + 1, 10000, 0, 0, shot);
  expected[ERR_FIRST] = 1;

  // an unknown opcode and a CZ on one qubit
  send_op(make_op(8'h7F, NDATA, NDATA + 1, planned_round));
  send_op(make_op(OPC_CZ, NDATA + 2, NDATA + 2, planned_round));
  expected[ERR_BAD_OP] = 2;
  drain();

  // a late op once the rounds have passed its stamp
  first = round_next;
  bare_stream(D, 10000);
  drain();
  send_op(make_op(OPC_H, NDATA + 3, 0, first));
  expected[ERR_LATE] = 1;

  // a stamp below the one before
  send_op(make_op(OPC_H, NDATA + 4, 0, planned_round + 3));
  send_op(make_op(OPC_MZ, NDATA + 4, 0, planned_round + 1));
  expected[ERR_STAMP] = 1;
  plan_quiet_rounds(3);
  drain();

  expect_error_counts(expected);
  end_checks();
  expect_point("cp_qec_err_no_stream");
  expect_point("cp_qec_err_perfect");
  expect_point("cp_qec_err_first");
  expect_point("cp_qec_err_bad_op");
  expect_point("cp_qec_err_late");
  expect_point("cp_qec_err_stamp");
  expect_point("cp_qec_err_unpaired");
  expect_point("cp_qec_one_round_stream");
endtask

// LATE OPS, OUT-OF-ORDER STAMPS AND INSERTED X
task automatic test_plan_late();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  qec_shot shot;
  int unsigned first;
  run_shot(MEM_Z, 2 * D, 10000, 0, 0, shot);
  drain();
  first = round_next;
  bare_stream(D, 10000);
  drain();

  // one late op of each class
  send_op(make_op(OPC_Z, NDATA, 0, first));
  send_op(make_op(OPC_S, NDATA + 1, 0, first));
  send_op(make_op(OPC_TDG, NDATA + 2, 0, first));
  send_op(make_op(OPC_MX, NDATA + 3, 0, first));
  send_op(make_op(OPC_RESET, NDATA + 4, 0, first));
  expected[ERR_LATE] = 5;
  drain();

  // X inserted ahead of a rotation on time, and ahead of a late one
  send_op(make_op(OPC_X, NDATA + 5, 0, planned_round));
  send_op(make_op(OPC_T, NDATA + 5, 0, planned_round));
  send_op(make_op(OPC_Y, NDATA + 6, 0, planned_round));
  drain();
  plan_quiet_rounds(2);
  drain();
  send_op(make_op(OPC_PHASE, NDATA + 6, 0, round_next - 1, 77));
  expected[ERR_LATE]++;

  // a stamp below the one before, held until the rounds reach the higher stamp
  send_op(make_op(OPC_H, NDATA + 7, 0, planned_round + 2));
  send_op(make_op(OPC_MZ, NDATA + 7, 0, planned_round));
  expected[ERR_STAMP] = 1;
  plan_quiet_rounds(2);
  drain();

  expect_error_counts(expected);
  end_checks();
  expect_point("cp_qec_inserted_x");
  expect_point("cp_qec_late_forward");
endtask

// FULL QUEUES
// The op queue behind a held output, then 65 measures stamped ahead of the rounds: 64 are
// forwarded and wait at the frame pointer on both frontiers, and their outcomes fill the outcome
// queue.
task automatic test_plan_queues();
  /*verilator no_inline_task*/
  int base;
  longint delivered;
  int unsigned stamp;

  u_op_out.hold_until = 64'h7fff_ffff_ffff;
  for (int i = 0; i < OPQ_DEPTH + 8; i++)
    send_op(make_op(OPC_H, NDATA + i % (NQ - NDATA), 0, planned_round));
  for (int i = 0; i < 4000 && op_stall_cycles < 50; i++) @(posedge clk);
  check(op_stall_cycles >= 50, $sformatf("the op stream stalled only %0d cycles", op_stall_cycles));
  reg_expect_range(REG_OPQ_LEVEL, OPQ_DEPTH - 1, OPQ_DEPTH, "OPQ_LEVEL with m_axis_op held");
  u_op_out.hold_until = cycle + 10;
  drain();

  base = plant.meas.size();
  stamp = planned_round + 2;
  delivered = u_meas_out.received;
  for (int i = 0; i <= FLIPQ_DEPTH; i++)
    send_op(make_op(i % 2 ? OPC_MX : OPC_MZ, NDATA + i % (NQ - NDATA), 0, stamp));
  for (int i = 0; i < 20000; i++) begin
    @(posedge clk);
    if (plant.fwd_next >= base + FLIPQ_DEPTH && plant.raw_fifo.size() == 0 && u_raw.idle()) break;
  end
  repeat (50) @(posedge clk);
  check(plant.fwd_next == base + FLIPQ_DEPTH, $sformatf(
        "%0d measures forwarded, expected %0d with the flip queue full", plant.fwd_next - base,
        FLIPQ_DEPTH));
  reg_expect(REG_FLIPQ_LEVEL, FLIPQ_DEPTH, "FLIPQ_LEVEL with the measures held");
  reg_expect(REG_OUTQ_LEVEL, OUTQ_DEPTH, "OUTQ_LEVEL with the measures held");
  check(u_meas_out.received == delivered, "a corrected outcome left before the frontiers passed");
  check(raw_stall_cycles == 0, $sformatf("raw outcomes refused for %0d cycles", raw_stall_cycles));

  plan_quiet_rounds(2);
  drain();
  check(u_meas_out.received == delivered + FLIPQ_DEPTH + 1, $sformatf(
        "%0d corrected outcomes after the rounds passed, expected %0d",
        u_meas_out.received - delivered, FLIPQ_DEPTH + 1));
  end_checks();
endtask

// FULL CORRECTION QUEUE
// An op waits on an X frontier that an open stream holds with one uncommitted X layer, while
// the Z decoder commits rows behind it until its correction queue and ring are full and the
// syndrome stream stalls. A clear then ends the stall with the Z decoder stopped in its commit.
task automatic test_plan_corrq();
  /*verilator no_inline_task*/
  int unsigned r0;
  logic [31:0] status, frontier, stalls;
  reg_write(REG_CONFIG, 0);
  r0 = planned_round;
  send_op(make_op(OPC_H, NQ - 1, 0, r0 + 1));
  while (!u_op.idle()) @(posedge clk);
  send_beat(random_beat(), PLAN_BOTH | (1 << SYN_FIRST));
  for (int k = 0; k < 2 * (CORRQ_DEPTH + 3 * D); k++) send_beat(random_beat(), 1 << SYN_Z_VALID);
  for (int i = 0; i < 200000 && syn_stall_cycles < 200; i++) @(posedge clk);
  check(syn_stall_cycles >= 200, $sformatf("the syndrome stream stalled only %0d cycles",
                                           syn_stall_cycles));
  reg_read(REG_STATUS, status);
  check(status[0] && status[2], $sformatf("STATUS %08h with the Z decoder held", status));
  reg_read(type_reg(TYPE_X, TREG_FRONTIER), frontier);
  check(frontier == r0, $sformatf("FRONTIER_X %0d, expected %0d", frontier, r0));
  reg_read(type_reg(TYPE_Z, TREG_STALLS), stalls);
  check(stalls > 0, "STALLS_Z reads 0 with the syndrome stream stalled");
  check(u_sb.rows_owed(TYPE_Z) >= CORRQ_DEPTH, $sformatf(
        "%0d Z rows of the model not applied, expected a full correction queue",
        u_sb.rows_owed(TYPE_Z)));

  flush_inputs();
  reg_write(REG_CTRL, 32'h1);
  drain();
  run_shots(MEM_Z, 1, 2 * D + 1, 10000);
  drain();
  end_checks();
  expect_point("cp_qec_stalls");
  expect_point("cp_qec_clear_open_stream");
endtask

// CLEARS AND A RESET
// A clear while both decoders run windows of all defects, one with outcomes owed, one with the
// block idle, then a reset with a stream open.
task automatic test_plan_clear();
  /*verilator no_inline_task*/
  logic [31:0] status, x_max, z_max, discards;
  qec_shot shot;

  // decoders busy: outcomes toggle every round, so every vertex is a defect
  send_beat('0, PLAN_BOTH | (1 << SYN_FIRST));
  for (int k = 1; k <= 2 * D; k++) send_beat(k % 2 ? ~beat_bits_t'(0) : '0, PLAN_BOTH);
  while (!u_syn.idle()) @(posedge clk);
  reg_read(REG_STATUS, status);
  reg_write(REG_CTRL, 32'h1);
  check(status[1] && status[2], $sformatf("STATUS %08h, expected both decoders busy", status));
  repeat (10) @(posedge clk);
  read_window_max(x_max, z_max);
  check(x_max == 0 && z_max == 0, $sformatf(
        "a window ended before the clear (WINDOW_MAX_X %0d, WINDOW_MAX_Z %0d)", x_max, z_max));
  run_shots(MEM_Z, 1, 2 * D + 1, 10000);
  drain();

  // outcomes owed: measures forwarded, their outcomes slow
  raw_latency_min = 3000;
  raw_latency_max = 3000;
  for (int i = 0; i < 4; i++) send_op(make_op(i % 2 ? OPC_MX : OPC_MZ, NDATA + i, 0, planned_round));
  while (plant.fwd_next < plant.meas.size()) @(posedge clk);
  repeat (20) @(posedge clk);
  check(plant.raw_fifo.size() == 4, $sformatf("%0d outcomes in flight, expected 4",
                                              plant.raw_fifo.size()));
  reg_write(REG_CTRL, 32'h1);
  raw_latency_min = 4;
  raw_latency_max = 40;
  drain();
  reg_read(REG_DISCARDS, discards);
  check(discards == 4, $sformatf("DISCARDS %0d, expected 4", discards));

  // idle
  reg_write(REG_CTRL, 32'h1);
  repeat (10) @(posedge clk);
  run_shots(MEM_X, 1, 2 * D + 1, 10000);
  drain();
  end_checks();

  // reset with a stream open
  send_beat(random_beat(), PLAN_BOTH | (1 << SYN_FIRST));
  send_beat(random_beat(), PLAN_BOTH);
  plan_wait_syn_idle();
  check(stream_open, "no stream open before the reset");
  do_reset();
  run_shots(MEM_Z, 1, 2 * D + 1, 10000);
  drain();
  end_checks();
  expect_point("cp_qec_discards");
  expect_point("cp_qec_clear_open_stream");
  expect_point("cp_qec_reset_open_stream");
endtask

// LAST WINDOWS OF EVERY SIZE
// A Z memory of n noisy rounds gives the Z decoder n + 1 layers and an immediate end mark, and
// the X decoder n - 1 layers after its reference round and a deferred end mark. n from 2 to W + 1
// gives last windows of 1 to W rows, and a deferred mark on layer W - 1. X memories mirror it.
task automatic test_plan_last_rows();
  /*verilator no_inline_task*/
  qec_shot shot;
  for (int n = 2; n <= 2 * D + 1; n++) run_shot(MEM_Z, n, 10000, 0, 0, shot);
  for (int n = 2; n <= 2 * D + 1; n++) run_shot(MEM_X, n, 10000, 0, 0, shot);
  drain();
  end_checks();
  expect_point("cp_qec_one_type_perfect_x");
  expect_point("cp_qec_one_type_perfect_z");
endtask

// CARRIED FLIPS
// One outcome flipped in one round gives defects in the last committed row of a window and in
// the row above, which the stabilizer edge between them explains, so its flip carries into the
// next window. The model confirms the carry before the shot runs.
task automatic test_plan_carry();
  /*verilator no_inline_task*/
  qec_shot shot;
  qec_pattern pattern;
  int n;
  int s;
  n = 3 * D;
  s = S / 2;
  for (int t = 0; t < 2; t++) begin
    bit [335:0] defects;
    bit [685:0] corr;
    bit [23:0] carry;
    int passes;
    defects = '0;
    defects[(D-1)*S+s] = 1;
    defects[D*S+s] = 1;
    passes = jrb_qec_model_dpi::qm_dpi_decode_window_type(D, t, 2 * D, t == TYPE_X, 1, defects,
                                                          corr, carry);
    check(passes > 0 && carry[s] == 1, $sformatf(
          "the model carries %06h from a first %s window with defects at rows %0d and %0d", carry,
          t == TYPE_X ? "X" : "Z", D - 1, D));
  end
  for (int kind = 0; kind < 2; kind++) begin
    pattern = new(n);
    // the random type's layers start one round later
    if (kind == 0) begin
      pattern.flips[D-1][S+s] = 1;
      pattern.flips[D][s] = 1;
    end else begin
      pattern.flips[D-1][s] = 1;
      pattern.flips[D][S+s] = 1;
    end
    run_shot(kind == 0 ? MEM_Z : MEM_X, n, 0, 0, 0, shot, pattern);
  end
  drain();
  end_checks();
endtask
