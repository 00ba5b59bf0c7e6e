// WINDOW TIME, THROUGHPUT AND LATENCY
// worst-case window time of the specification at D: T(N, R) = 7 + R + (D-1)(3N/2 + 3), N = WS, R = W
function automatic int window_bound();
  int n;
  n = 2 * D * S;
  return 7 + 2 * D + (D - 1) * (3 * n / 2 + 3);
endfunction

task automatic read_window_max(output logic [31:0] x_max, output logic [31:0] z_max);
  /*verilator no_inline_task*/
  reg_read(type_reg(TYPE_X, TREG_WINDOW_MAX), x_max);
  reg_read(type_reg(TYPE_Z, TREG_WINDOW_MAX), z_max);
endtask

task automatic worst_shots(input memory_e kind, input int period, ref qec_shot shots[$]);
  /*verilator no_inline_task*/
  qec_shot shot;
  for (int extra = 0; extra < D; extra += 2) begin
    run_shot(kind, 3 * D + extra, 0, period, 0, shot, pattern_all(3 * D + extra));
    shots.push_back(shot);
    run_shot(kind, 3 * D + extra, 0, period, 0, shot, pattern_path(kind, 3 * D + extra));
    shots.push_back(shot);
  end
endtask

// the two patterns of the specification, read back from WINDOW_MAX_X/Z
task automatic test_window_worst();
  /*verilator no_inline_task*/
  qec_shot shots[$];
  logic [31:0] x_max, z_max;
  worst_shots(MEM_Z, 0, shots);
  worst_shots(MEM_X, 0, shots);
  drain();
  read_window_max(x_max, z_max);
  figure("WINDOW_MAX_X, worst-case patterns", x_max, "cycles");
  figure("WINDOW_MAX_Z, worst-case patterns", z_max, "cycles");
  figure("worst-case window time bound of the specification", window_bound(), "cycles");
  for (int t = 0; t < 2; t++) begin
    figure($sformatf("most passes of a %s window (model)", t == TYPE_X ? "X" : "Z"),
           u_sb.max_passes[t], "passes");
    figure($sformatf("most defects in a %s window (model)", t == TYPE_X ? "X" : "Z"),
           u_sb.max_defects[t], "defects");
  end
  check(x_max <= window_bound() && z_max <= window_bound(), $sformatf(
        "window time X %0d Z %0d over the specification's bound %0d", x_max, z_max,
        window_bound()));
  check(x_max > 0 && z_max > 0, "no window time recorded");
  end_checks();
endtask

// rounds every 333 cycles with random and worst-case inputs: no stall on the syndrome stream
task automatic rate_run(input bit worst, ref qec_shot shots[$]);
  /*verilator no_inline_task*/
  qec_shot shot;
  if (worst) begin
    worst_shots(MEM_Z, 333, shots);
  end else begin
    for (int i = 0; i < 4; i++) begin
      run_shot(MEM_Z, 3 * D + i, 10000, 333, 0, shot);
      shots.push_back(shot);
    end
  end
endtask

task automatic check_no_stall(input string what);
  /*verilator no_inline_task*/
  logic [31:0] x_stalls, z_stalls;
  reg_read(type_reg(TYPE_X, TREG_STALLS), x_stalls);
  reg_read(type_reg(TYPE_Z, TREG_STALLS), z_stalls);
  figure({what, ": cycles the syndrome stream stalled"}, syn_stall_cycles, "cycles");
  check(syn_stall_cycles == 0, $sformatf("%s: the syndrome stream stalled %0d cycles", what,
                                         syn_stall_cycles));
  check(x_stalls == 0 && z_stalls == 0, $sformatf("%s: STALLS_X %0d STALLS_Z %0d", what,
                                                  x_stalls, z_stalls));
endtask

