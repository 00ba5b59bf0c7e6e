localparam int unsigned SYN_MAX = 2 * 24;  // beat bits at D = 7

typedef bit [SYN_MAX-1:0] beat_bits_t;

typedef enum int {
  MEM_Z,
  MEM_X
} memory_e;

// ONE STREAM OF A MEMORY EXPERIMENT
class qec_shot;
  int             id;
  memory_e        kind;
  int unsigned    r0;  // FIRST round
  int unsigned    last;  // PERFECT round T
  int             n;  // noisy rounds
  bit             perfect_x;
  bit             perfect_z;
  mask_t          ex[];  // errors before round r0 + k
  mask_t          ez[];
  beat_bits_t     beat[];  // noisy beats
  bit [4:0]       user[];
  bit [23:0]      reference;  // projection outcomes of the random type
  int             finals[$];  // measures stamped T+1
  int             ops_accepted;
  int             finals_accepted;
  int             finals_out;
  bit             aborted;
  bit             loose;  // the measured type's first round was taken as random
  bit             logical;
  bit             done;
  longint         perfect_cycle = -1;
  longint         last_out_cycle = -1;
endclass

// CHOSEN ERRORS OF A SHOT
// Measurement flips of each noisy round and data errors before each round, in place of drawn ones.
class qec_pattern;
  beat_bits_t flips[];
  mask_t      ex[];
  mask_t      ez[];

  function new(int n);
    flips = new[n];
    ex = new[n + 1];
    ez = new[n + 1];
    foreach (flips[k]) flips[k] = '0;
    foreach (ex[k]) begin
      ex[k] = '0;
      ez[k] = '0;
    end
  endfunction
endclass

// ONE MEASURE
class qec_meas;
  int     index;
  int     qubit;
  bit     basis;
  int     shot = -1;
  bit     forwarded;
  bit     raw;
  bit     raw_accepted;
  bit     discard;  // in flight across a clear
  bit     has_outcome;
  bit     corrected;
  bit     flip;
  bit     dropped;
  longint outcome_cycle;
endclass

