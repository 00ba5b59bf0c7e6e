// REQUESTS THAT MEET
// Each case aims two requests at one cycle of the interface document's table.

function automatic longint count_before(input longint taken[$], input longint at);
  longint n;
  n = 0;
  foreach (taken[i]) if (taken[i] < at) n++;
  return n;
endfunction

task automatic wait_cycle(input longint c);
  /*verilator no_inline_task*/
  while (cycle <= c) @(posedge clk);
endtask

// an op stamped ROUND with the beat of that round: on time; one cycle later: late
task automatic test_meet_op_beat();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  longint c;
  int unsigned r;
  r = planned_round;
  c = cycle + 5;
  send_op(make_op(OPC_H, NQ - 1, 0, r), -1, c);
  send_beat(random_beat(), (1 << SYN_FIRST) | (1 << SYN_X_VALID) | (1 << SYN_Z_VALID), c);
  wait_cycle(c + 1);
  check(taken_at(op_taken, c) && taken_at(syn_taken, c), $sformatf(
        "op and beat not both taken in cycle %0d", c));
  c = cycle + 5;
  send_beat(random_beat(), (1 << SYN_X_VALID) | (1 << SYN_Z_VALID), c);
  send_op(make_op(OPC_H, NQ - 1, 0, r + 1), -1, c + 1);
  wait_cycle(c + 2);
  check(taken_at(syn_taken, c) && taken_at(op_taken, c + 1), $sformatf(
        "beat in cycle %0d and op in cycle %0d not taken", c, c + 1));
  expected[ERR_LATE] = 1;
  send_beat(random_beat(), (1 << SYN_FINAL) | (1 << SYN_X_VALID) | (1 << SYN_Z_VALID));
  drain();
  expect_error_counts(expected);
  end_checks();
endtask

// Reads of the frame while correction rows are applied. The rows are seen at the correction
// interface handshake; the frame unit applies each a fixed number of cycles later, which the
// interface does not show, so the lag is taken from the reads themselves (at most 2 cycles) and
// must then hold for every read: each read is one capture of the frame as it stood at the start of
// its AR cycle, with every row applied before that cycle and none after. The data qubits' bits are
// zero once a shot's resets have executed, which is before its first row.
function automatic void frame_from_rows(input longint from, input longint limit,
                                        output mask_t fx, output mask_t fz);
  fx = '0;
  fz = '0;
  foreach (row_cycle[i]) begin
    if (row_cycle[i] < limit && row_cycle[i] >= from) begin
      if (row_type[i] == TYPE_X) fz ^= row_bits[i];
      else fx ^= row_bits[i];
    end
  end
endfunction

task automatic test_meet_frame_read();
  /*verilator no_inline_task*/
  qec_shot shot;
  logic [31:0] lo, zlo;
  logic [1:0] resp;
  longint at, start;
  int hits, reads, lag;
  mask_t fx, fz;
  bit running;
  hits = 0;
  reads = 0;
  lag = -1;
`ifdef QEC_TB_NETLIST
  check(0, "the frame read test times its reads by the correction interface, which a netlist lacks");
`endif
  for (int attempt = 0; attempt < 4 && hits < 6; attempt++) begin
    int known;
    running = 1;
    start = cycle;
    known = plant.shots.size();
    fork
      begin
        qec_shot mine;
        run_shot(MEM_Z, 6 * D, 50000, 25, 0, mine);
        while (!u_syn.idle()) @(posedge clk);
        repeat (200) @(posedge clk);
        running = 0;
      end
    join_none
    while (plant.shots.size() == known) @(posedge clk);
    shot = plant.shots[known];
    while (round_next < shot.r0 + 2) @(posedge clk);
    u_axil.random_timing = 0;
    while (running) begin
      int fits[$];
      // aim at a commit burst when one starts, else read at once
      for (int wait_cycles = 0; wait_cycles < 40 && running; wait_cycles++) begin
        @(negedge clk);
