// REGISTER ACCESS
semaphore reg_lock = new(1);

task automatic reg_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] data);
  /*verilator no_inline_task*/
  reg_lock.get();
  u_axil.write_ok(addr, data);
  reg_lock.put();
endtask

task automatic reg_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] data);
  /*verilator no_inline_task*/
  reg_lock.get();
  u_axil.read_ok(addr, data);
  reg_lock.put();
endtask

task automatic reg_expect(input logic [AXIL_AW-1:0] addr, input logic [31:0] expected,
                          input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  reg_read(addr, data);
  if (data !== expected) begin
    errors++;
    $error("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, expected);
  end
endtask

// A window committed by the model just before a clear may not have been committed by the block.
task automatic reg_expect_range(input logic [AXIL_AW-1:0] addr, input longint low,
                                input longint high, input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  reg_read(addr, data);
  // compared as signed, because a slack larger than the count gives a negative low end
  if (longint'(data) < low || longint'(data) > high) begin
    errors++;
    $error("%s (0x%03h) reads %0d, expected %0d to %0d", what, addr, data, low, high);
  end
endtask

function automatic void check(input bit condition, input string what);
  if (!condition) begin
    errors++;
    $error("cycle %0d: %s", cycle, what);
  end
endfunction

function automatic bit taken_at(input longint taken[$], input longint at);
  foreach (taken[i]) if (taken[i] == at) return 1;
  return 0;
endfunction

function automatic logic [AXIL_AW-1:0] type_reg(int t, int word);
  return (t == TYPE_X ? REG_TYPE_X : REG_TYPE_Z) + AXIL_AW'(4 * word);
endfunction

// RESET
// The plant and the model are reset by the monitor at the first edge with rst_n low.
always @(posedge clk) begin
  if (!rst_n && !reset_seen) begin
    reset_seen = 1;
    plant.reset();
    u_sb.reset();
    round_next = 0;
    rounds_accepted = 0;
    rounds_base = 0;
    discards_base = 0;
    config_shadow = 32'h1;
    irq_mask_shadow = 0;
    stream_open = 0;
    perfect_wait.delete();
    forward_cycle.delete();
  end
  if (rst_n) reset_seen = 0;
end

// Holds rst_n low for the given cycles from the next falling edge on, and drops what the sources
// hold, because the readout and the sources are reset with the block. reset_release is the first
// cycle with rst_n high.
task automatic do_reset(input int cycles = 4);
  /*verilator no_inline_task*/
  longint release_cycle;
  reset_begin(cycles, release_cycle);
  reset_end(release_cycle);
endtask

// Drops rst_n at the next falling edge and returns after the monitor has reset the plant and the
// model; release is the first cycle that will have rst_n high.
task automatic reset_begin(input int cycles, output longint release_cycle);
  /*verilator no_inline_task*/
  @(negedge clk);
  rst_n = 0;
  u_syn.flush();
  u_op.flush();
  u_raw.flush();
  u_axil.idle();
  planned_round = 0;
  last_raw_time = 0;
  next_beat_time = 0;
  manual_raw = 0;
  @(negedge clk);
  release_cycle = cycle + cycles - 1;
endtask

task automatic reset_end(input longint release_cycle);
  /*verilator no_inline_task*/
  while (cycle < release_cycle) @(negedge clk);
  rst_n = 1;
  reset_release = cycle;
  u_syn.start_in_reset = 0;
  u_op.start_in_reset = 0;
  u_raw.start_in_reset = 0;
  @(posedge clk);
endtask

// Drops what the input sources hold and has not presented yet.
task automatic flush_inputs();
  /*verilator no_inline_task*/
  int keep;
  u_syn.flush();
  planned_round = round_next + (s_axis_syn_tvalid ? 1 : 0);
  u_op.flush();
  keep = s_axis_op_tvalid ? 1 : 0;
  while (plant.pending_shot.size() > keep) void'(plant.pending_shot.pop_back());
endtask

// STREAM INPUTS
task automatic send_op(input logic [OP_W-1:0] op, input int shot = -1,
                       input longint not_before = 0);
  /*verilator no_inline_task*/
  plant.expect_op(shot);
  u_op.push(op, 1'b0, not_before);
endtask

task automatic send_beat(input beat_bits_t data, input logic [SYN_USER_W-1:0] user,
                         input longint not_before = 0);
  /*verilator no_inline_task*/
  u_syn.push(data[2*S-1:0], user, not_before);
  planned_round++;
endtask

function automatic longint beat_time(input int period);
  longint at;
  if (period <= 0) return 0;
  if (next_beat_time < cycle + 1) next_beat_time = cycle + 1;
  at = next_beat_time;
  next_beat_time += period;
  return at;
endfunction

// ONE MEMORY SHOT
// Pushes the ops and the noisy rounds, then the PERFECT beat once every data outcome has been
// accepted, as the readout would compute it.
task automatic run_shot(input memory_e kind, input int n, input int p_ppm, input int period,
                        input bit both_perfect, output qec_shot shot,
                        input qec_pattern pattern = null, input longint start_at = 0);
  /*verilator no_inline_task*/
  logic [OP_W-1:0] start_ops[$];
  logic [OP_W-1:0] final_ops[$];
  logic [31:0] want;
  beat_bits_t data;
  bit [4:0] user;
  want = (kind == MEM_Z) ? 32'h1 : 32'h2;
  if (config_shadow != want) reg_write(REG_CONFIG, want);
  shot = plant.plan_shot(kind, n, p_ppm, planned_round, both_perfect, pattern);
  plant.shot_ops(shot, start_ops, final_ops);
  foreach (start_ops[i]) send_op(start_ops[i], shot.id, start_at);
  foreach (final_ops[i]) send_op(final_ops[i], shot.id, start_at);
  foreach (extra_final_qubits[i])
    send_op(make_op(OPC_MZ, extra_final_qubits[i], 0, shot.last + 1), -1, start_at);
  extra_final_qubits.delete();
  if (start_at > 0) begin
    send_beat(shot.beat[0], shot.user[0], start_at);
    next_beat_time = start_at + 4 * NDATA;
  end else begin
    while (shot.ops_accepted < start_ops.size()) begin
      @(posedge clk);
      if (shot.aborted) return;
    end
  end
  for (int k = (start_at > 0 ? 1 : 0); k < n; k++)
    send_beat(shot.beat[k], shot.user[k] ^ (user_flip.exists(k) ? user_flip[k] : 5'd0),
              beat_time(start_at > 0 && period <= 0 ? 1 : period));
  user_flip.delete();
  while (!plant.finals_ready(shot) || hold_perfect) begin
    @(posedge clk);
    if (shot.aborted) return;
  end
  plant.perfect_beat(shot, data, user);
  perfect_wait.push_back(shot);
  send_beat(data, user, beat_time(period));
endtask

task automatic run_shots(input memory_e kind, input int count, input int n, input int p_ppm,
                         input int period = 0, input bit both_perfect = 0);
  /*verilator no_inline_task*/
  qec_shot shot;
  for (int i = 0; i < count; i++) run_shot(kind, n, p_ppm, period, both_perfect, shot);
endtask

// WORST-CASE PATTERNS
// Every vertex a defect: every outcome flips in every other noisy round.
function automatic qec_pattern pattern_all(input int n);
  qec_pattern pattern;
  pattern = new(n);
  for (int k = 0; k < n; k++) pattern.flips[k] = (k % 2 == 0) ? ~beat_bits_t'(0) : '0;
  return pattern;
endfunction

// A snake through the stabilizers that have no boundary edge: one end of the chain on even rows
// and the whole chain on odd rows, so that the lowest id sits at one end of the path. It stays
// below the first window's top row, whose edges up to the boundary would end it early.
function automatic qec_pattern pattern_path(input memory_e kind, input int n);
  qec_pattern pattern;
  int chain[2][$];
  int layer_start;
  beat_bits_t defects, level;
  pattern = new(n);
  for (int t = 0; t < 2; t++) interior_chain(t, chain[t]);
  for (int t = 0; t < 2; t++) begin
    level = '0;
    layer_start = (t == (kind == MEM_Z ? TYPE_X : TYPE_Z)) ? 1 : 0;  // after the random round
    for (int k = 0; k < n; k++) begin
      int row;
      defects = '0;
      row = k - layer_start;
      if (row >= 0 && row < 2 * D - 1 && chain[t].size() > 0) begin
        if (row % 2 == 1) begin
          foreach (chain[t][i]) defects[chain[t][i]] = 1;
        end else if ((row / 2) % 2 == 0) begin
          defects[chain[t][0]] = 1;
        end else begin
          defects[chain[t][chain[t].size()-1]] = 1;
        end
      end
      level ^= defects;
      pattern.flips[k] |= (t == TYPE_X) ? level : level << S;
    end
  end
  return pattern;
endfunction

// stabilizers of type t whose four qubits all lie in a second stabilizer, in chain order
function automatic void interior_chain(input int t, ref int chain[$]);
  int inner[$];
  bit used[int];
  int current;
  bit found;
  chain.delete();
  for (int s = 0; s < S; s++) begin
    bit ok;
    ok = qec_stab_weight(D, t, s) == 4;
    for (int k = 0; k < 4; k++)
      if (qec_stab_qubit(D, t, s, k) >= 0 && qec_qubit_stab(D, t, qec_stab_qubit(D, t, s, k), 1) < 0)
        ok = 0;
    if (ok) inner.push_back(s);
  end
  if (inner.size() == 0) return;
  current = -1;
  foreach (inner[i]) if (neighbors(t, inner[i], inner) == 1 && current < 0) current = inner[i];
  if (current < 0) current = inner[0];
  do begin
    chain.push_back(current);
    used[current] = 1;
    found = 0;
    foreach (inner[i]) begin
      if (!found && !used.exists(inner[i]) && (plant.stab[t][inner[i]] & plant.stab[t][current]) != 0) begin
        current = inner[i];
        found = 1;
      end
    end
  end while (found);
endfunction

function automatic int neighbors(input int t, input int s, input int among[$]);
  int count;
  count = 0;
  foreach (among[i]) if (among[i] != s && (plant.stab[t][among[i]] & plant.stab[t][s]) != 0) count++;
  return count;
endfunction

// DRAIN
// Waits until every source is empty, every forwarded measure has its corrected outcome, the
// block has applied every row the model committed, and the outputs have been quiet a while.
task automatic drain(input longint limit = 200000);
  /*verilator no_inline_task*/
  longint start;
  int quiet;
  start = cycle;
  quiet = 0;
  while (quiet < 40) begin
    @(posedge clk);
    if (u_op.idle() && u_syn.idle() && u_raw.idle() && plant.out_fifo.size() == 0 &&
        plant.raw_fifo.size() == 0 && plant.fwd_next == plant.meas.size() &&
        u_sb.rows_owed(0) == 0 && u_sb.rows_owed(1) == 0 && !m_axis_op_tvalid &&
        !m_axis_meas_tvalid)
      quiet++;
    else quiet = 0;
    if (cycle - start > limit) begin
      errors++;
      $error("drain: not drained after %0d cycles (ops %0d beats %0d raw %0d waiting %0d)",
             limit, u_op.queue.size(), u_syn.queue.size(), u_raw.queue.size(),
             plant.out_fifo.size());
      return;
    end
  end
endtask

// END OF TEST CHECKS
task automatic end_checks();
  /*verilator no_inline_task*/
  logic [31:0] lo, hi, zlo, zhi;
  logic [31:0] err_bits, event_bits;
  mask_t model_x, model_z;
  plant.checkpoint();
  u_sb.check_drained();

  // errors and counters
  reg_expect(REG_ERR, u_sb.exp_err(), "ERR");
  reg_expect(REG_EVENT, u_sb.exp_event(), "EVENT");
  reg_read(REG_ERR, err_bits);
  reg_read(REG_EVENT, event_bits);
  check(irq == (|(err_bits[NERR-1:0] & irq_mask_shadow[NERR-1:0]) ||
                (event_bits[0] && irq_mask_shadow[16])), $sformatf(
        "irq %0b with ERR %02h EVENT %0d IRQ_MASK %05h", irq, err_bits, event_bits,
        irq_mask_shadow));
  for (int i = 0; i < NERR; i++)
    reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * i), u_sb.exp_err_count(i), $sformatf(
               "ERR_COUNT[%0d]", i));
  reg_expect(REG_DISCARDS, u_sb.exp_discards(), "DISCARDS");
  reg_expect(REG_DISCARDS, 32'(plant.expected_discards - discards_base), "DISCARDS (plant)");
  reg_expect(REG_ROUNDS, 32'(rounds_accepted - rounds_base), "ROUNDS");
  check(u_sb.exp_rounds() == 32'(rounds_accepted - rounds_base), $sformatf(
        "model ROUNDS %0d, bench %0d", u_sb.exp_rounds(), rounds_accepted - rounds_base));
  reg_expect(REG_ROUND, round_next, "ROUND");
  check(u_sb.exp_round() == round_next, $sformatf(
        "model round %0d, bench %0d", u_sb.exp_round(), round_next));
  for (int t = 0; t < 2; t++) begin
    string name;
    name = t == TYPE_X ? "X" : "Z";
    reg_expect(type_reg(t, TREG_FRONTIER), u_sb.exp_frontier(t), {"FRONTIER_", name});
    reg_expect_range(type_reg(t, TREG_WINDOWS), u_sb.exp_windows(t) - u_sb.rows_slack[t],
                     u_sb.exp_windows(t), {"WINDOWS_", name});
    reg_expect(type_reg(t, TREG_DEFECTS), u_sb.exp_defects(t), {"DEFECTS_", name});
    reg_expect_range(type_reg(t, TREG_WEIGHT), u_sb.exp_weight(t) - u_sb.weight_slack[t],
                     u_sb.exp_weight(t), {"WEIGHT_", name});
  end

  // levels and status
  reg_expect(REG_OPQ_LEVEL, 0, "OPQ_LEVEL");
  reg_expect(REG_FLIPQ_LEVEL, 0, "FLIPQ_LEVEL");
  reg_expect(REG_OUTQ_LEVEL, 0, "OUTQ_LEVEL");
  reg_expect(REG_STATUS, {31'd0, stream_open}, "STATUS");

  // frame, read in order so that the four words are one capture
  reg_read(REG_FRAME_X_LO, lo);
  reg_read(REG_FRAME_X_HI, hi);
  reg_read(REG_FRAME_Z_LO, zlo);
  reg_read(REG_FRAME_Z_HI, zhi);
  u_sb.exp_frame(model_x, model_z);
  check({hi, lo} == model_x && {zhi, zlo} == model_z, $sformatf(
        "frame X %016h Z %016h, the model X %016h Z %016h", {hi, lo}, {zhi, zlo}, model_x,
        model_z));
  check({hi, lo} == plant.frame.fx && {zhi, zlo} == plant.frame.fz, $sformatf(
        "frame X %016h Z %016h, the plant's frame X %016h Z %016h", {hi, lo}, {zhi, zlo},
        plant.frame.fx, plant.frame.fz));

  $display("checked: %0d X rows, %0d Z rows, %0d ops forwarded, %0d outcomes against the model",
           u_sb.rows_compared[0], u_sb.rows_compared[1], u_sb.forwards_compared,
           u_sb.outcomes_compared);
  $display("checked: %0d shots, %0d logical failures, %0d flips and %0d outcomes on the plant",
           plant.shots_checked, plant.logical_failures, plant.flips_compared,
           plant.outcomes_compared);
endtask

// VERDICT
task automatic finish();
  /*verilator no_inline_task*/
  int total;
  total = errors + plant.errors + u_sb.errors + u_axil.errors + u_chk_syn.errors +
      u_chk_op.errors + u_chk_raw.errors + u_chk_op_out.errors + u_chk_meas_out.errors;
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", total);
  $finish;
endtask
