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
  chain_deferred(5);
  chain_first(333);
  end_checks();
  latency_figure("FINAL beat to last corrected outcome, random inputs", random_shots, 1665);
  latency_figure("FINAL beat to last corrected outcome, worst-case inputs", worst, 1665);
  figure("latency bound of the specification for any beat timing", latency_bound(), "cycles");
  latency_figure("FINAL beat to last corrected outcome, deepest pattern at the FINAL beat",
                 directed, 1665);
  figure("latency bound of the specification for the deepest pattern", chain_bound(1, 1, 2 * D + 1),
         "cycles");
  latency_figure("FINAL beat to last corrected outcome, deepest pattern, within the specification's bound",
                 directed, chain_bound(1, 1, 2 * D + 1));
endtask

// DIRECTED LATENCY CASE
// The specification's latency bound for any beat timing: the longest chain of k = 0, 1 or 2
// normal windows over the W + C + 1 layers that the ring and the front end can hold.
function automatic int latency_bound();
  int bound;
  bound = chain_bound(0, 3 * D + 1, 3 * D + 1);
  if (chain_bound(1, D + 2, 3 * D + 1) > bound) bound = chain_bound(1, D + 2, 3 * D + 1);
  if (chain_bound(2, 2, 3 * D + 1) > bound) bound = chain_bound(2, 2, 3 * D + 1);
  return bound;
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
  // The shot comes back through a local of the forked block, because Verilator drops a task's
  // output argument that is a variable of the forking task.
  fork
    begin
      qec_shot forked_shot;
      run_shot(MEM_X, n, 0, 333, 0, forked_shot, pattern);
      shot = forked_shot;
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

// The specification's bound of a chain of k normal windows and m last windows that commits the
// given layers, with the frame and the pairing of the D*D measures.
function automatic int chain_bound(input int k, input int m, input int layers);
  int a, b;
  a = 3 * D + 4;
  b = 3 * (D - 1) * S / 2;
  return (k + m) * (1 + a) + b * (layers + k * D) + layers + NDATA + 5;
endfunction

// After a deferred mark: the rest of the normal window, the last window of D rows and one window
// for each one-round stream. With more streams than the ring holds, stream A's last window can
// still push its last row when the last stream is accepted, so the chain is the specification's
// k = 0 chain of W + C + 1 one-layer windows.
function automatic int chain_bound_deferred(input int streams);
  if (streams > D + 1) return chain_bound(0, 3 * D + 1, 3 * D + 1);
  return chain_bound(1, 1 + streams, 2 * D + streams);
endfunction

// FIRST gap cycles after the beat that chose the normal window: the rest of that window, if
// any, then the last window of D rows and the new stream's own window.
function automatic int chain_bound_first(input int gap);
  int start;
  start = 3 + window_time(2 * D, D) - gap;
  if (start < 2) start = 2;
  return start + window_time(D, D) + 1 + window_time(1, 1) + NDATA + 5;
endfunction

function automatic int rows_after(input int t, input longint after);
  int count;
  count = 0;
  foreach (row_cycle[i]) if (row_type[i] == t && row_cycle[i] > after) count++;
  return count;
endfunction