`ifndef QEC_TB_NETLIST
        if (dut.corr_x_bus.valid || dut.corr_z_bus.valid) break;
`endif
      end
      u_axil.read_at(cycle + 1, REG_FRAME_X_LO, lo, resp);
      at = u_axil.ar_cycle;
      u_axil.read_at(cycle + 1, REG_FRAME_Z_LO, zlo, resp);
      reads++;
      for (int l = 0; l <= 2; l++) begin
        frame_from_rows(start, at - l, fx, fz);
        if (lo == fx[31:0] && zlo == fz[31:0]) fits.push_back(l);
      end
      if (lag < 0 && fits.size() == 1) begin
        lag = fits[0];
        $display("correction rows reach the frame registers %0d cycles after their handshake", lag);
      end
      frame_from_rows(start, at - (lag < 0 ? 0 : lag), fx, fz);
      foreach (row_cycle[i]) if (row_cycle[i] == at - lag && row_bits[i] != 0 && lag >= 0) hits++;
      check(fits.size() > 0 && (lag < 0 || lo == fx[31:0] && zlo == fz[31:0]), $sformatf(
            "frame read with AR in cycle %0d: X %08h Z %08h, the rows applied before it give X %08h Z %08h",
            at, lo, zlo, fx[31:0], fz[31:0]));
    end
    u_axil.random_timing = 1;
    drain();
  end
  $display("%0d frame reads, %0d in the cycle a correction row reached the frame", reads, hits);
  check(hits > 0, "no frame read met a correction row");
  end_checks();
endtask

// reads of ROUND, ROUNDS and OPQ_LEVEL while beats and ops are taken
task automatic test_meet_counter_read();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [1:0] resp;
  logic [AXIL_AW-1:0] addr;
  longint at, expected;
  int hits;
  bit running;
  hits = 0;

  // beats at random spacing
  running = 1;
  fork
    begin
      longint t;
      t = cycle + 4;
      for (int k = 0; k < 80; k++) begin
        t += $urandom_range(1, 3);
        send_beat(random_beat(), (k == 0 ? 1 << SYN_FIRST : 0) | (k == 79 ? 1 << SYN_FINAL : 0) |
                  (1 << SYN_X_VALID) | (1 << SYN_Z_VALID), t);
      end
      while (!u_syn.idle()) @(posedge clk);
      running = 0;
    end
  join_none
  u_axil.random_timing = 0;
  while (running) begin
    addr = $urandom_range(0, 1) ? REG_ROUND : REG_ROUNDS;
    u_axil.read_at(cycle + 1, addr, data, resp);
    at = u_axil.ar_cycle;
    expected = count_before(syn_taken, at);
    if (taken_at(syn_taken, at)) hits++;
    check(data == expected, $sformatf("%s read with AR in cycle %0d: %0d, beats before it %0d",
                                      addr == REG_ROUND ? "ROUND" : "ROUNDS", at, data, expected));
  end
  check(hits > 0, "no ROUND or ROUNDS read met a beat");
  $display("%0d counter reads in the cycle of a beat", hits);
  drain();

  // ops held behind a rotation that waits for round ROUND + 3
  hits = 0;
  op_taken.delete();
  running = 1;
  fork
    begin
      longint t;
      send_op(make_op(OPC_T, NQ - 1, 0, round_next + 3));
      t = cycle + 4;
      for (int k = 0; k < 50; k++) begin
        t += $urandom_range(1, 4);
        send_op(make_op(OPC_H, NDATA + k % (NQ - NDATA), 0, round_next + 3), -1, t);
      end
      while (!u_op.idle()) @(posedge clk);
      running = 0;
    end
  join_none
  while (running) begin
    u_axil.read_at(cycle + 1, REG_OPQ_LEVEL, data, resp);
    at = u_axil.ar_cycle;
    expected = count_before(op_taken, at);
    if (taken_at(op_taken, at)) hits++;
    // an op in the intake stage may not be counted yet
    check(data == expected || data == expected - 1, $sformatf(
          "OPQ_LEVEL read with AR in cycle %0d: %0d, ops taken before it %0d", at, data, expected));
  end
  u_axil.random_timing = 1;
  check(hits > 0, "no OPQ_LEVEL read met an op");
  $display("%0d level reads in the cycle of an op", hits);
  for (int k = 0; k < 3; k++)
    send_beat(random_beat(), (k == 0 ? 1 << SYN_FIRST : 0) | (k == 2 ? 1 << SYN_FINAL : 0) |
              (1 << SYN_X_VALID) | (1 << SYN_Z_VALID));
  drain();
  end_checks();