task automatic test_throughput();
  /*verilator no_inline_task*/
  qec_shot shots[$];
  logic [31:0] x_max, z_max;
  rate_run(0, shots);
  rate_run(1, shots);
  drain();
  check_no_stall($sformatf("D = %0d, one round every 333 cycles", D));
  read_window_max(x_max, z_max);
  figure("WINDOW_MAX_X at one round every 333 cycles", x_max, "cycles");
  figure("WINDOW_MAX_Z at one round every 333 cycles", z_max, "cycles");
  check(x_max <= D * 333 && z_max <= D * 333, "a window took longer than C*333 cycles");
  end_checks();
endtask

// FINAL beat to the last corrected outcome of the measures stamped T+1
task automatic test_latency();
  /*verilator no_inline_task*/
  qec_shot random_shots[$], worst[$], directed[$];
  rate_run(0, random_shots);
  drain();
  rate_run(1, worst);
  drain();
  latency_directed(directed);
  end_checks();
  latency_figure("FINAL beat to last corrected outcome, random inputs", random_shots, 1665);
  latency_figure("FINAL beat to last corrected outcome, worst-case inputs", worst, 1665);
  figure("latency bound of the specification for any beat timing", latency_bound(), "cycles");
  latency_figure("FINAL beat to last corrected outcome, deepest pattern at the FINAL beat",
                 directed, 1665);
  latency_figure("FINAL beat to last corrected outcome, deepest pattern, within the specification's bound",
                 directed, latency_bound());
endtask

// DIRECTED LATENCY CASE
// The specification's latency bound for any beat timing: the front end, the rest of a normal
// window, two last windows of W rows in all, and the frame and pairing of the D*D measures.
function automatic int latency_bound();
  int n;
  n = 2 * D * S;
  return 1 + (7 + D + (D - 1) * (3 * n / 2 + 3)) + 2 + 2 * (7 + 3 * (D - 1)) +
      2 * D * (1 + 3 * (D - 1) * S / 2) + D * D + 5;
endfunction

// Lays the defects of consecutive layers of type t on the beats from first_beat on: the outcomes
// of a beat are those of the beat before XOR the defects of its layer.
function automatic void put_layers(input qec_pattern pattern, input int t, input int first_beat,
                                   input beat_bits_t defects[$]);
  beat_bits_t level;
  level = '0;
  for (int k = first_beat; k < pattern.flips.size(); k++) begin
    if (k - first_beat < defects.size()) level ^= defects[k-first_beat];
    pattern.flips[k] ^= (t == TYPE_X) ? level : level << S;
  end
endfunction

// Z errors on the data qubits whose X-type syndrome is target, by elimination over GF(2).
function automatic mask_t z_errors_for(input beat_bits_t target);
  mask_t rows[$];
  bit rhs[$];
  mask_t row_swap;
  bit rhs_swap;
  int pivot_col[$];
  int rank;
  mask_t errors;
  for (int s = 0; s < S; s++) begin
    rows.push_back(plant.stab[TYPE_X][s]);
    rhs.push_back(target[s]);
  end
  rank = 0;
  for (int q = 0; q < NDATA && rank < S; q++) begin
    int pivot;
    pivot = -1;
    for (int i = rank; i < S; i++) if (pivot < 0 && rows[i][q]) pivot = i;
    if (pivot < 0) continue;
    row_swap = rows[rank];
    rows[rank] = rows[pivot];
    rows[pivot] = row_swap;
    rhs_swap = rhs[rank];
    rhs[rank] = rhs[pivot];
    rhs[pivot] = rhs_swap;
    for (int i = 0; i < S; i++)
      if (i != rank && rows[i][q]) begin
        rows[i] ^= rows[rank];
        rhs[i] ^= rhs[rank];
      end
    pivot_col.push_back(q);
    rank++;
  end
  errors = '0;
  foreach (pivot_col[i]) errors[pivot_col[i]] = rhs[i];
  return errors;
endfunction