class qec_plant;
  int d;
  int s_count;
  int ndata;
  mask_t stab[2][];
  mask_t data_mask;
  mask_t logical_x;  // X logical: commutes with every Z stabilizer
  mask_t logical_z;

  qec_tableau physical;
  qec_tableau intended;
  qec_frame frame;

  // errors and projections by round, until the physical simulator passes them
  mask_t err_x[int unsigned];
  mask_t err_z[int unsigned];
  int proj_at[int unsigned];
  int unsigned phys_time;

  // projections and corrections waiting for the intended simulator, in round order
  int unsigned proj_round[$];
  int proj_shot[$];
  int unsigned corr_round[2][$];
  mask_t corr_bits[2][$];
  int unsigned hist_round[2][$];  // every row since reset, for the residuals
  mask_t hist_bits[2][$];

  qec_shot shots[$];
  qec_meas meas[$];

  // accepted ops since the last clear, for the intended simulator
  logic [OP_W-1:0] log_op[$];
  int unsigned log_stamp[$];
  int log_meas[$];
  int eval_next;

  int pending_shot[$];  // shot of each op pushed to the op source, in order
  logic [OP_W-1:0] fwd_expected[$];  // accepted ops that will be forwarded, with effective stamps
  bit fwd_late[$];
  bit forced_raw[$];  // outcomes a test chose for the next random measures
  bit reset_outcomes[$];  // Z outcome inside each forwarded reset, for the intended simulator
  int fwd_next;  // next accepted measure to be forwarded
  int raw_fifo[$];  // forwarded measures whose raw outcome is not accepted yet
  int out_fifo[$];  // forwarded measures waiting for their corrected outcome
  logic [ROUND_W-1:0] prev_stamp;
  bit have_prev;

  int errors;
  int logical_failures;
  int shots_checked;
  int outcomes_compared;
  int flips_compared;
  longint expected_discards;

  function new(int d_in);
    d = d_in;
    s_count = int'(qec_stab_count(d));
    ndata = d * d;
    data_mask = '0;
    for (int q = 0; q < ndata; q++) data_mask[q] = 1;
    for (int t = 0; t < 2; t++) begin
      stab[t] = new[s_count];
      for (int s = 0; s < s_count; s++) begin
        stab[t][s] = '0;
        for (int k = 0; k < 4; k++) begin
          int q;
          q = qec_stab_qubit(d, t, s, k);
          if (q >= 0) stab[t][s][q] = 1;
        end
      end
    end
    logical_x = find_logical(TYPE_Z);
    logical_z = find_logical(TYPE_X);
    physical = new();
    intended = new();
    frame = new();
    phys_time = 0;
  endfunction

  // a row or column of data qubits that meets every stabilizer of type t evenly
  function mask_t find_logical(int t);
    mask_t cand;
    bit ok;
    for (int k = 0; k < 2 * d; k++) begin
      cand = '0;
      for (int j = 0; j < d; j++) begin
        if (k < d) cand[(k % d) * d + j] = 1;
        else cand[j * d + (k % d)] = 1;
      end
      ok = 1;
      for (int s = 0; s < s_count; s++) if ($countones(cand & stab[t][s]) % 2) ok = 0;
      if (ok) return cand;
    end
    $error("plant: no logical operator found");
    return '0;
  endfunction

  function beat_bits_t syndrome(int t, mask_t errors_of_other_kind);
    beat_bits_t bits;
    bits = '0;
    for (int s = 0; s < s_count; s++) bits[s] = $countones(errors_of_other_kind & stab[t][s]) % 2;
    return bits;
  endfunction

  function void fail(string what);
    errors++;
    $error("plant: %s", what);
  endfunction

  // SHOT PLANNING
  // Errors of every round of the shot are drawn now, because the final data measures are
  // forwarded before the rounds they follow.
  function qec_shot plan_shot(memory_e kind, int n, int p_ppm, int unsigned r0,
                              bit both_perfect = 0, qec_pattern pattern = null,
                              bit clean_start = 0);
    qec_shot shot;
    mask_t cum_x, cum_z, cum_rx, cum_rz;
    beat_bits_t xs, zs, flips;
    int random_type;
    shot = new();
    shot.id = shots.size();
    shot.kind = kind;
    shot.r0 = r0;
    shot.n = n;
    shot.last = r0 + n;
    shot.perfect_z = (kind == MEM_Z) || both_perfect;
    shot.perfect_x = (kind == MEM_X) || both_perfect;
    shot.loose = clean_start;
    shot.ex = new[n + 1];
    shot.ez = new[n + 1];
    shot.beat = new[n];
    shot.user = new[n];
    shot.reference = 24'($urandom) & ((24'd1 << s_count) - 1);
    random_type = (kind == MEM_Z) ? TYPE_X : TYPE_Z;
    for (int k = 0; k <= n; k++) begin
      shot.ex[k] = '0;
      shot.ez[k] = '0;
      for (int q = 0; q < ndata; q++) begin
        if ($urandom_range(0, 999999) < p_ppm) shot.ex[k][q] = 1;
        if ($urandom_range(0, 999999) < p_ppm) shot.ez[k][q] = 1;
      end
      if (pattern != null) begin
        shot.ex[k] = pattern.ex[k] & data_mask;
        shot.ez[k] = pattern.ez[k] & data_mask;
      end
      // A first round taken as random by both types would hide the errors before it.
      if (clean_start && k == 0) begin
        shot.ex[k] = '0;
        shot.ez[k] = '0;
      end
      err_x[r0+k] = shot.ex[k];
      err_z[r0+k] = shot.ez[k];
    end
    proj_at[r0] = shot.id;
    proj_round.push_back(r0);
    proj_shot.push_back(shot.id);

    // noisy beats
    cum_x  = '0;
    cum_z  = '0;
    cum_rx = '0;
    cum_rz = '0;
    for (int k = 0; k < n; k++) begin
      cum_x ^= shot.ex[k];
      cum_z ^= shot.ez[k];
      if (k > 0) begin
        cum_rx ^= shot.ex[k];
        cum_rz ^= shot.ez[k];
      end
      if (random_type == TYPE_X) begin
        xs = syndrome(TYPE_X, cum_rz) ^ beat_bits_t'(shot.reference);
        zs = syndrome(TYPE_Z, cum_x);
      end else begin
        xs = syndrome(TYPE_X, cum_z);
        zs = syndrome(TYPE_Z, cum_rx) ^ beat_bits_t'(shot.reference);
      end
      flips = '0;
      for (int b = 0; b < 2 * s_count; b++) if ($urandom_range(0, 999999) < p_ppm) flips[b] = 1;
      if (pattern != null) flips = pattern.flips[k];
      shot.beat[k] = (xs | (zs << s_count)) ^ flips;
      shot.user[k] = (1 << SYN_X_VALID) | (1 << SYN_Z_VALID) | ((k == 0) << SYN_FIRST);
    end
    shots.push_back(shot);
    return shot;
  endfunction

  // ops of a shot: resets (and H for an X memory) at r0, data measures at T+1
  function void shot_ops(qec_shot shot, ref logic [OP_W-1:0] start_ops[$],
                         ref logic [OP_W-1:0] final_ops[$]);
    start_ops.delete();
    final_ops.delete();
    for (int q = 0; q < ndata; q++) start_ops.push_back(make_op(OPC_RESET, q, 0, shot.r0));
    if (shot.kind == MEM_X)
      for (int q = 0; q < ndata; q++) start_ops.push_back(make_op(OPC_H, q, 0, shot.r0));
    for (int q = 0; q < ndata; q++)
      final_ops.push_back(make_op(shot.kind == MEM_Z ? OPC_MZ : OPC_MX, q, 0, shot.last + 1));
  endfunction

  function bit finals_ready(qec_shot shot);
    return shot.finals.size() == ndata && shot.finals_accepted == ndata;
  endfunction

  // PERFECT beat from the raw data outcomes, and from the true errors for a second type
  function void perfect_beat(qec_shot shot, output beat_bits_t data, output bit [4:0] user);
    mask_t raw;
    mask_t cum;
    raw = '0;
    foreach (shot.finals[i]) raw[meas[shot.finals[i]].qubit] = meas[shot.finals[i]].raw;
    data = '0;
    user = (1 << SYN_FINAL) | (1 << SYN_PERFECT);
    if (shot.kind == MEM_Z) begin
      data |= syndrome(TYPE_Z, raw) << s_count;
      user |= 1 << SYN_Z_VALID;
      if (shot.perfect_x) begin
        cum = '0;
        for (int k = 1; k <= shot.n; k++) cum ^= shot.ez[k];
        data |= syndrome(TYPE_X, cum) ^ beat_bits_t'(shot.reference);
        user |= 1 << SYN_X_VALID;
      end
    end else begin
      data |= syndrome(TYPE_X, raw);
      user |= 1 << SYN_X_VALID;
      if (shot.perfect_z) begin
        cum = '0;
        for (int k = 1; k <= shot.n; k++) cum ^= shot.ex[k];
        data |= (syndrome(TYPE_Z, cum) ^ beat_bits_t'(shot.reference)) << s_count;
        user |= 1 << SYN_Z_VALID;
      end
    end
  endfunction

  // OPS IN
  function void expect_op(int shot_id);
    pending_shot.push_back(shot_id);
  endfunction

  function void op_accepted(logic [OP_W-1:0] op, logic [ROUND_W-1:0] round_next);
    int shot_id;
    logic [ROUND_W-1:0] stamp;
    qec_meas m;
    opclass_e cls;
    shot_id = pending_shot.size() > 0 ? pending_shot.pop_front() : -1;
    if (shot_id >= 0) shots[shot_id].ops_accepted++;
    if (op_is_bad(op)) return;
    stamp = op[ROUND_W-1:0];
    // a previous stamp binds only while the rounds have not passed it
    if (have_prev && round_before(stamp, prev_stamp) && !round_before(prev_stamp, round_next))
      stamp = prev_stamp;
    prev_stamp = stamp;
    have_prev = 1;
    log_op.push_back(op);
    log_stamp.push_back(stamp);
    cls = qec_op_class(op[OP_CODE_LSB+:OP_CODE_W]);
    if (cls != OPCLASS_PAULI) begin
      logic [OP_W-1:0] forwarded_op;
      forwarded_op = op;
      forwarded_op[ROUND_W-1:0] = stamp;
      fwd_expected.push_back(forwarded_op);
      fwd_late.push_back(round_before(stamp, round_next));
    end
    if (cls == OPCLASS_MEASURE) begin
      m = new();
      m.index = meas.size();
      m.qubit = int'(op[OP_QA_LSB+:QUBIT_W]);
      m.basis = op[OP_CODE_LSB+:OP_CODE_W] == OPC_MX;
      m.shot = shot_id;
      meas.push_back(m);
      log_meas.push_back(m.index);
      if (shot_id >= 0) shots[shot_id].finals.push_back(m.index);
    end else begin
      log_meas.push_back(-1);
    end
  endfunction

  // PHYSICAL SIMULATOR
  // Applies the errors and projections of every round before stamp, in round order.
  function void advance_physical(int unsigned stamp);
    int unsigned rounds[$];
    int unsigned r;
    bit random, outcome;
    qec_shot shot;
    int t;
    if (err_x.first(r)) begin
      do begin
        if (r >= stamp) break;
        rounds.push_back(r);
      end while (err_x.next(r));
    end
    foreach (rounds[i]) begin
      r = rounds[i];
      physical.pauli_mask(err_x[r], err_z[r]);
      if (proj_at.exists(r)) begin
        shot = shots[proj_at[r]];
        t = (shot.kind == MEM_Z) ? TYPE_X : TYPE_Z;
        for (int s = 0; s < s_count; s++) begin
          outcome = physical.measure(t == TYPE_X ? stab[t][s] : '0, t == TYPE_Z ? stab[t][s] : '0,
                                     1, shot.reference[s], random);
          if (!random && outcome != shot.reference[s])
            fail($sformatf("projection of round %0d is not random in the physical state", r));
        end
        proj_at.delete(r);
      end
      err_x.delete(r);
      err_z.delete(r);
    end
    if (stamp > phys_time) phys_time = stamp;
  endfunction

  // One beat first presented on m_axis_op. Returns 1 and the raw outcome for a measure.
  function bit forwarded(logic [OP_W-1:0] op, logic [OP_USER_W-1:0] user, output bit raw);
    opclass_e cls;
    qec_meas m;
    bit random;
    int a;
    raw = 0;
    advance_physical(op[ROUND_W-1:0]);
    a = int'(op[OP_QA_LSB+:QUBIT_W]);
    cls = qec_op_class(op[OP_CODE_LSB+:OP_CODE_W]);
    if (user[OP_USER_INSERTED]) begin
      physical.pauli(a, 1, 0);
      return 0;
    end
    if (fwd_expected.size() == 0) begin
      fail($sformatf("forwarded %s with no accepted op left to forward", op_text(op)));
    end else begin
      logic [OP_W-1:0] want;
      bit want_late;
      want = fwd_expected.pop_front();
      want_late = fwd_late.pop_front();
      if (op !== want || user[OP_USER_LATE] !== want_late)
        fail($sformatf("forwarded %s late %0d, the next accepted op with its effective stamp is %s late %0d",
                       op_text(op), user[OP_USER_LATE], op_text(want), want_late));
    end
    case (cls)
      OPCLASS_MEASURE: begin
        if (fwd_next >= meas.size()) begin
          fail($sformatf("measure forwarded with none accepted: %s", op_text(op)));
          return 0;
        end
        m = meas[fwd_next];
        fwd_next++;
        if (m.qubit != a || m.basis != (op[OP_CODE_LSB+:OP_CODE_W] == OPC_MX))
          fail($sformatf("forwarded measure %s is not the next accepted one (qubit %0d)",
                         op_text(op), m.qubit));
        if (forced_raw.size() > 0) begin
          bit want;
          want = forced_raw.pop_front();
          raw  = physical.apply_op(op, 1, want, random);
          if (raw != want) fail($sformatf("chosen outcome %0d of %s is not possible", want, op_text(op)));
        end else begin
          raw = physical.apply_op(op, 0, 0, random);
        end
        m.raw = raw;
        m.forwarded = 1;
        raw_fifo.push_back(m.index);
        out_fifo.push_back(m.index);
        return 1;
      end
      OPCLASS_PAULI, OPCLASS_BAD: begin
        fail($sformatf("forwarded %s", op_text(op)));
      end
      OPCLASS_RESET: reset_outcomes.push_back(physical.apply_op(op, 0, 0, random));
      default: void'(physical.apply_op(op, 0, 0, random));
    endcase
    return 0;
  endfunction

  // RAW AND CORRECTED OUTCOMES
  function int raw_accepted();
    qec_meas m;
    if (raw_fifo.size() == 0) return -1;
    m = meas[raw_fifo.pop_front()];
    m.raw_accepted = 1;
    // counted when dropped, as DISCARDS counts it
    if (m.discard) expected_discards++;
    if (m.shot >= 0 && !m.discard) shots[m.shot].finals_accepted++;
    return m.index;
  endfunction

  function void outcome(logic [MEAS_W-1:0] data, longint cycle);
    qec_meas m;
    if (out_fifo.size() == 0) begin
      fail($sformatf("corrected outcome %08h with no measure waiting", data));
      return;
    end
    m = meas[out_fifo.pop_front()];
    m.has_outcome = 1;
    m.corrected = data[MEAS_OUTCOME];
    m.flip = data[MEAS_FLIP];
    m.outcome_cycle = cycle;
    if (int'(data[MEAS_QUBIT_LSB+:QUBIT_W]) != m.qubit || data[MEAS_BASIS] != m.basis ||
        data[MEAS_RAW] != m.raw)
      fail($sformatf("corrected outcome %08h is not measure %0d's (qubit %0d basis %0d raw %0d)",
                     data, m.index, m.qubit, m.basis, m.raw));
    if (data[MEAS_OUTCOME] != (data[MEAS_RAW] ^ data[MEAS_FLIP]))
      fail($sformatf("corrected outcome %08h is not raw XOR flip", data));
    if (data[7:4] != 0 || data[15:14] != 0)
      fail($sformatf("corrected outcome %08h has nonzero reserved bits", data));
    if (m.shot >= 0) begin
      shots[m.shot].finals_out++;
      if (cycle > shots[m.shot].last_out_cycle) shots[m.shot].last_out_cycle = cycle;
    end
  endfunction

  // CORRECTIONS
  function void correction(int t, int unsigned round, mask_t bits);
    corr_round[t].push_back(round);
    corr_bits[t].push_back(bits);
    hist_round[t].push_back(round);
    hist_bits[t].push_back(bits);
  endfunction

  // CLEAR AND RESET
  function void clear();
    qec_meas m;
    foreach (raw_fifo[i]) meas[raw_fifo[i]].discard = 1;
    foreach (out_fifo[i]) meas[out_fifo[i]].dropped = 1;
    out_fifo.delete();
    for (int i = fwd_next; i < meas.size(); i++) meas[i].dropped = 1;
    fwd_expected.delete();
    fwd_late.delete();
    reset_outcomes.delete();
    fwd_next = meas.size();
    foreach (shots[i])
      if (!shots[i].done && shots[i].ops_accepted > 0 && shots[i].finals_out < ndata)
        shots[i].aborted = 1;
    log_op.delete();
    log_stamp.delete();
    log_meas.delete();
    eval_next = 0;
    for (int t = 0; t < 2; t++) begin
      corr_round[t].delete();
      corr_bits[t].delete();
    end
    have_prev = 0;
    intended.copy_from(physical);
    frame = new();
  endfunction

  // The readout source is reset with the block, and rounds count again from 0.
  function void reset();
    raw_fifo.delete();
    forced_raw.delete();
    clear();
    foreach (shots[i]) if (!shots[i].done) shots[i].aborted = 1;
    pending_shot.delete();
    err_x.delete();
    err_z.delete();
    proj_at.delete();
    proj_round.delete();
    proj_shot.delete();
    for (int t = 0; t < 2; t++) begin
      hist_round[t].delete();
      hist_bits[t].delete();
    end
    phys_time = 0;
    expected_discards = 0;
  endfunction

  // INTENDED SIMULATOR
  // Runs the accepted ops in arrival order, with projections at their rounds and the committed
  // corrections on the plant's own frame. A random outcome takes the raw outcome of the forwarded
  // measure corrected by that frame, and a determined one must equal the corrected outcome.
  function void apply_projection(int shot_id);
    qec_shot shot;
    int t;
    bit forced, random, outcome;
    shot = shots[shot_id];
    t = (shot.kind == MEM_Z) ? TYPE_X : TYPE_Z;
    for (int s = 0; s < s_count; s++) begin
      if (t == TYPE_X) begin
        forced = shot.reference[s] ^ ($countones(frame.fz & stab[t][s]) % 2);
        void'(intended.measure(stab[t][s], '0, 1, forced, random));
      end else begin
        forced = shot.reference[s] ^ ($countones(frame.fx & stab[t][s]) % 2);
        void'(intended.measure('0, stab[t][s], 1, forced, random));
      end
    end
  endfunction

  // projections and corrections of every round before stamp, or every correction
  function void settle(int unsigned stamp, bit everything);
    int unsigned best;
    int kind;
    forever begin
      kind = -1;
      if (proj_round.size() > 0 && !everything && proj_round[0] < stamp) begin
        best = proj_round[0];
        kind = 2;
      end
      for (int t = 0; t < 2; t++) begin
        if (corr_round[t].size() > 0 && (everything || corr_round[t][0] < stamp) &&
            (kind < 0 || corr_round[t][0] < best)) begin
          best = corr_round[t][0];
          kind = t;
        end
      end
      if (kind < 0) break;
      if (kind == 2) begin
        void'(proj_round.pop_front());
        apply_projection(proj_shot.pop_front());
      end else begin
        void'(corr_round[kind].pop_front());
        if (kind == TYPE_X) frame.fz ^= corr_bits[kind].pop_front();
        else frame.fx ^= corr_bits[kind].pop_front();
      end
    end
  endfunction

  function void run_intended();
    logic [OP_W-1:0] op;
    qec_meas m;
    bit a, random, expected;
    qec_shot shot;
    while (eval_next < log_op.size()) begin
      op = log_op[eval_next];
      settle(log_stamp[eval_next], 0);
      if (log_meas[eval_next] >= 0) begin
        m = meas[log_meas[eval_next]];
        a = m.basis ? frame.fz[m.qubit] : frame.fx[m.qubit];
        if (m.basis) expected = intended.measure_x(m.qubit, 1, m.raw ^ a, random);
        else expected = intended.measure_z(m.qubit, 1, m.raw ^ a, random);
        if (m.has_outcome && !m.dropped) begin
          flips_compared++;
          if (m.flip != a)
            fail($sformatf("measure %0d of qubit %0d: flip %0d, the frame holds %0d", m.index,
                           m.qubit, m.flip, a));
          shot = m.shot >= 0 ? shots[m.shot] : null;
          if (shot == null || (!shot.aborted && !shot.logical)) begin
            outcomes_compared++;
            if (m.corrected != expected)
              fail($sformatf("measure %0d of qubit %0d: corrected %0d, intended circuit %0d%s",
                             m.index, m.qubit, m.corrected, expected,
                             random ? " (random)" : ""));
          end
        end
      end else if (qec_op_class(op[OP_CODE_LSB+:OP_CODE_W]) == OPCLASS_RESET) begin
        // The Z measurement inside a reset collapses the qubit's partners, so it is coupled
        // like a measure.
        int a;
        bit inner;
        a = int'(op[OP_QA_LSB+:QUBIT_W]);
        inner = reset_outcomes.size() > 0 ? reset_outcomes.pop_front() : 1'b0;
        void'(intended.reset_qubit(a, 1, inner ^ frame.fx[a]));
        frame.apply_op(op);
      end else begin
        void'(intended.apply_op(op, 0, 0, random));
        frame.apply_op(op);
      end
      eval_next++;
    end
    settle(0, 1);
  endfunction

  // SHOT RESIDUALS
  function void check_shots();
    mask_t res_x, res_z;
    beat_bits_t syn;
    foreach (shots[i]) begin
      qec_shot shot;
      shot = shots[i];
      if (shot.done || shot.aborted || shot.finals_out < ndata) continue;
      res_x = '0;
      res_z = '0;
      for (int k = 0; k <= shot.n; k++) begin
        if (k > 0 || shot.kind == MEM_Z) res_x ^= shot.ex[k];
        if (k > 0 || shot.kind == MEM_X) res_z ^= shot.ez[k];
      end
      for (int t = 0; t < 2; t++) begin
        for (int j = 0; j < hist_round[t].size(); j++) begin
          if (hist_round[t][j] >= shot.r0 && hist_round[t][j] <= shot.last) begin
            if (t == TYPE_X) res_z ^= hist_bits[t][j];
            else res_x ^= hist_bits[t][j];
          end
        end
      end
      // The type with a random first round may leave a syndrome: the decoder can put a
      // difference down to the reference round, which only changes the projection the shot began
      // with. The other type must leave none, unless CONFIG took its first round as random too,
      // which gives its first layer the same edge down; a syndrome left then counts as a logical
      // failure.
      syn = shot.kind == MEM_Z ? syndrome(TYPE_Z, res_x) : syndrome(TYPE_X, res_z);
      if (syn != 0 && !shot.loose)
        fail($sformatf("shot %0d (rounds %0d to %0d): %s residual %h leaves %s syndrome %h",
                       shot.id, shot.r0, shot.last, shot.kind == MEM_Z ? "X" : "Z",
                       shot.kind == MEM_Z ? res_x : res_z, shot.kind == MEM_Z ? "Z" : "X", syn));
      if (shot.kind == MEM_Z) shot.logical = $countones(res_x & logical_z) % 2;
      else shot.logical = $countones(res_z & logical_x) % 2;
      if (syn != 0) shot.logical = 1;
      if (shot.logical) logical_failures++;
      shot.done = 1;
      shots_checked++;
    end
  endfunction

  // Everything forwarded has its outcome and every stream has committed.
  function void checkpoint();
    check_shots();
    run_intended();
  endfunction

endclass