endtask

// a transfer offered on every input in the clear cycle is taken in the cycle after
task automatic test_meet_clear_input();
  /*verilator no_inline_task*/
  longint c;
  logic [1:0] resp;
  run_shots(MEM_Z, 1, 2 * D, 10000);
  drain();
  c = cycle + 6;
  send_op(make_op(OPC_H, NQ - 1, 0, planned_round), -1, c + 1);
  send_beat(random_beat(), (1 << SYN_FIRST) | (1 << SYN_FINAL) | (1 << SYN_X_VALID), c + 1);
  u_raw.push(RAW_W'(1), 0, c + 1);
  u_axil.write_at(c, REG_CTRL, 32'h1, resp);
  wait_cycle(c + 2);
  check(clear_cycle == c + 1, $sformatf("clear in cycle %0d, expected %0d", clear_cycle, c + 1));
  check(!taken_at(syn_taken, c + 1) && !taken_at(op_taken, c + 1) && !taken_at(raw_taken, c + 1),
        "a transfer was taken in the clear cycle");
  check(taken_at(syn_taken, c + 2) && taken_at(op_taken, c + 2) && taken_at(raw_taken, c + 2),
        "the transfers offered in the clear cycle were not taken in the next one");
  run_shots(MEM_Z, 1, 2 * D, 10000);
  drain();
  end_checks();
endtask

// output handshakes in the clear cycle, and beats held across a clear
task automatic test_meet_clear_output();
  /*verilator no_inline_task*/
  longint c;
  logic [1:0] resp;
  for (int held = 0; held < 2; held++) begin
    u_meas_out.hold_until = 64'h7fff_ffff_ffff;
    send_op(make_op(OPC_H, NQ - 1, 0, planned_round));
    send_op(make_op(OPC_MZ, NQ - 1, 0, planned_round));
    while (!m_axis_meas_tvalid) @(posedge clk);
    u_op_out.hold_until = 64'h7fff_ffff_ffff;
    send_op(make_op(OPC_SX, NQ - 2, 0, planned_round));
    while (!m_axis_op_tvalid) @(posedge clk);
    c = cycle + 6;
    u_op_out.hold_until = held ? c + 20 : c + 1;
    u_meas_out.hold_until = held ? c + 25 : c + 1;
    u_axil.write_at(c, REG_CTRL, 32'h1, resp);
    wait_cycle(c + 30);
    check(clear_cycle == c + 1, $sformatf("clear in cycle %0d, expected %0d", clear_cycle, c + 1));
    if (held)
      check(u_op_out.last_handshake == c + 20 && u_meas_out.last_handshake == c + 25, $sformatf(
            "beats held across the clear taken in cycles %0d and %0d, expected %0d and %0d",
            u_op_out.last_handshake, u_meas_out.last_handshake, c + 20, c + 25));
    else
      check(u_op_out.last_handshake == c + 1 && u_meas_out.last_handshake == c + 1, $sformatf(
            "beats taken in cycles %0d and %0d, expected the clear cycle %0d",
            u_op_out.last_handshake, u_meas_out.last_handshake, c + 1));
    drain();
  end
  end_checks();
endtask

// a raw outcome in the first cycle a measure is presented pairs with it; one cycle earlier it is
// unpaired. The cycle is predicted from the measure before, as the op path has a fixed latency.
task automatic test_meet_raw_first();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  longint a, latency, presented, raw_at;
  int q, hits;
  latency = -1;
  hits = 0;
  for (int attempt = 0; attempt < 8; attempt++) begin
    bit early;
    q = NDATA + attempt;
    early = attempt % 2;
    send_op(make_op(OPC_H, q, 0, planned_round));
    drain();
    a = cycle + 5;
    forward_cycle.delete();
    manual_raw = 1;
    plant.forced_raw.push_back(1);
    send_op(make_op(OPC_MZ, q, 0, planned_round), -1, a);
    raw_at = -1;
    if (latency >= 0) begin
      raw_at = a + latency - early;
      u_raw.push(RAW_W'(1), 0, raw_at);
    end
    while (forward_cycle.size() == 0) @(posedge clk);
    presented = forward_cycle[0];
    wait_cycle(presented + 1);
    if (raw_at < 0 || raw_at < presented) begin
      // no outcome yet, or one that came before the slot: the slot gets its own now
      if (raw_at >= 0) expected[ERR_UNPAIRED]++;
      u_raw.push(RAW_W'(1), 0, 0);
    end
    if (latency >= 0 && presented == a + latency) begin
      hits++;
      check(taken_at(raw_taken, raw_at), $sformatf("outcome not taken in cycle %0d", raw_at));
    end else begin
      $display("measure taken in cycle %0d first presented in cycle %0d", a, presented);
    end
    latency = presented - a;
    drain();
  end
  check(hits >= 4, $sformatf("only %0d of the aimed outcomes met their cycle", hits));
  expect_error_counts(expected);
  end_checks();
endtask

// an ERR write of 1 in the cycle of a new case of that error leaves the bit set
task automatic test_meet_err_w1c();
  /*verilator no_inline_task*/
  int expected[NERR] = '{default: 0};
  longint c;
  logic [1:0] resp;
  u_raw.push(RAW_W'(0), 0, 0);
  expected[ERR_UNPAIRED] = 1;
  drain();
  for (int offset = -3; offset <= 1; offset++) begin
    c = cycle + 6;
    u_raw.push(RAW_W'(0), 0, c + offset);
    expected[ERR_UNPAIRED]++;
    u_axil.write_at(c, REG_ERR, 32'h40, resp);
    wait_cycle(c + 2);
    check(taken_at(raw_taken, c + offset) && u_axil.aw_cycle == c && u_axil.w_cycle == c,
          "the ERR write and the outcome missed their cycles");
    $display("ERR write of 0x40 in cycle %0d, unpaired outcome taken in cycle %0d", c, c + offset);
    if (offset >= 0) reg_expect(REG_ERR, 32'h40, $sformatf("ERR, write %0d cycles before the case", offset));
    else reg_expect(REG_ERR, 32'h0, $sformatf("ERR, write %0d cycles after the case", -offset));
  end
  reg_write(REG_ERR, 32'h40);
  reg_expect(REG_ERR, 32'h0, "ERR after a write with no new case");
  reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * ERR_UNPAIRED), expected[ERR_UNPAIRED], "ERR_COUNT[6]");
  end_checks();
endtask

// COUNTERS in the cycle of a beat and an unpaired outcome: the counters read 0
task automatic test_meet_counters();
  /*verilator no_inline_task*/
  longint c;
  logic [1:0] resp;
  send_beat(random_beat(), 1 << SYN_X_VALID);
  u_raw.push(RAW_W'(0), 0, 0);
  drain();
  c = cycle + 6;
  send_beat(random_beat(), 1 << SYN_X_VALID, c + 1);
  u_raw.push(RAW_W'(0), 0, c + 1);
  u_axil.write_at(c, REG_CTRL, 32'h2, resp);
  wait_cycle(c + 2);
  check(taken_at(syn_taken, c + 1) && taken_at(raw_taken, c + 1), "beat and outcome missed the cycle");
  $display("COUNTERS written in cycle %0d, acting in cycle %0d with a beat and an unpaired outcome",
           c, c + 1);
  reg_expect(REG_ROUNDS, 0, "ROUNDS after COUNTERS with a beat in its cycle");
  reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * ERR_NO_STREAM), 0, "ERR_COUNT[0] after COUNTERS");
  reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * ERR_UNPAIRED), 0, "ERR_COUNT[6] after COUNTERS");
  reg_expect(REG_ERR, (1 << ERR_NO_STREAM) | (1 << ERR_UNPAIRED), "ERR after COUNTERS");
  reg_expect(REG_ROUND, 2, "ROUND after COUNTERS");
  send_beat(random_beat(), 1 << SYN_X_VALID);
  drain();
  reg_expect(REG_ROUNDS, 1, "ROUNDS after one more beat");
  end_checks();
endtask

// CLEAR and COUNTERS in one write act in the same cycle
task automatic test_meet_clear_counters();
  /*verilator no_inline_task*/
  longint c;
  logic [1:0] resp;
  send_op(make_op(OPC_X, NQ - 1, 0, planned_round));
  send_op(make_op(OPC_T, NQ - 2, 0, planned_round + 5));
  send_beat(random_beat(), 1 << SYN_Z_VALID);
  drain();
  reg_expect(REG_OPQ_LEVEL, 1, "OPQ_LEVEL with a rotation waiting");
  c = cycle + 6;
  send_beat(random_beat(), 1 << SYN_Z_VALID, c);
  send_beat(random_beat(), 1 << SYN_Z_VALID, c + 1);
  u_axil.write_at(c, REG_CTRL, 32'h3, resp);
  wait_cycle(c + 3);
  check(clear_cycle == c + 1 && counters_cycle == c + 1, $sformatf(
        "clear in cycle %0d and counters in cycle %0d, expected both in %0d", clear_cycle,
        counters_cycle, c + 1));
  check(taken_at(syn_taken, c) && taken_at(syn_taken, c + 2), "beats missed their cycles");
  reg_expect(REG_ROUNDS, 1, "ROUNDS: only the beat after the clear cycle counts");
  reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * ERR_NO_STREAM), 1, "ERR_COUNT[0]");
  reg_expect(REG_OPQ_LEVEL, 0, "OPQ_LEVEL after the clear");
  reg_expect(REG_FRAME_X_LO, 0, "FRAME_X_LO after the clear");
  reg_expect(REG_FRAME_X_HI, 0, "FRAME_X_HI after the clear");
  drain();
  end_checks();
endtask

// a CONFIG write in the cycle of an accepted FIRST beat: the beat samples the old value
task automatic test_meet_config_first();
  /*verilator no_inline_task*/
  qec_shot shot;
  logic [OP_W-1:0] start_ops[$];
  logic [OP_W-1:0] final_ops[$];
  longint c;
  logic [1:0] resp;
  beat_bits_t data;
  bit [4:0] user;
  shot = plant.plan_shot(MEM_Z, 3 * D, 10000, planned_round);
  plant.shot_ops(shot, start_ops, final_ops);
  foreach (start_ops[i]) send_op(start_ops[i], shot.id);
  foreach (final_ops[i]) send_op(final_ops[i], shot.id);
  while (shot.ops_accepted < start_ops.size()) @(posedge clk);
  c = cycle + 6;
  send_beat(shot.beat[0], shot.user[0], c);
  next_beat_time = c + 1;
  for (int k = 1; k < shot.n; k++) send_beat(shot.beat[k], shot.user[k], beat_time(2));
  u_axil.write_at(c, REG_CONFIG, 32'h2, resp);
  wait_cycle(c + 1);
  check(taken_at(syn_taken, c) && u_axil.aw_cycle == c && u_axil.w_cycle == c,
        "the FIRST beat and the CONFIG write missed their cycle");
  while (!plant.finals_ready(shot)) @(posedge clk);
  plant.perfect_beat(shot, data, user);
  perfect_wait.push_back(shot);
  send_beat(data, user);
  drain();
  run_shots(MEM_X, 1, 3 * D, 10000);
  drain();
  end_checks();
endtask