// The slowest pair of windows that the specification names at D = 5: X detection events of an X
// memory over W + 1 rounds, the last of them the FINAL beat with PERFECT.
function automatic void deepest_layers(ref beat_bits_t layers[$]);
  int events[11][$] = '{
      '{0, 2, 3, 4, 5, 7, 10},
      '{3, 7, 8, 9, 11},
      '{0, 2, 4, 6, 8, 11},
      '{0, 1, 3, 5, 7, 11},
      '{0, 1, 5, 7, 11},
      '{0, 1, 5, 6, 7, 8, 11},
      '{0, 1, 8, 10, 11},
      '{0, 1, 4, 5, 6, 10, 11},
      '{0, 1, 3, 4, 5, 8, 9, 10, 11},
      '{0, 2, 4, 8},
      '{1, 4, 5, 8, 9}
  };
  layers.delete();
  foreach (events[k]) begin
    beat_bits_t bits;
    bits = '0;
    foreach (events[k][i]) bits[events[k][i]] = 1;
    layers.push_back(bits);
  end
endfunction

// Both windows of the pattern in the model: five passes each, and no carry from the first.
task automatic deepest_model_check(input beat_bits_t layers[$]);
  /*verilator no_inline_task*/
  bit [335:0] defects;
  bit [685:0] corr;
  bit [23:0] carry;
  int passes;
  for (int last = 0; last < 2; last++) begin
    int first_layer, rows;
    first_layer = last ? D : 0;
    rows = last ? D + 1 : 2 * D;
    defects = '0;
    for (int r = 0; r < rows; r++)
      for (int s = 0; s < S; s++) defects[r*S+s] = layers[first_layer+r][s];
    passes = jrb_qec_model_dpi::qm_dpi_decode_window_type(D, TYPE_X, rows, 0, last ? 0 : 1,
                                                          defects, corr, carry);
    figure($sformatf("passes of the %s window of the deepest pattern (model)",
                     last ? "last" : "normal"), passes, "passes");
    check(passes == D, $sformatf("the model takes %0d passes on the %s window, the specification %0d",
                                 passes, last ? "last" : "normal", D));
    if (!last) check(carry == 0, $sformatf("the model carries %06h from the normal window", carry));
  end
endtask