// Data qubits reset, CONFIG for an X memory, counters zeroed, then the D*D MX ops stamped
// rounds + 1 after the next beat with their raw outcomes accepted. The resets make the MX
// outcomes random, so zero outcomes can be chosen.
task automatic chain_setup(input int rounds, output int first_meas);
  /*verilator no_inline_task*/
  if (config_shadow != 32'h2) reg_write(REG_CONFIG, 32'h2);
  for (int q = 0; q < NDATA; q++) send_op(make_op(OPC_RESET, q, 0, planned_round));
  drain();
  reg_write(REG_CTRL, 32'h2);
  first_meas = plant.meas.size();
  for (int q = 0; q < NDATA; q++) begin
    plant.forced_raw.push_back(0);
    send_op(make_op(OPC_MX, q, 0, planned_round + rounds + 1));
  end
  for (int i = 0; i < NDATA; i++) begin
    while (plant.meas.size() <= first_meas + i || !plant.meas[first_meas+i].raw_accepted)
      @(posedge clk);
  end
endtask

// stream A: the deepest X layers as outcomes, from the first again past the eleventh, and Z
// outcomes zero
task automatic chain_stream(input int rounds, input int period);
  /*verilator no_inline_task*/
  beat_bits_t layers[$];
  beat_bits_t level;
  deepest_layers(layers);
  level = '0;
  for (int k = 0; k < rounds; k++) begin
    level ^= layers[k%layers.size()] & ((beat_bits_t'(1) << S) - 1);
    send_beat(level, (1 << SYN_X_VALID) | (1 << SYN_Z_VALID) | ((k == 0) << SYN_FIRST),
              beat_time(period));
  end
endtask

// last corrected outcome of the chain's measures, less the cycle of the last beat taken
task automatic chain_latency(input int first_meas, input string what, input int bound,
                             output longint beat_cycle);
  /*verilator no_inline_task*/
  longint last_out;
  beat_cycle = syn_taken[syn_taken.size()-1];
  last_out = -1;
  for (int i = 0; i < NDATA; i++) begin
    qec_meas m;
    m = plant.meas[first_meas+i];
    check(m.has_outcome, $sformatf("%s: measure %0d has no corrected outcome", what, m.index));
    if (m.outcome_cycle > last_out) last_out = m.outcome_cycle;
  end
  figure({what, ": last beat to last corrected outcome"}, last_out - beat_cycle, "cycles");
  figure({what, ": latency bound of the specification"}, bound, "cycles");
  if (D == 5)
    check(last_out - beat_cycle <= 1665, $sformatf("%s: latency %0d over the target of 1,665",
                                                   what, last_out - beat_cycle));
  check(last_out - beat_cycle <= bound, $sformatf(
        "%s: latency %0d over the specification's bound %0d", what, last_out - beat_cycle,
        bound));
endtask

task automatic chain_windows(input int x_windows, input int z_windows, input string what);
  /*verilator no_inline_task*/
  logic [31:0] x_count, z_count, x_max;
  reg_read(type_reg(TYPE_X, TREG_WINDOWS), x_count);
  reg_read(type_reg(TYPE_Z, TREG_WINDOWS), z_count);
  reg_read(type_reg(TYPE_X, TREG_WINDOW_MAX), x_max);
  figure({what, ": WINDOWS_X"}, x_count, "windows");
  figure({what, ": WINDOW_MAX_X"}, x_max, "cycles");
  check(x_count == x_windows, $sformatf("%s: WINDOWS_X %0d, expected %0d", what, x_count,
                                        x_windows));
  check(z_count == z_windows, $sformatf("%s: WINDOWS_Z %0d, expected %0d", what, z_count,
                                        z_windows));
endtask

// Stream A of W rounds closed by a FINAL beat without the X type, then one-round X streams,
// every beat as soon as the syndrome TREADY allows.
task automatic chain_deferred(input int streams);
  /*verilator no_inline_task*/
  int first_meas;
  longint normal_cycle, close_cycle, beat_cycle;
  int after_close, after_final;
  string what;
  what = $sformatf("chain after a deferred mark, %0d one-round streams", streams);
  chain_setup(2 * D + streams, first_meas);
  syn_stall_cycles = 0;
  next_beat_time = 0;
  chain_stream(2 * D, 0);
  send_beat('0, (1 << SYN_FINAL) | (1 << SYN_Z_VALID));
  for (int j = 0; j < streams; j++)
    send_beat('0, (1 << SYN_FIRST) | (1 << SYN_FINAL) | (1 << SYN_PERFECT) | (1 << SYN_X_VALID));
  drain();
  chain_latency(first_meas, what, chain_bound_deferred(streams), beat_cycle);
  normal_cycle = syn_taken[syn_taken.size()-streams-2];
  close_cycle = syn_taken[syn_taken.size()-streams-1];

  // the chain ran after both beats
  figure({what, ": cycles from the normal window's W-th beat to the last beat"},
         beat_cycle - normal_cycle, "cycles");
  figure({what, ": cycles the syndrome stream stalled"}, syn_stall_cycles, "cycles");
  after_close = rows_after(TYPE_X, close_cycle);
  after_final = rows_after(TYPE_X, beat_cycle);
  figure({what, ": X rows applied after stream A's FINAL beat"}, after_close, "rows");
  figure({what, ": X rows applied after the last beat"}, after_final, "rows");
  check(after_close == 2 * D + streams, $sformatf(
        "%0d X rows after stream A's FINAL beat, expected its %0d rows and %0d more",
        after_close, 2 * D, streams));
  if (streams <= D + 1) begin
    check(syn_stall_cycles == 0, "the syndrome stream stalled with room for every layer");
    check(after_final == 2 * D + streams, $sformatf(
          "%0d X rows after the last beat, expected %0d from the whole chain", after_final,
          2 * D + streams));
  end else begin
    check(syn_stall_cycles > 0, "the one-round streams did not fill the ring");
    check(after_final >= streams, $sformatf(
          "%0d X rows after the last beat, expected at least the %0d one-round windows",
          after_final, streams));
  end
  chain_windows(2 + streams, 1, what);
endtask

// The W-th beat of stream A chooses its normal window, and gap cycles later a beat with FIRST,
// FINAL and PERFECT closes A and is a one-round X stream of its own.
task automatic chain_first(input int gap);
  /*verilator no_inline_task*/
  int first_meas;
  longint normal_cycle, beat_cycle;
  logic [31:0] first_count, err_bits;
  int after_first;
  string what;
  what = "FIRST in an open stream at the stated rate";
  chain_setup(2 * D, first_meas);
  next_beat_time = 0;
  chain_stream(2 * D, 333);
  while (u_syn.queue.size() > 0 || s_axis_syn_tvalid) @(posedge clk);
  normal_cycle = syn_taken[syn_taken.size()-1];
  send_beat('0, (1 << SYN_FIRST) | (1 << SYN_FINAL) | (1 << SYN_PERFECT) | (1 << SYN_X_VALID),
            normal_cycle + gap);
  drain();
  chain_latency(first_meas, what, chain_bound_first(gap), beat_cycle);

  figure({what, ": cycles from the normal window's W-th beat to FIRST"},
         beat_cycle - normal_cycle, "cycles");
  check(beat_cycle - normal_cycle == gap, "the FIRST beat was not taken on time");
  after_first = rows_after(TYPE_X, beat_cycle);
  figure({what, ": X rows applied after the FIRST beat"}, after_first, "rows");
  check(after_first >= D + 1 && after_first <= 2 * D + 1, $sformatf(
        "%0d X rows after the FIRST beat, expected stream A's last window of %0d rows and one",
        after_first, D));
  chain_windows(3, 1, what);

  // counted as ERR_FIRST
  reg_read(REG_ERR_COUNT + AXIL_AW'(4 * ERR_FIRST), first_count);
  reg_read(REG_ERR, err_bits);
  check(first_count == 1, $sformatf("ERR_COUNT[ERR_FIRST] %0d, expected 1", first_count));
  check(err_bits[ERR_FIRST], "ERR.FIRST not set");
endtask

// A stream of W + C rounds a cycle apart, closed by a beat with FIRST, FINAL and PERFECT that
// is a one-round X stream: the specification's k = 2 chain of two normal windows, a last window
// of C rows and a one-row window.
task automatic chain_ring();
  /*verilator no_inline_task*/
  int first_meas;
  longint beat_cycle;
  int after_first;
  string what;
  what = "two normal windows and FIRST a cycle apart";
  chain_setup(3 * D, first_meas);
  syn_stall_cycles = 0;
  next_beat_time = 0;
  chain_stream(3 * D, 0);
  send_beat('0, (1 << SYN_FIRST) | (1 << SYN_FINAL) | (1 << SYN_PERFECT) | (1 << SYN_X_VALID));
  drain();
  chain_latency(first_meas, what, chain_bound(2, 2, 3 * D + 1), beat_cycle);

  figure({what, ": cycles from stream A's first beat to FIRST"},
         beat_cycle - syn_taken[syn_taken.size()-3*D-1], "cycles");
  check(syn_stall_cycles == 0, "the syndrome stream stalled before the ring was full");
  after_first = rows_after(TYPE_X, beat_cycle);
  figure({what, ": X rows applied after the FIRST beat"}, after_first, "rows");
  check(after_first == 3 * D + 1, $sformatf(
        "%0d X rows after the FIRST beat, expected %0d from the whole chain", after_first,
        3 * D + 1));
  chain_windows(4, 2, what);
endtask

task automatic test_latency_chain();
  /*verilator no_inline_task*/
  chain_deferred(D == 5 ? 5 : 9);
  chain_first(333);
  chain_ring();
  end_checks();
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