// The pattern on an X memory of W noisy rounds, one every 333 cycles. The beat of the W-th round
// starts the normal window, and the FINAL beat is offered as soon as that beat is taken, so that the
// normal window still runs when the FINAL beat arrives. The PERFECT syndrome comes from the data,
// so Z errors before the final round give it the last layer's events.
task automatic latency_directed(ref qec_shot shots[$]);
  /*verilator no_inline_task*/
  qec_shot shot;
  qec_pattern pattern;
  beat_bits_t layers[$];
  beat_bits_t noisy[$];
  beat_bits_t level;
  int n;
  int rows_after;
  logic [31:0] x_max;
  int unsigned r0;
  bit done;
  n = 2 * D;
  deepest_layers(layers);
  deepest_model_check(layers);
  pattern = new(n);
  level = '0;
  for (int k = 0; k < n; k++) begin
    noisy.push_back(layers[k]);
    level ^= layers[k];
  end
  put_layers(pattern, TYPE_X, 0, noisy);
  pattern.ez[n] = z_errors_for(level ^ layers[n]);
  check(plant.syndrome(TYPE_X, pattern.ez[n]) == (level ^ layers[n]),
        "no Z error found for the syndrome of the PERFECT beat");

  reg_write(REG_CTRL, 32'h2);
  hold_perfect = 1;
  r0 = planned_round;
  done = 0;
  fork
    begin
      run_shot(MEM_X, n, 0, 333, 0, shot, pattern);
      done = 1;
    end
  join_none
  while (round_next < r0 + n) @(posedge clk);
  next_beat_time = cycle + 1;
  hold_perfect = 0;
  wait (done);
  shots.push_back(shot);
  drain();
  figure("cycles from the beat of the normal window's W-th layer to the FINAL beat",
         shot.perfect_cycle - syn_taken[syn_taken.size()-2], "cycles");
  reg_read(type_reg(TYPE_X, TREG_WINDOW_MAX), x_max);
  figure("WINDOW_MAX_X of the deepest pattern", x_max, "cycles");

  // the normal window was still running at the FINAL beat: its rows come after it
  rows_after = 0;
  foreach (row_cycle[i]) if (row_type[i] == TYPE_X && row_cycle[i] > shot.perfect_cycle) rows_after++;
  figure("X rows applied after the FINAL beat of the directed case", rows_after, "rows");
  check(rows_after == 2 * D + 1, $sformatf(
        "%0d X rows applied after the FINAL beat, expected %0d from a normal window still running and the last window",
        rows_after, 2 * D + 1));
endtask

// WINDOW CHAINS AHEAD OF THE FINAL BEAT
// time of a window of the given rows from its choice to the push of its last committed row
function automatic int window_time(input int rows, input int committed);
  return 7 + committed + (D - 1) * (3 * rows * S / 2 + 3);
endfunction

// After a deferred mark: the rest of the normal window, the last window of D rows and one window
// for each one-round stream. With 3D or more streams, the ring of W + C layers has room for the
// last stream only once stream A has committed every row, so only one-round windows are left.
function automatic int chain_bound_deferred(input int streams);
  int tail;
  tail = streams * (1 + window_time(1, 1)) + NDATA + 5;
  if (streams >= 3 * D) return tail;
  return 1 + window_time(2 * D, D) + 1 + window_time(D, D) + tail;
endfunction

// FIRST gap cycles after the beat that chose the normal window: the rest of that window, if
// any, then the last window of D rows and the new stream's own window.
function automatic int chain_bound_first(input int gap);
  int start;
  start = 3 + window_time(2 * D, D) - gap;
  if (start < 2) start = 2;
  return start + window_time(D, D) + 1 + window_time(1, 1) + NDATA + 5;
endfunction

// X events of stream A's W layers, then those of each one-round stream
function automatic void chain_layers(ref beat_bits_t layers[$]);
  deepest_layers(layers);
  while (layers.size() > 2 * D + 1) void'(layers.pop_back());
  foreach (layers[k]) layers[k] &= (beat_bits_t'(1) << S) - 1;
endfunction

function automatic int rows_after(input int t, input longint after);
  int count;
  count = 0;
  foreach (row_cycle[i]) if (row_type[i] == t && row_cycle[i] > after) count++;
  return count;
endfunction

// The last stream F is planned as one X memory from stream A's first round, so that its resets
// pass the frame pointer at once and leave the op queue to its measures. The rows of stream A
// and of the other one-round streams then fall inside that shot, so it is loose: a syndrome they
// leave counts as a logical failure and not as a fault.
task automatic chain_plan(input int rounds, input beat_bits_t f_events, output qec_shot shot);
  /*verilator no_inline_task*/
  qec_pattern pattern;
  beat_bits_t layers[$];
  logic [OP_W-1:0] start_ops[$];
  logic [OP_W-1:0] final_ops[$];
  chain_layers(layers);
  void'(layers.pop_back());
  pattern = new(rounds);
  put_layers(pattern, TYPE_X, 0, layers);
  pattern.ez[rounds] = z_errors_for(f_events);
  check(plant.syndrome(TYPE_X, pattern.ez[rounds]) == f_events,
        "no Z error found for the syndrome of the last stream");
  if (config_shadow != 32'h2) reg_write(REG_CONFIG, 32'h2);
  reg_write(REG_CTRL, 32'h2);
  shot = plant.plan_shot(MEM_X, rounds, 0, planned_round, 0, pattern, 1);
  plant.shot_ops(shot, start_ops, final_ops);
  foreach (start_ops[i]) send_op(start_ops[i], shot.id);
  foreach (final_ops[i]) send_op(final_ops[i], shot.id);
  while (!plant.finals_ready(shot)) @(posedge clk);
endtask

task automatic chain_last_beat(input qec_shot shot, input longint not_before);
  /*verilator no_inline_task*/
  beat_bits_t data;
  bit [4:0] user;
  plant.perfect_beat(shot, data, user);
  perfect_wait.push_back(shot);
  send_beat(data, user | (1 << SYN_FIRST), not_before);
endtask

task automatic chain_windows(input int x_windows, input string what);
  /*verilator no_inline_task*/
  logic [31:0] x_count, z_count, x_max;
  reg_read(type_reg(TYPE_X, TREG_WINDOWS), x_count);
  reg_read(type_reg(TYPE_Z, TREG_WINDOWS), z_count);
  reg_read(type_reg(TYPE_X, TREG_WINDOW_MAX), x_max);
  figure({"WINDOWS_X, ", what}, x_count, "windows");
  figure({"WINDOW_MAX_X, ", what}, x_max, "cycles");
  check(x_count == x_windows, $sformatf("%s: WINDOWS_X %0d, expected %0d", what, x_count,
                                        x_windows));
  check(z_count == 1, $sformatf("%s: WINDOWS_Z %0d, expected the one last window", what,
                                z_count));
endtask

// Stream A of W rounds with the deepest X layers, closed by a FINAL beat without the X type,
// then one-round X streams, every beat as soon as the syndrome TREADY allows.
task automatic chain_deferred(input int streams, ref qec_shot shots[$]);
  /*verilator no_inline_task*/
  qec_shot shot;
  beat_bits_t layers[$];
  beat_bits_t z_mask;
  longint normal_cycle, close_cycle;
  int after_close, after_final;
  chain_layers(layers);
  z_mask = ((beat_bits_t'(1) << S) - 1) << S;
  syn_stall_cycles = 0;
  chain_plan(2 * D + streams, layers[2*D], shot);

  // stream A, its Z-only FINAL beat, the one-round streams and F
  for (int k = 0; k < 2 * D; k++) send_beat(shot.beat[k], shot.user[k]);
  send_beat(shot.beat[2*D-1] & z_mask, (1 << SYN_FINAL) | (1 << SYN_Z_VALID));
  for (int j = 1; j < streams; j++)
    send_beat(layers[2*D], (1 << SYN_FIRST) | (1 << SYN_FINAL) | (1 << SYN_X_VALID));
  chain_last_beat(shot, 0);
  drain();
  shots.push_back(shot);
  normal_cycle = syn_taken[syn_taken.size()-streams-2];
  close_cycle = syn_taken[syn_taken.size()-streams-1];
  check(syn_taken[syn_taken.size()-1] == shot.perfect_cycle,
        "the last stream's beat was not the last one taken");

  // the chain ran after both beats
  figure("deferred mark: cycles from the normal window's W-th beat to the last stream's beat",
         shot.perfect_cycle - normal_cycle, "cycles");
  figure("deferred mark: cycles the syndrome stream stalled", syn_stall_cycles, "cycles");
  after_close = rows_after(TYPE_X, close_cycle);
  after_final = rows_after(TYPE_X, shot.perfect_cycle);
  figure("deferred mark: X rows applied after stream A's FINAL beat", after_close, "rows");
  figure("deferred mark: X rows applied after the last stream's beat", after_final, "rows");
  check(after_close == 2 * D + streams, $sformatf(
        "%0d X rows after stream A's FINAL beat, expected its %0d rows and one for each of %0d streams",
        after_close, 2 * D, streams));
  if (streams <= D) begin
    check(syn_stall_cycles == 0, "the syndrome stream stalled with room for every layer");
    check(after_final == 2 * D + streams, $sformatf(
          "%0d X rows after the last stream's beat, expected %0d from the whole chain",
          after_final, 2 * D + streams));
  end else begin
    check(syn_stall_cycles > 0, "the one-round streams did not fill the ring");
    check(after_final >= 2, $sformatf(
          "%0d X rows after the last stream's beat, expected a chain of one-round windows",
          after_final));
  end
  chain_windows(2 + streams, "deferred mark chain");
endtask

// The W-th beat of stream A chooses its normal window, and gap cycles later a beat with FIRST,
// FINAL and PERFECT opens and closes a one-round X stream.
task automatic chain_first(input int gap, ref qec_shot shots[$]);
  /*verilator no_inline_task*/
  qec_shot shot;
  beat_bits_t layers[$];
  int unsigned r0;
  longint normal_cycle;
  logic [31:0] first_count, err_bits;
  int after_first;
  chain_layers(layers);
  next_beat_time = 0;
  chain_plan(2 * D, layers[2*D], shot);
  r0 = shot.r0;

  for (int k = 0; k < 2 * D; k++) send_beat(shot.beat[k], shot.user[k], beat_time(333));
  while (round_next < r0 + 2 * D) @(posedge clk);
  normal_cycle = syn_taken[syn_taken.size()-1];
  chain_last_beat(shot, normal_cycle + gap);
  drain();
  shots.push_back(shot);

  figure("FIRST in an open stream: cycles from the normal window's W-th beat to FIRST",
         shot.perfect_cycle - normal_cycle, "cycles");
  check(shot.perfect_cycle - normal_cycle == gap, "the FIRST beat was not taken on time");
  after_first = rows_after(TYPE_X, shot.perfect_cycle);
  figure("FIRST in an open stream: X rows applied after the FIRST beat", after_first, "rows");
  check(after_first >= D + 1 && after_first <= 2 * D + 1, $sformatf(
        "%0d X rows after the FIRST beat, expected stream A's last window of %0d rows and one",
        after_first, D));
  chain_windows(3, "FIRST in an open stream");

  // counted as ERR_FIRST
  reg_read(REG_ERR_COUNT + AXIL_AW'(4 * ERR_FIRST), first_count);
  reg_read(REG_ERR, err_bits);
  check(first_count == 1, $sformatf("ERR_COUNT[ERR_FIRST] %0d, expected 1", first_count));
  check(err_bits[ERR_FIRST], "ERR.FIRST not set");
endtask

task automatic test_latency_chain();
  /*verilator no_inline_task*/
  qec_shot deferred[$], first[$];
  int streams;
  streams = D == 5 ? 5 : 9;
  chain_deferred(streams, deferred);
  chain_first(333, first);
  end_checks();
  figure("latency bound of the specification after a deferred mark", chain_bound_deferred(streams),
         "cycles");
  figure("latency bound of the specification with FIRST in an open stream",
         chain_bound_first(333), "cycles");
  if (D == 5) begin
    latency_figure("last stream's beat to last corrected outcome, chain after a deferred mark",
                   deferred, 1665);
    latency_figure("FIRST beat to last corrected outcome, FIRST in an open stream", first, 1665);
  end
  latency_figure("chain after a deferred mark, within the specification's bound", deferred,
                 chain_bound_deferred(streams));
  latency_figure("FIRST in an open stream, within the specification's bound", first,
                 chain_bound_first(333));
endtask

// D = 7 at p = 1%, one round every 333 cycles
task automatic test_d7_memory();
  /*verilator no_inline_task*/
  qec_shot shots[$];
  logic [31:0] x_max, z_max;
  rate_run(0, shots);
  drain();
  check_no_stall("D = 7 at p = 1%");
  read_window_max(x_max, z_max);
  figure("WINDOW_MAX_X at D = 7, p = 1%", x_max, "cycles");
  figure("WINDOW_MAX_Z at D = 7, p = 1%", z_max, "cycles");
  end_checks();
  latency_figure("FINAL beat to last corrected outcome at D = 7, p = 1%", shots, 1 << 30);
endtask

// REGISTERS
task automatic test_regs();
  /*verilator no_inline_task*/
  logic [AXIL_AW-1:0] unmapped[8] = '{12'h02C, 12'h03C, 12'h05C, 12'h068, 12'h098, 12'h0B8,
                                      12'h110, 12'hFFC};
  logic [AXIL_AW-1:0] read_only[6] = '{REG_ID, REG_STATUS, REG_ROUND, REG_OPQ_LEVEL,
                                       REG_ERR_COUNT, REG_FRAME_X_LO};
  logic [31:0] data;
  u_axil.check_held = 1;

  // identity and reset values
  reg_expect(REG_ID, {ID_MAGIC, ID_VERSION, 8'(D)}, "ID");
  reg_expect(REG_ID + 1, {ID_MAGIC, ID_VERSION, 8'(D)}, "ID at an address with bit 0 set");
  reg_expect(REG_CTRL, 0, "CTRL");
  reg_expect(REG_CONFIG, 1, "CONFIG");
  reg_expect(REG_STATUS, 0, "STATUS");
  reg_expect(REG_ERR, 0, "ERR");
  reg_expect(REG_EVENT, 0, "EVENT");
  reg_expect(REG_IRQ_MASK, 0, "IRQ_MASK");
  reg_expect(REG_ROUND, 0, "ROUND");
  for (int a = 'h20; a <= 'h28; a += 4) reg_expect(AXIL_AW'(a), 0, $sformatf("level 0x%03h", a));
  for (int a = 'h40; a <= 'h64; a += 4)
    if (a != 'h5C) reg_expect(AXIL_AW'(a), 0, $sformatf("counter 0x%03h", a));
  for (int t = 0; t < 2; t++)
    for (int w = 0; w < 6; w++) reg_expect(type_reg(t, w), 0, $sformatf("type %0d word %0d", t, w));
  for (int a = 'h100; a <= 'h10C; a += 4) reg_expect(AXIL_AW'(a), 0, $sformatf("frame 0x%03h", a));

  // read-write registers
  reg_write(REG_CONFIG, 32'h2);
  reg_expect(REG_CONFIG, 32'h2, "CONFIG");
  reg_write(REG_CONFIG, 32'h1);
  reg_write(REG_IRQ_MASK, 32'h1007F);
  reg_expect(REG_IRQ_MASK, 32'h1007F, "IRQ_MASK");
  reg_write(REG_IRQ_MASK, 0);
  reg_write(REG_CTRL, 0);
  reg_expect(REG_CTRL, 0, "CTRL after a write of 0");

  // refused writes and reads
  for (int s = 0; s < 15; s++) u_axil.write_expect(REG_CONFIG, 32'h2, 4'(s), 2'd2);
  reg_expect(REG_CONFIG, 32'h1, "CONFIG after writes with missing strobes");
  foreach (read_only[i]) u_axil.write_expect(read_only[i], 32'hFFFF_FFFF, 4'hF, 2'd2);
  reg_expect(REG_ID, {ID_MAGIC, ID_VERSION, 8'(D)}, "ID after a write");
  reg_expect(REG_ROUND, 0, "ROUND after a write");
  foreach (unmapped[i]) begin
    u_axil.read_expect(unmapped[i], 0, 2'd2);
    u_axil.write_expect(unmapped[i], 32'h1, 4'hF, 2'd2);
  end

  // interrupt from an error and from STREAM_DONE
  reg_write(REG_IRQ_MASK, 1 << ERR_NO_STREAM);
  check(!irq, "irq high with nothing pending");
  send_beat(random_beat(), 0);
  drain();
  check(irq, "irq low with ERR_NO_STREAM set and enabled");
  reg_expect(REG_ERR, 1 << ERR_NO_STREAM, "ERR");
  reg_write(REG_ERR, 1 << ERR_NO_STREAM);
  repeat (3) @(posedge clk);
  check(!irq, "irq high after ERR was cleared");
  reg_write(REG_IRQ_MASK, 32'h10000);
  run_shots(MEM_Z, 1, 2 * D, 10000);
  drain();
  reg_expect(REG_EVENT, 1, "EVENT after a stream");
  check(irq, "irq low with STREAM_DONE set and enabled");
  reg_write(REG_EVENT, 1);
  reg_expect(REG_EVENT, 0, "EVENT after its clear");
  repeat (3) @(posedge clk);
  check(!irq, "irq high after EVENT was cleared");
  end_checks();
endtask
