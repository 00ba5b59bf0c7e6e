// RANDOM STRESS

// SETTINGS OF THE RUN
int          rnd_shots = 40;  // memory streams to complete
int          rnd_n_max = 8 * D;  // most noisy rounds of a memory stream
int          rnd_bare_max = 5 * D;  // most rounds of a bare stream
int          rnd_ops_per_round = 3;  // op slots before each beat of a stream
int          rnd_op_percent = 35;  // chance of an op in each slot
int          rnd_gap_ops = 12;  // most ops between two streams
int          rnd_bare_percent = 15;
int          rnd_stray_percent = 25;
int          rnd_clear_permille = 3;  // chances at each beat
int          rnd_reset_permille = 1;
int          rnd_abandon_permille = 3;
int          rnd_counters_percent = 30;  // clears that also zero the counters
int          rnd_late_percent = 8;
int          rnd_order_percent = 5;
int          rnd_checkpoint_every = 5;
int          rnd_p_max = 30000;  // ppm
int          rnd_period = 0;  // cycles between beats, 0 for back to back
bit          rnd_running = 0;
bit          rnd_calm = 0;  // traffic settings left alone during a clear or reset
bit          rnd_counts_loose = 0;  // COUNTERS came while windows were running
bit          rnd_checking = 0;  // the reader only reads while idle checks compute expectations

// GENERATOR STATE
// The plant stays exact only while the generator keeps three rules. Inside a stream the only ops
// on patch qubits are Paulis; other patch ops run between streams on qubits reset there, and each
// is measured or reset again before a stream opens, so that no row of a later stream reaches a
// qubit entangled with one off the patch. Only Paulis and ops off the patch may be late or out of
// order, and a beat of round r waits until every other op stamped r or earlier has been taken.
// Rotations inside a stream sit well ahead of its last window, and the ops near its end leave room
// for its data measures in the op and flip queues.
int unsigned rnd_stamp_hi = 0;  // highest stamp sent since reset
bit          rnd_open = 0;  // a stream is open in the beats sent
bit          rnd_open_ops = 0;  // ops of the open stream wait on its frontier
bit [NQ-1:0] rnd_clean = '0;  // patch qubits reset in this gap
bit [NQ-1:0] rnd_used = '0;  // patch qubits touched in a gap and not measured or reset since
bit [NQ-1:0] rnd_pending = '0;  // their measure or reset, not yet presented on m_axis_op
localparam logic [7:0] RND_MARK = 8'hD5;  // param of the ops that end a gap's use of a qubit

// TALLIES
int          rnd_tally_shots = 0;
int          rnd_tally_aborted = 0;
int          rnd_tally_abandoned = 0;
int          rnd_tally_bare = 0;
int          rnd_tally_open = 0;
int          rnd_tally_stray = 0;
int          rnd_tally_clears = 0;
int          rnd_tally_resets = 0;
int          rnd_tally_counters = 0;
int          rnd_tally_reads = 0;
int          rnd_tally_checkpoints = 0;
int          rnd_tally_first = 0;  // transfers taken in the first cycle after a clear or reset
int          rnd_tally_ops[7];
int          rnd_tally_low = 0;  // ops sent with a stamp below the rounds or the previous op
int          rnd_tally_rotation_frame = 0;  // rotations sent right behind an X on their qubit
longint      rnd_tally_inserted = 0;
longint      rnd_tally_err[NERR];
longint      rnd_tally_discards = 0;
longint      rnd_sent = 0;

// REGISTERS AS THEY STAND AT THE START OF A CYCLE
// Taken at each falling edge, when the monitor has handed the model every earlier cycle. Op errors
// are counted two cycles after their handshake and detection events one cycle after, so their
// counts come from further back.
typedef struct {
  int unsigned round;
  longint      rounds;
  bit          stream_open;
  logic [31:0] config_value;
  logic [31:0] irq_mask;
  logic [31:0] err;
  longint      count[NERR];
  longint      discards;
  int unsigned frontier[2];
  longint      windows[2];
  longint      defects[2];
  longint      weight[2];
} rnd_snap_t;

rnd_snap_t   rnd_now;
rnd_snap_t   rnd_prev;
longint      rnd_defects_before[2];  // detection events are counted in the cycle after the beat
rnd_snap_t   rnd_ar_snap;  // at the last AR handshake
longint      rnd_ar_cycle = -1;
longint      rnd_ready_cycle = -1;  // first cycle after a clear or reset
bit          rnd_ready_reset;
bit          rnd_op_out_waiting = 0;
longint      rnd_trace_from = -1;
longint      rnd_trace_to = -1;

initial begin
  if ($value$plusargs("RND_TRACE_FROM=%d", rnd_trace_from)) rnd_trace_to = rnd_trace_from + 400;
  void'($value$plusargs("RND_TRACE_TO=%d", rnd_trace_to));
end

always @(negedge clk) begin
  u_sb.tick();
  rnd_prev = rnd_now;
  rnd_now.round = round_next;
  rnd_now.rounds = rounds_accepted - rounds_base;
  rnd_now.stream_open = stream_open;
  rnd_now.config_value = config_shadow;
  rnd_now.irq_mask = irq_mask_shadow;
  rnd_now.err = 0;
  for (int i = 0; i < NERR; i++) begin
    longint count;
    count = u_sb.op_error(i) ? u_sb.tick_count[2][i] : u_sb.tick_count[0][i];
    rnd_now.count[i] = count - u_sb.count_base[i];
    rnd_now.err[i] = count > u_sb.err_base[i];
  end
  rnd_now.discards = u_sb.model_discards() - u_sb.discards_base;
  for (int t = 0; t < 2; t++) begin
    rnd_now.frontier[t] = u_sb.model_frontier(t);
    rnd_now.windows[t] = u_sb.model_windows(t) - u_sb.windows_base[t];
    rnd_now.defects[t] = rnd_defects_before[t] - u_sb.defects_base[t];
    rnd_defects_before[t] = u_sb.model_defects(t);
    rnd_now.weight[t] = u_sb.model_weight(t) - u_sb.weight_base[t];
  end
end

always @(posedge clk) begin
  if (rst_n && s_axil_arvalid && s_axil_arready) begin
    rnd_ar_cycle = cycle;
    rnd_ar_snap  = rnd_now;
  end

  // every stream input is ready in the first cycle after a clear or reset
  if (rst_n && cycle == rnd_ready_cycle) begin
    check(s_axis_syn_tready && s_axis_op_tready && s_axis_meas_tready, $sformatf(
          "first cycle after a %s: TREADY syn %0b op %0b meas %0b", rnd_ready_reset ? "reset" :
          "clear", s_axis_syn_tready, s_axis_op_tready, s_axis_meas_tready));
    rnd_tally_first += int'(s_axis_syn_tvalid) + int'(s_axis_op_tvalid) + int'(s_axis_meas_tvalid);
    if (rnd_ready_reset)
      check(s_axil_awready && s_axil_wready && s_axil_arready && !s_axil_bvalid &&
            !s_axil_rvalid && !m_axis_op_tvalid && !m_axis_meas_tvalid && !irq, $sformatf(
            "first cycle after reset: aw %0b w %0b ar %0b b %0b r %0b op %0b meas %0b irq %0b",
            s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid,
            m_axis_op_tvalid, m_axis_meas_tvalid, irq));
  end

  // The interrupt follows ERR and IRQ_MASK by one cycle; STREAM_DONE has no fixed cycle, so the
  // check stands down while it is enabled.
  if (rnd_running && rst_n && reset_release >= 0 && cycle > reset_release + 1 &&
      !rnd_prev.irq_mask[16])
    check(irq == |(rnd_prev.err[NERR-1:0] & rnd_prev.irq_mask[NERR-1:0]), $sformatf(
          "irq %0b, ERR %02h and IRQ_MASK %05h at the start of the cycle before", irq,
          rnd_prev.err, rnd_prev.irq_mask));

  // port trace, +RND_TRACE_FROM=FIRST and +RND_TRACE_TO=LAST
  if (cycle >= rnd_trace_from && cycle <= rnd_trace_to) begin
    if (s_axis_op_tvalid && s_axis_op_tready)
      $display("%0d: op in %s", cycle, op_text(s_axis_op_tdata));
    if (s_axis_syn_tvalid && s_axis_syn_tready)
      $display("%0d: beat user %05b data %h, CONFIG %0d", cycle, s_axis_syn_tuser,
               s_axis_syn_tdata, rnd_now.config_value);
    if (s_axil_awvalid && s_axil_awready)
      $display("%0d: AW 0x%03h", cycle, s_axil_awaddr);
    if (s_axil_wvalid && s_axil_wready) $display("%0d: W 0x%08h", cycle, s_axil_wdata);
    if (s_axil_arvalid && s_axil_arready) $display("%0d: AR 0x%03h", cycle, s_axil_araddr);
    if (s_axil_rvalid && s_axil_rready) $display("%0d: R 0x%08h", cycle, s_axil_rdata);
    if (m_axis_op_tvalid && !rnd_op_out_waiting)
      $display("%0d: op out %s user %0d", cycle, op_text(m_axis_op_tdata), m_axis_op_tuser);
    if (s_axis_meas_tvalid && s_axis_meas_tready)
      $display("%0d: raw %0d", cycle, s_axis_meas_tdata[0]);
    if (m_axis_meas_tvalid && m_axis_meas_tready)
      $display("%0d: meas out %08h", cycle, m_axis_meas_tdata);
`ifndef QEC_TB_NETLIST
    if (dut.corr_x_bus.valid && dut.corr_x_bus.ready)
      $display("%0d: X row round %0d bits %h", cycle, dut.corr_x_bus.round, dut.corr_x_bus.bits);
    if (dut.corr_z_bus.valid && dut.corr_z_bus.ready)
      $display("%0d: Z row round %0d bits %h", cycle, dut.corr_z_bus.round, dut.corr_z_bus.bits);
    if (dut.ctl_bus.clear) $display("%0d: clear cycle", cycle);
`endif
    if (!rst_n) $display("%0d: in reset", cycle);
    if (m_axis_op_tvalid || m_axis_meas_tvalid)
      $display("%0d: outputs op %0b%0b meas %0b%0b (valid, ready)", cycle, m_axis_op_tvalid,
               m_axis_op_tready, m_axis_meas_tvalid, m_axis_meas_tready);
  end

  // measures and resets that end a gap's use of a patch qubit, once presented
  if (rst_n && m_axis_op_tvalid && !rnd_op_out_waiting) begin
    if (m_axis_op_tuser[OP_USER_INSERTED]) rnd_tally_inserted++;
    if (m_axis_op_tdata[OP_PARAM_LSB+:OP_PARAM_W] == RND_MARK)
      rnd_pending[m_axis_op_tdata[OP_QA_LSB+:QUBIT_W]] = 0;
  end
  rnd_op_out_waiting = rst_n && m_axis_op_tvalid && !m_axis_op_tready;
end

// READS CHECKED AT THEIR AR CYCLE
// Registers whose cycle the interface document fixes are compared exactly; the decoder's
// counters and frontiers only trail the model's.
task automatic rnd_check_read(input logic [AXIL_AW-1:0] addr, input logic [31:0] data);
  /*verilator no_inline_task*/
  logic [AXIL_AW-1:0] a;
  rnd_snap_t snap;
  string what;
  logic [31:0] expected;
  bit exact;
  a = {addr[AXIL_AW-1:2], 2'b00};
  snap = rnd_ar_snap;
  what = $sformatf("read of 0x%03h with AR in cycle %0d", a, rnd_ar_cycle);
  exact = 1;
  expected = 0;
  rnd_tally_reads++;
  if (a >= REG_ERR_COUNT && a < REG_ERR_COUNT + 4 * NERR) begin
    expected = 32'(snap.count[(a-REG_ERR_COUNT)/4]);
  end else if (a >= REG_TYPE_X && a < REG_TYPE_Z + 32) begin
    int t;
    int word;
    exact = 0;
    t = a >= REG_TYPE_Z ? TYPE_Z : TYPE_X;
    word = (a - (t == TYPE_Z ? REG_TYPE_Z : REG_TYPE_X)) / 4;
    case (word)
      TREG_FRONTIER:
      check(!round_before(snap.frontier[t], data) && !round_before(snap.round, data), $sformatf(
            "%s: FRONTIER %0d is past the model's %0d or the round %0d", what, data,
            snap.frontier[t], snap.round));
      TREG_WINDOWS:
      check(rnd_counts_loose || data <= 32'(snap.windows[t]), $sformatf(
            "%s: WINDOWS %0d, the model %0d", what, data, snap.windows[t]));
      TREG_DEFECTS:
      check(data == 32'(snap.defects[t]), $sformatf("%s: DEFECTS %0d, the model %0d", what, data,
                                                     snap.defects[t]));
      TREG_WEIGHT:
      check(rnd_counts_loose || data <= 32'(snap.weight[t]), $sformatf(
            "%s: WEIGHT %0d, the model %0d", what, data, snap.weight[t]));
      default: ;
    endcase
  end else begin
    case (a)
      REG_ID: expected = {ID_MAGIC, ID_VERSION, 8'(D)};
      REG_CTRL: expected = 0;
      REG_CONFIG: expected = snap.config_value;
      REG_STATUS: begin
        exact = 0;
        check(data[31:3] == 0 && data[0] == snap.stream_open, $sformatf(
              "%s: STATUS %08h, the stream is %s", what, data, snap.stream_open ? "open" :
              "closed"));
      end
      REG_ERR: expected = snap.err;
      REG_EVENT: begin
        exact = 0;
        check(data[31:1] == 0, $sformatf("%s: EVENT %08h", what, data));
      end
      REG_IRQ_MASK: expected = snap.irq_mask;
      REG_ROUND: expected = snap.round;
      REG_OPQ_LEVEL, REG_FLIPQ_LEVEL, REG_OUTQ_LEVEL: begin
        exact = 0;
        check(data <= 64, $sformatf("%s: level %0d", what, data));
      end
      REG_DISCARDS: expected = 32'(snap.discards);
      REG_ROUNDS: expected = 32'(snap.rounds);
      default: exact = 0;
    endcase
  end
  if (exact)
    check(data === expected, $sformatf("%s: 0x%08h, expected 0x%08h", what, data, expected));
endtask

function automatic logic [AXIL_AW-1:0] rnd_exact_addr();
  logic [AXIL_AW-1:0] list[8] = '{REG_ROUND, REG_ROUNDS, REG_ERR, REG_CONFIG, REG_IRQ_MASK,
                                  REG_DISCARDS, REG_STATUS, REG_ERR_COUNT};
  logic [AXIL_AW-1:0] a;
  a = list[$urandom_range(0, 7)];
  if (a == REG_ERR_COUNT) a += AXIL_AW'(4 * $urandom_range(0, NERR - 1));
  return a;
endfunction

function automatic logic [AXIL_AW-1:0] rnd_any_addr();
  case ($urandom_range(0, 5))
    0: return rnd_exact_addr();
    1: return REG_ERR_COUNT + AXIL_AW'(4 * $urandom_range(0, NERR - 1));
    2: return REG_OPQ_LEVEL + AXIL_AW'(4 * $urandom_range(0, 2));
    3: return ($urandom_range(0, 1) ? REG_TYPE_X : REG_TYPE_Z) + AXIL_AW'(4 * $urandom_range(0, 5));
    4: return REG_FRAME_X_LO + AXIL_AW'(4 * $urandom_range(0, 3));
    default: return AXIL_AW'(4 * $urandom_range(0, 7));
  endcase
endfunction

// Mostly reads, with ERR and IRQ_MASK writes, COUNTERS, and refused accesses among them. A window
// that commits after a COUNTERS of its own type's traffic may count on either side of it, so
// WINDOWS and WEIGHT go unchecked until the next COUNTERS with the block idle.
task automatic rnd_reader();
  /*verilator no_inline_task*/
  logic [AXIL_AW-1:0] unmapped[8] = '{12'h02C, 12'h03C, 12'h05C, 12'h068, 12'h098, 12'h0B8,
                                      12'h110, 12'hFFC};
  logic [AXIL_AW-1:0] addr;
  logic [31:0] data;
  int roll;
  while (rnd_running) begin
    repeat ($urandom_range(10, 400)) @(posedge clk);
    if (!rnd_running) break;
    roll = rnd_checking ? 99 : $urandom_range(0, 99);
    reg_lock.get();
    if (rst_n) begin
      if (roll < 8) begin
        u_axil.write_ok(REG_ERR, $urandom & 32'h7F);
      end else if (roll < 12) begin
        u_axil.write_ok(REG_IRQ_MASK, $urandom & ($urandom_range(0, 3) ? 32'h7F : 32'h1007F));
      end else if (roll < 15) begin
        u_axil.write_ok(REG_CTRL, 32'h2);
        rnd_counts_loose = 1;
        rnd_tally_counters++;
      end else if (roll < 19) begin
        u_axil.read_expect(unmapped[$urandom_range(0, 7)], 0, 2'd2);
      end else if (roll < 22) begin
        u_axil.write_expect($urandom_range(0, 1) ? REG_CONFIG : REG_IRQ_MASK, $urandom,
                            4'($urandom_range(0, 14)), 2'd2);
      end else if (roll < 24) begin
        u_axil.write_expect($urandom_range(0, 1) ? REG_ROUND : REG_STATUS, $urandom, 4'hF, 2'd2);
      end else begin
        addr = rnd_any_addr();
        u_axil.read_ok(addr, data);
        if (u_axil.ar_cycle == rnd_ar_cycle) rnd_check_read(addr, data);
      end
    end
    reg_lock.put();
  end
endtask

// TRAFFIC
// Rates of the inputs and outputs change now and then, with long holds on every stream.
function automatic int rnd_pick(input int choices[$]);
  return choices[$urandom_range(0, choices.size() - 1)];
endfunction

task automatic rnd_traffic();
  /*verilator no_inline_task*/
  while (rnd_running) begin
    repeat ($urandom_range(300, 3000)) @(posedge clk);
    if (!rnd_running) break;
    if (rnd_calm) continue;
    u_syn.valid_percent = rnd_pick('{100, 100, 80, 40});
    u_op.valid_percent = rnd_pick('{100, 100, 70, 30});
    u_raw.valid_percent = rnd_pick('{100, 80, 40});
    u_op_out.ready_percent = rnd_pick('{100, 100, 70, 30, 10});
    u_meas_out.ready_percent = rnd_pick('{100, 100, 70, 30, 10});
    raw_latency_max = rnd_pick('{40, 40, 200, 800});
    rnd_period = rnd_pick('{0, 0, 3, 20, 80});
    if ($urandom_range(0, 3) == 0) u_op_out.hold_until = cycle + $urandom_range(200, 3000);
    if ($urandom_range(0, 3) == 0) u_meas_out.hold_until = cycle + $urandom_range(200, 3000);
    if ($urandom_range(0, 5) == 0) u_syn.hold_until = cycle + $urandom_range(100, 1500);
    if ($urandom_range(0, 5) == 0) u_op.hold_until = cycle + $urandom_range(100, 1500);
    if ($urandom_range(0, 5) == 0) u_raw.hold_until = cycle + $urandom_range(100, 1500);
  end
endtask

task automatic rnd_traffic_calm();
  /*verilator no_inline_task*/
  traffic_random(100, 100);
  u_syn.hold_until = 0;
  u_op.hold_until = 0;
  u_raw.hold_until = 0;
  u_op_out.hold_until = 0;
  u_meas_out.hold_until = 0;
  raw_latency_max = 40;
  rnd_period = 0;
endtask

// OPS
function automatic bit rnd_patch(input int q);
  return q < int'(NDATA);
endfunction

function automatic bit [NQ-1:0] rnd_patch_qubits(input logic [OP_W-1:0] op);
  bit [NQ-1:0] mask;
  int a, b;
  mask = '0;
  if (op_is_bad(op) || qec_op_class(op[OP_CODE_LSB+:OP_CODE_W]) == OPCLASS_PAULI) return mask;
  a = int'(op[OP_QA_LSB+:QUBIT_W]);
  b = int'(op[OP_QB_LSB+:QUBIT_W]);
  if (rnd_patch(a)) mask[a] = 1;
  if (qec_op_class(op[OP_CODE_LSB+:OP_CODE_W]) == OPCLASS_CLIFFORD2 && rnd_patch(b)) mask[b] = 1;
  return mask;
endfunction

// An op that may not be late: on a patch qubit, and not a Pauli.
function automatic bit rnd_guarded(input logic [OP_W-1:0] op);
  return rnd_patch_qubits(op) != 0;
endfunction

function automatic int rnd_nonpatch();
  return $urandom_range(NDATA, NQ - 1);
endfunction

function automatic int rnd_other_nonpatch(input int a);
  int b;
  do b = rnd_nonpatch(); while (b == a);
  return b;
endfunction

function automatic logic [OP_CODE_W-1:0] rnd_code(input opclass_e cls);
  case (cls)
    OPCLASS_PAULI: return OPC_X + OP_CODE_W'($urandom_range(0, 2));
    OPCLASS_CLIFFORD1: return OPC_H + OP_CODE_W'($urandom_range(0, 4));
    OPCLASS_CLIFFORD2: return OPC_CNOT + OP_CODE_W'($urandom_range(0, 2));
    OPCLASS_ROTATION: return OPC_T + OP_CODE_W'($urandom_range(0, 2));
    OPCLASS_MEASURE: return OPC_MZ + OP_CODE_W'($urandom_range(0, 1));
    OPCLASS_RESET: return OPC_RESET;
    default: return $urandom_range(0, 3) == 0 ? 8'h00 : OP_CODE_W'($urandom_range(8'h12, 8'hFF));
  endcase
endfunction

// The reserved fields, the param and the unused qubit field are random and passed through.
function automatic logic [OP_W-1:0] rnd_make(input logic [OP_CODE_W-1:0] code, input int a,
                                             input int b, input int unsigned stamp);
  op_t op;
  op = make_op(code, a, b, stamp, $urandom_range(0, 255));
  if (qec_op_class(code) != OPCLASS_CLIFFORD2) op.qubit_b = QUBIT_W'($urandom);
  op.pad_a = 2'($urandom);
  op.pad_b = 2'($urandom);
  if (op.param == RND_MARK) op.param = ~RND_MARK;
  return op;
endfunction

function automatic logic [OP_W-1:0] rnd_bad_op(input int unsigned stamp);
  int q;
  q = $urandom_range(0, NQ - 1);
  if ($urandom_range(0, 1))
    return rnd_make(rnd_code(OPCLASS_BAD), q, $urandom_range(0, NQ - 1), stamp);
  return rnd_make(rnd_code(OPCLASS_CLIFFORD2), q, q, stamp);
endfunction

function automatic int unsigned rnd_max_stamp(input int unsigned a, input int unsigned b);
  return round_before(a, b) ? b : a;
endfunction

// A stamp below the rounds or below the previous op's, for an op that may be late. None wraps
// below round 0, because the plant's simulators order rounds as plain numbers.
function automatic int unsigned rnd_low_stamp(input int unsigned stamp);
  int unsigned low;
  if (round_next < 8 || rnd_stamp_hi < 4) return stamp;
  if ($urandom_range(0, 99) < rnd_late_percent) begin
    low = round_next - $urandom_range(1, 6);
    rnd_tally_low++;
    return low;
  end
  if ($urandom_range(0, 99) < rnd_order_percent) begin
    low = rnd_stamp_hi - $urandom_range(1, 3);
    rnd_tally_low++;
    return low;
  end
  return stamp;
endfunction

task automatic rnd_send_op(input logic [OP_W-1:0] op, input int shot = -1,
                           input longint not_before = 0);
  /*verilator no_inline_task*/
  int unsigned stamp;
  stamp = op[ROUND_W-1:0];
  if (round_before(rnd_stamp_hi, stamp)) rnd_stamp_hi = stamp;
  rnd_tally_ops[op_is_bad(op) ? OPCLASS_BAD : qec_op_class(op[OP_CODE_LSB+:OP_CODE_W])]++;
  rnd_sent++;
  send_op(op, shot, not_before);
endtask

// An op on qubits off the patch, or a Pauli anywhere.
task automatic rnd_free_op(input int unsigned stamp, input bit rotation_ok);
  /*verilator no_inline_task*/
  int roll, a, b;
  roll = $urandom_range(0, 99);
  a = rnd_nonpatch();
  b = rnd_other_nonpatch(a);
  stamp = rnd_low_stamp(stamp);
  if (roll < 20) begin
    rnd_send_op(rnd_make(rnd_code(OPCLASS_PAULI), $urandom_range(0, NQ - 1), 0, stamp));
  end else if (roll < 34) begin
    rnd_send_op(rnd_make(rnd_code(OPCLASS_CLIFFORD1), a, 0, stamp));
  end else if (roll < 46) begin
    rnd_send_op(rnd_make(rnd_code(OPCLASS_CLIFFORD2), a, b, stamp));
  end else if (roll < 56 && rotation_ok) begin
    if ($urandom_range(0, 1)) begin
      rnd_send_op(rnd_make($urandom_range(0, 1) ? OPC_X : OPC_Y, a, 0, stamp));
      rnd_tally_rotation_frame++;
    end
    rnd_send_op(rnd_make(rnd_code(OPCLASS_ROTATION), a, 0, stamp));
  end else if (roll < 74) begin
    rnd_send_op(rnd_make(rnd_code(OPCLASS_MEASURE), a, 0, stamp));
  end else if (roll < 82) begin
    rnd_send_op(rnd_make(OPC_RESET, a, 0, stamp));
  end else if (roll < 88) begin
    rnd_send_op(rnd_bad_op(stamp));
  end else begin
    rnd_send_op(rnd_make(rnd_code(OPCLASS_PAULI), $urandom_range(0, NDATA - 1), 0, stamp));
  end
endtask

// a patch qubit reset in this gap, resetting one when none is at hand
task automatic rnd_clean_qubit(input int unsigned stamp, output int q, input int avoid = -1);
  /*verilator no_inline_task*/
  int choices[$];
  for (int i = 0; i < int'(NDATA); i++) if (rnd_clean[i] && i != avoid) choices.push_back(i);
  if (choices.size() > 0 && $urandom_range(0, 2) != 0) begin
    q = choices[$urandom_range(0, choices.size() - 1)];
  end else begin
    do q = $urandom_range(0, NDATA - 1); while (q == avoid);
    rnd_send_op(rnd_make(OPC_RESET, q, 0, stamp));
    rnd_clean[q] = 1;
  end
  rnd_used[q] = 1;
endtask

// Between streams: any op off the patch, and every op class on patch qubits reset in the gap.
task automatic rnd_gap_op();
  /*verilator no_inline_task*/
  int unsigned stamp, guarded;
  int q, q2, b;
  stamp = planned_round + ($urandom_range(0, 9) == 0 ? $urandom_range(1, 2) : 0);
  guarded = rnd_max_stamp(stamp, rnd_stamp_hi);
  if ($urandom_range(0, 99) >= 45) begin
    rnd_free_op(stamp, 1);
    return;
  end
  rnd_clean_qubit(guarded, q);
  case ($urandom_range(0, 7))
    0: rnd_send_op(rnd_make(rnd_code(OPCLASS_CLIFFORD1), q, 0, guarded));
    1: begin
      b = rnd_nonpatch();
      if ($urandom_range(0, 1)) rnd_send_op(rnd_make(rnd_code(OPCLASS_CLIFFORD2), q, b, guarded));
      else rnd_send_op(rnd_make(rnd_code(OPCLASS_CLIFFORD2), b, q, guarded));
    end
    2: begin
      rnd_clean_qubit(guarded, q2, q);
      rnd_send_op(rnd_make(rnd_code(OPCLASS_CLIFFORD2), q, q2, guarded));
    end
    3: begin
      if ($urandom_range(0, 1)) begin
        rnd_send_op(rnd_make($urandom_range(0, 1) ? OPC_X : OPC_Y, q, 0, guarded));
        rnd_tally_rotation_frame++;
      end
      rnd_send_op(rnd_make(rnd_code(OPCLASS_ROTATION), q, 0, guarded));
    end
    4: rnd_send_op(rnd_make(rnd_code(OPCLASS_MEASURE), q, 0, guarded));
    5: rnd_send_op(rnd_make(OPC_RESET, q, 0, guarded));
    6: rnd_send_op(rnd_make(rnd_code(OPCLASS_PAULI), q, 0, guarded));
    default: begin
      b = rnd_nonpatch();
      rnd_send_op(rnd_make(OPC_CNOT, q, b, guarded));
      rnd_send_op(rnd_make(OPC_H, q, 0, guarded));
    end
  endcase
endtask

// Measures or resets every patch qubit touched in the gap, before a stream opens.
task automatic rnd_disentangle();
  /*verilator no_inline_task*/
  int unsigned stamp;
  op_t op;
  stamp = rnd_max_stamp(planned_round, rnd_stamp_hi);
  for (int q = 0; q < int'(NDATA); q++) begin
    if (rnd_used[q]) begin
      op = rnd_make(rnd_pick('{OPC_MZ, OPC_MX, OPC_RESET}), q, 0, stamp);
      op.param = RND_MARK;
      rnd_send_op(op);
      rnd_pending[q] = 1;
    end
  end
  rnd_used = '0;
endtask

// BEATS
// Offers beat round r only once every op that may not be late and is stamped r or earlier has
// been taken; called at a falling edge, so the check sees the cycle's settled handshake.
task automatic rnd_gate(input int unsigned r);
  /*verilator no_inline_task*/
  longint start;
  bit busy;
  start = cycle;
  forever begin
    busy = 0;
    foreach (u_op.queue[i])
      if (rnd_guarded(u_op.queue[i].data) && !round_before(r, u_op.queue[i].data[ROUND_W-1:0]))
        busy = 1;
    if (s_axis_op_tvalid && !s_axis_op_tready && rnd_guarded(s_axis_op_tdata) &&
        !round_before(r, s_axis_op_tdata[ROUND_W-1:0]))
      busy = 1;
    if (!busy) break;
    if (cycle - start > 300000) begin
      errors++;
      $error("cycle %0d: ops stamped %0d or earlier not taken for %0d cycles", cycle, r,
             cycle - start);
      break;
    end
    @(negedge clk);
  end
endtask

task automatic rnd_beat(input beat_bits_t data, input logic [SYN_USER_W-1:0] user);
  /*verilator no_inline_task*/
  @(negedge clk);
  rnd_gate(planned_round);
  send_beat(data, user, rnd_period > 0 ? beat_time(rnd_period) : 0);
  if (user[SYN_FIRST]) begin
    rnd_open = 1;
    rnd_open_ops = 0;
    rnd_clean = '0;
  end
  if (user[SYN_FINAL]) rnd_open = 0;
endtask

function automatic beat_bits_t rnd_sparse(input int permille);
  beat_bits_t bits;
  bits = '0;
  for (int i = 0; i < 2 * S; i++) if ($urandom_range(0, 999) < permille) bits[i] = 1;
  return bits;
endfunction

task automatic rnd_stray();
  /*verilator no_inline_task*/
  logic [SYN_USER_W-1:0] user;
  user = SYN_USER_W'($urandom) & ~SYN_USER_W'(1 << SYN_FIRST);
  rnd_beat(random_beat(), user);
  rnd_tally_stray++;
endtask

// stray beats until every stamp sent is at or below the next round
task automatic rnd_catch_up();
  /*verilator no_inline_task*/
  while (!rnd_open && round_before(planned_round, rnd_stamp_hi)) rnd_stray();
endtask

// A stream of random beats without ops: valid bits at random, closed by FINAL on its last beat,
// by a FINAL beat without layers, or left open for the next FIRST to close.
task automatic rnd_bare();
  /*verilator no_inline_task*/
  int len, ending;
  bit hit;
  beat_bits_t level;
  logic [SYN_USER_W-1:0] user;
  rnd_disentangle();
  rnd_catch_up();
  len = $urandom_range(1, rnd_bare_max);
  ending = $urandom_range(0, 9);
  level = rnd_sparse(300);
  rnd_tally_bare++;
  for (int k = 0; k < len; k++) begin
    if (k > 0) begin
      rnd_disturb(0, hit);
      if (hit) return;
    end
    level ^= rnd_sparse(60);
    case ($urandom_range(0, 9))
      0: user = 1 << SYN_X_VALID;
      1: user = 1 << SYN_Z_VALID;
      2: user = 0;
      default: user = (1 << SYN_X_VALID) | (1 << SYN_Z_VALID);
    endcase
    if (k == 0) user |= 1 << SYN_FIRST;
    if (k == len - 1 && ending < 5)
      user |= (1 << SYN_FINAL) | ($urandom_range(0, 2) == 0 ? 1 << SYN_PERFECT : 0);
    rnd_beat(level, user);
  end
  if (ending >= 5 && ending < 7) rnd_beat(random_beat(), 1 << SYN_FINAL);
  if (ending >= 7) rnd_tally_open++;
endtask

// PLAN OF THE DROPPED ROUNDS
// After a clear no error that the physical simulator has not yet applied can still be seen, so
// the plan is dropped whole; after an abandoned stream only the rounds still to come.
function automatic void rnd_drop_plan(input bit all, input int unsigned from);
  int unsigned r;
  int unsigned keys[$];
  if (plant.err_x.first(r)) begin
    do if (all || !round_before(r, from)) keys.push_back(r); while (plant.err_x.next(r));
  end
  foreach (keys[i]) begin
    plant.err_x.delete(keys[i]);
    plant.err_z.delete(keys[i]);
    plant.proj_at.delete(keys[i]);
  end
  for (int i = plant.proj_round.size() - 1; i >= 0; i--) begin
    if (all || !round_before(plant.proj_round[i], from)) begin
      plant.proj_round.delete(i);
      plant.proj_shot.delete(i);
    end
  end
endfunction

// MEMORY STREAM
function automatic int rnd_length();
  int w;
  w = 2 * D;
  case ($urandom_range(0, 19))
    0, 1: return $urandom_range(0, 2);
    2, 3, 4, 5, 6, 7: return $urandom_range(3, w);
    8, 9, 10, 11, 12, 13, 14, 15: return $urandom_range(w + 1, 2 * w + D);
    default: return $urandom_range(2 * w + D, rnd_n_max);
  endcase
endfunction

// A FIRST beat still queued would sample the next stream's CONFIG.
task automatic rnd_wait_first_taken();
  /*verilator no_inline_task*/
  bit pending;
  do begin
    @(negedge clk);
    pending = s_axis_syn_tvalid && !s_axis_syn_tready && s_axis_syn_tuser[SYN_FIRST];
    foreach (u_syn.queue[i]) if (u_syn.queue[i].user[SYN_FIRST]) pending = 1;
  end while (pending);
endtask

task automatic rnd_shot(input bit force_clear = 0, input bit force_reset = 0);
  /*verilator no_inline_task*/
  memory_e kind;
  int n, p_ppm, random_type, tail_ops, tail_budget, skipped, disturb_at;
  bit both, clean_start, hit;
  logic [31:0] config_value;
  qec_shot shot;
  logic [OP_W-1:0] start_ops[$];
  logic [OP_W-1:0] final_ops[$];
  beat_bits_t data;
  bit [4:0] user;
  int unsigned tail_from;

  kind = $urandom_range(0, 1) ? MEM_X : MEM_Z;
  // start ops that wait on an open stream must leave room in the op queue
  if (rnd_open && kind == MEM_X && 2 * NDATA > 50) kind = MEM_Z;
  n = rnd_length();
  // A stream of one round would hold its FIRST until its data measures have outcomes, and with a
  // stream still open its start ops leave them no room in the op queue.
  if (rnd_open && n == 0) n = 1;
  p_ppm = rnd_pick('{0, 0, 1000, 5000, 10000, 20000, 30000});
  if (p_ppm > rnd_p_max) p_ppm = rnd_p_max;
  both = $urandom_range(0, 3) == 0;
  config_value = $urandom_range(0, 3);
  random_type = kind == MEM_Z ? TYPE_X : TYPE_Z;
  clean_start = config_value[1-random_type];
  disturb_at = force_clear || force_reset ? $urandom_range(1, n > 1 ? n : 1) : -1;

  rnd_disentangle();
  if (config_shadow != config_value) begin
    rnd_wait_first_taken();
    reg_write(REG_CONFIG, config_value);
  end
  @(negedge clk);
  shot = plant.plan_shot(kind, n, p_ppm, planned_round, both, null, clean_start);
  plant.shot_ops(shot, start_ops, final_ops);
  foreach (start_ops[i]) rnd_send_op(start_ops[i], shot.id);

  // ops stamped in the last rounds wait for the final window, ahead of the data measures
  skipped = 0;
  tail_ops = 0;
  tail_budget = (int'(OPQ_DEPTH) - int'(NDATA)) / 2;
  tail_from = shot.last - (3 * D + 4);
  for (int k = 0; k < n; k++) begin
    int unsigned r;
    r = shot.r0 + k;
    if (k > 0) begin
      if (k == disturb_at) begin
        if (force_clear) rnd_clear(2'b01);
        else rnd_reset();
        return;
      end
      rnd_disturb(0, hit);
      if (hit) return;
      if ($urandom_range(0, 999) < rnd_abandon_permille) begin
        shot.aborted = 1;
        rnd_drop_plan(0, planned_round);
        rnd_open_ops = 1;
        rnd_tally_abandoned++;
        return;
      end
    end
    for (int i = 0; i < rnd_ops_per_round; i++) begin
      int unsigned stamp;
      bit rotation_ok, tail;
      longint sent;
      if ($urandom_range(0, 99) >= rnd_op_percent) continue;
      tail = !round_before(r + skipped, tail_from);
      if (tail && tail_ops >= tail_budget) break;
      stamp = r + ($urandom_range(0, 4) == 0 ? $urandom_range(1, 2) : 0);
      if (round_before(shot.last, stamp)) stamp = shot.last;
      rotation_ok = round_before(rnd_max_stamp(stamp, rnd_stamp_hi),
                                 shot.last - (5 * D + 4 + skipped));
      sent = rnd_sent;
      rnd_free_op(stamp, rotation_ok);
      if (tail) tail_ops += int'(rnd_sent - sent);
    end
    user = shot.user[k];
    if (k > 0) begin
      case ($urandom_range(0, 39))
        0: user &= ~5'((1 << SYN_X_VALID) | (1 << SYN_Z_VALID));
        1: user &= ~5'(1 << SYN_X_VALID);
        2: user &= ~5'(1 << SYN_Z_VALID);
        3: user |= 1 << SYN_PERFECT;
        default: ;
      endcase
      if (!user[SYN_X_VALID] || !user[SYN_Z_VALID]) skipped++;
    end
    rnd_beat(shot.beat[k], user);
  end
  foreach (final_ops[i]) rnd_send_op(final_ops[i], shot.id);

  // a clear or reset with data measures and their outcomes in flight
  if (disturb_at >= 0 ||
      $urandom_range(0, 999) < 8 * (rnd_clear_permille + rnd_reset_permille)) begin
    repeat ($urandom_range(0, 60)) @(negedge clk);
    if (force_reset || (!force_clear && $urandom_range(0, 3) == 0)) rnd_reset();
    else rnd_clear($urandom_range(0, 99) < rnd_counters_percent ? 2'b11 : 2'b01);
    return;
  end

  begin
    longint start;
    start = cycle;
    while (!plant.finals_ready(shot) && !shot.aborted) begin
      @(negedge clk);
      if (cycle - start > 300000) begin
        errors++;
        $error("cycle %0d: the data measures of the stream from round %0d never all got outcomes",
               cycle, shot.r0);
        return;
      end
    end
  end
  if (shot.aborted) return;
  plant.perfect_beat(shot, data, user);
  if (n == 0) user |= 1 << SYN_FIRST;
  rnd_beat(data, user);
  rnd_tally_shots++;
endtask

// CLEAR AND RESET
// A transfer on every stream input in the first cycle after, where the readout has one to give.
task automatic rnd_first_offers(input longint at, input bit after_reset);
  /*verilator no_inline_task*/
  int a;
  logic [SYN_USER_W-1:0] user;
  rnd_calm = 1;
  u_syn.valid_percent = 100;
  u_op.valid_percent = 100;
  u_raw.valid_percent = 100;
  u_syn.hold_until = 0;
  u_op.hold_until = 0;
  u_raw.hold_until = 0;
  next_beat_time = 0;
  a = rnd_nonpatch();
  rnd_send_op(rnd_make(rnd_code($urandom_range(0, 2) ? OPCLASS_CLIFFORD1 : OPCLASS_MEASURE), a, 0,
                       planned_round), -1, at);
  // no correction row may come of this beat: it is off any stream, or a stream of zeros
  if ($urandom_range(0, 1)) begin
    user = SYN_USER_W'($urandom) & ~SYN_USER_W'(1 << SYN_FIRST);
    send_beat(random_beat(), user, at);
  end else begin
    user = SYN_USER_W'($urandom) | SYN_USER_W'((1 << SYN_FIRST) | (1 << SYN_FINAL));
    send_beat('0, user, at);
  end
  if (after_reset) u_raw.push(RAW_W'($urandom), 0, at);
  else if (u_raw.queue.size() > 0) u_raw.queue[0].not_before = at;
endtask

task automatic rnd_wait_syn_idle();
  /*verilator no_inline_task*/
  for (int i = 0; i < 20000 && !u_syn.idle(); i++) @(negedge clk);
  @(negedge clk);
endtask

task automatic rnd_clear(input logic [1:0] action);
  /*verilator no_inline_task*/
  longint c, first;
  logic [1:0] resp;
  logic [31:0] data;
  logic [AXIL_AW-1:0] addr;
  int done;
  reg_lock.get();
  @(negedge clk);
  flush_inputs();
  if (s_axis_op_tvalid) rnd_used |= rnd_patch_qubits(s_axis_op_tdata);

  // A FIRST beat left over would open a stream whose rows could reach a qubit still entangled
  // with one off the patch, so it is let through first.
  if ((rnd_used | rnd_pending) != 0)
    for (int i = 0; i < 100000 && s_axis_syn_tvalid && s_axis_syn_tuser[SYN_FIRST]; i++)
      @(negedge clk);

  c = cycle + 3;
  first = c + 2;
  rnd_first_offers(first, 0);
  rnd_ready_cycle = first;
  rnd_ready_reset = 0;
  addr = rnd_exact_addr();
  done = 0;
  fork
    begin
      u_axil.write_at(c, REG_CTRL, {30'd0, action}, resp);
      done++;
    end
    begin
      u_axil.read_at(first, addr, data, resp);
      if (u_axil.ar_cycle == rnd_ar_cycle) rnd_check_read(addr, data);
      done++;
    end
  join_none
  // The plan goes before the first op of the first cycle after can be forwarded.
  while (cycle < first) @(negedge clk);
  rnd_drop_plan(1, 0);
  while (cycle <= first + 1) @(negedge clk);
  check(clear_cycle == c + 1, $sformatf("clear in cycle %0d, expected %0d", clear_cycle, c + 1));
  check(u_axil.ar_cycle == first, $sformatf(
        "register read in cycle %0d, expected the first cycle after the clear %0d",
        u_axil.ar_cycle, first));
  wait (done == 2);
  reg_lock.put();
  rnd_calm = 0;
  rnd_clean = '0;
  rnd_used |= rnd_pending;
  rnd_pending = '0;
  rnd_open_ops = 0;
  rnd_wait_syn_idle();
  rnd_open = stream_open;
  rnd_tally_clears++;
  if (action[1]) rnd_tally_counters++;
endtask

function automatic void rnd_add_totals();
  for (int i = 0; i < NERR; i++) rnd_tally_err[i] += u_sb.model_err_count(i);
  rnd_tally_discards += u_sb.model_discards();
endfunction

task automatic rnd_reset();
  /*verilator no_inline_task*/
  longint release_at;
  logic [1:0] resp;
  logic [31:0] data;
  logic [31:0] mask;
  logic [AXIL_AW-1:0] addr;
  int done;
  reg_lock.get();
  rnd_add_totals();
  reset_begin($urandom_range(2, 8), release_at);
  rnd_stamp_hi = 0;
  rnd_open = 0;
  rnd_open_ops = 0;
  rnd_clean = '0;
  rnd_used |= rnd_pending;
  rnd_pending = '0;
  u_syn.start_in_reset = 1;
  u_op.start_in_reset = 1;
  u_raw.start_in_reset = 1;
  rnd_first_offers(release_at, 1);
  rnd_ready_cycle = release_at;
  rnd_ready_reset = 1;
  mask = $urandom & 32'h1007F;
  addr = rnd_exact_addr();
  done = 0;
  fork
    begin
      u_axil.write_at(release_at, REG_IRQ_MASK, mask, resp);
      done++;
    end
    begin
      u_axil.read_at(release_at, addr, data, resp);
      if (u_axil.ar_cycle == rnd_ar_cycle) rnd_check_read(addr, data);
      done++;
    end
  join_none
  reset_end(release_at);
  while (cycle <= release_at + 1) @(negedge clk);
  check(taken_at(syn_taken, release_at) && taken_at(op_taken, release_at) &&
        taken_at(raw_taken, release_at), $sformatf(
        "transfers offered in the first cycle after reset (%0d) not all taken", release_at));
  check(u_axil.aw_cycle == release_at && u_axil.w_cycle == release_at &&
        u_axil.ar_cycle == release_at,
        $sformatf("register accesses in the first cycle after reset taken in cycles %0d %0d %0d",
                  u_axil.aw_cycle, u_axil.w_cycle, u_axil.ar_cycle));
  wait (done == 2);
  reg_lock.put();
  rnd_calm = 0;
  rnd_wait_syn_idle();
  rnd_open = stream_open;
  rnd_tally_resets++;
endtask

task automatic rnd_disturb(input bit in_gap, output bit hit);
  /*verilator no_inline_task*/
  int roll;
  hit  = 0;
  roll = $urandom_range(0, 999);
  if (roll < rnd_clear_permille) begin
    rnd_clear($urandom_range(0, 99) < rnd_counters_percent ? 2'b11 : 2'b01);
    hit = 1;
  end else if (roll < rnd_clear_permille + rnd_reset_permille) begin
    rnd_reset();
    hit = 1;
  end
endtask

// GAP BETWEEN STREAMS
task automatic rnd_gap();
  /*verilator no_inline_task*/
  int count;
  bit hit;
  count = $urandom_range(0, rnd_gap_ops);
  for (int i = 0; i < count && !rnd_open; i++) begin
    if ($urandom_range(0, 99) < rnd_stray_percent / 4) rnd_stray();
    rnd_gap_op();
    if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 200)) @(negedge clk);
    if ($urandom_range(0, 3) == 0) begin
      rnd_disturb(1, hit);
    end
  end
  if (!rnd_open && $urandom_range(0, 99) < rnd_stray_percent)
    repeat ($urandom_range(1, 4)) rnd_stray();
endtask

// A burst of ops behind a held m_axis_op, which fills the op queue.
task automatic rnd_burst();
  /*verilator no_inline_task*/
  u_op_out.hold_until = cycle + $urandom_range(300, 1500);
  repeat ($urandom_range(70, 100)) rnd_free_op(planned_round, 1);
endtask

// IDLE CHECKS
// Every source drained, every measure answered and every committed row applied, with no stream
// open: the registers then equal the model's and the frame equals the plant's too.
task automatic rnd_settle();
  /*verilator no_inline_task*/
  longint start;
  int quiet;
  if (rnd_open) rnd_beat(random_beat(), 1 << SYN_FINAL);
  rnd_catch_up();
  start = cycle;
  quiet = 0;
  while (quiet < 40) begin
    @(negedge clk);
    if (u_op.idle() && u_syn.idle() && u_raw.idle() && plant.out_fifo.size() == 0 &&
        plant.raw_fifo.size() == 0 && plant.fwd_next == plant.meas.size() &&
        plant.fwd_expected.size() == 0 && u_sb.rows_owed(0) == 0 && u_sb.rows_owed(1) == 0 &&
        !m_axis_op_tvalid && !m_axis_meas_tvalid)
      quiet++;
    else quiet = 0;
    if (cycle - start > 400000) begin
      errors++;
      $error("cycle %0d: not drained after %0d cycles (ops %0d beats %0d raw %0d %s %0d %s %0d)",
             cycle, cycle - start, u_op.queue.size(), u_syn.queue.size(), u_raw.queue.size(),
             "forwards", plant.fwd_expected.size(), "outcomes", plant.out_fifo.size());
      return;
    end
  end
endtask

function automatic longint rnd_floor(input logic [31:0] value, input longint slack);
  return longint'(value) > slack ? longint'(value) - slack : 0;
endfunction

task automatic rnd_idle_check(input string when);
  /*verilator no_inline_task*/
  logic [31:0] lo, hi, zlo, zhi, err_bits, event_bits, stalls;
  mask_t model_x, model_z;
  rnd_tally_checkpoints++;
  plant.checkpoint();
  u_sb.check_drained();
  reg_expect(REG_ERR, u_sb.exp_err(), {when, ": ERR"});
  reg_expect(REG_EVENT, u_sb.exp_event(), {when, ": EVENT"});
  for (int i = 0; i < NERR; i++)
    reg_expect(REG_ERR_COUNT + AXIL_AW'(4 * i), u_sb.exp_err_count(i), $sformatf(
               "%s: ERR_COUNT[%0d]", when, i));
  reg_expect(REG_DISCARDS, u_sb.exp_discards(), {when, ": DISCARDS"});
  reg_expect(REG_DISCARDS, 32'(plant.expected_discards - discards_base),
             {when, ": DISCARDS (plant)"});
  reg_expect(REG_ROUNDS, 32'(rounds_accepted - rounds_base), {when, ": ROUNDS"});
  reg_expect(REG_ROUND, round_next, {when, ": ROUND"});
  check(u_sb.exp_round() == round_next, $sformatf("%s: model round %0d, bench %0d", when,
                                                  u_sb.exp_round(), round_next));
  for (int t = 0; t < 2; t++) begin
    string name;
    name = t == TYPE_X ? "X" : "Z";
    reg_expect(type_reg(t, TREG_FRONTIER), u_sb.exp_frontier(t), {when, ": FRONTIER_", name});
    if (!rnd_counts_loose)
      reg_expect_range(type_reg(t, TREG_WINDOWS),
                       rnd_floor(u_sb.exp_windows(t), u_sb.rows_slack[t]), u_sb.exp_windows(t),
                       {when, ": WINDOWS_", name});
    reg_expect(type_reg(t, TREG_DEFECTS), u_sb.exp_defects(t), {when, ": DEFECTS_", name});
    if (!rnd_counts_loose)
      reg_expect_range(type_reg(t, TREG_WEIGHT),
                       rnd_floor(u_sb.exp_weight(t), u_sb.weight_slack[t]), u_sb.exp_weight(t),
                       {when, ": WEIGHT_", name});
    reg_read(type_reg(t, TREG_STALLS), stalls);
    check(stalls <= syn_stall_cycles, $sformatf(
          "%s: STALLS_%s %0d with the stream stalled %0d cycles", when, name, stalls,
          syn_stall_cycles));
  end
  reg_expect(REG_OPQ_LEVEL, 0, {when, ": OPQ_LEVEL"});
  reg_expect(REG_FLIPQ_LEVEL, 0, {when, ": FLIPQ_LEVEL"});
  reg_expect(REG_OUTQ_LEVEL, 0, {when, ": OUTQ_LEVEL"});
  reg_expect(REG_STATUS, {31'd0, stream_open}, {when, ": STATUS"});
  reg_lock.get();
  u_axil.read_ok(REG_FRAME_X_LO, lo);
  u_axil.read_ok(REG_FRAME_X_HI, hi);
  u_axil.read_ok(REG_FRAME_Z_LO, zlo);
  u_axil.read_ok(REG_FRAME_Z_HI, zhi);
  reg_lock.put();
  u_sb.exp_frame(model_x, model_z);
  check({hi, lo} == model_x && {zhi, zlo} == model_z, $sformatf(
        "%s: frame X %016h Z %016h, the model X %016h Z %016h", when, {hi, lo}, {zhi, zlo},
        model_x, model_z));
  check({hi, lo} == plant.frame.fx && {zhi, zlo} == plant.frame.fz, $sformatf(
        "%s: frame X %016h Z %016h, the plant's frame X %016h Z %016h", when, {hi, lo}, {zhi, zlo},
        plant.frame.fx, plant.frame.fz));
  reg_read(REG_ERR, err_bits);
  reg_read(REG_EVENT, event_bits);
  check(irq == (|(err_bits[NERR-1:0] & irq_mask_shadow[NERR-1:0]) ||
                (event_bits[0] && irq_mask_shadow[16])), $sformatf(
        "%s: irq %0b with ERR %02h EVENT %0d IRQ_MASK %05h", when, irq, err_bits, event_bits,
        irq_mask_shadow));
endtask

// register writes that only make sense with the block idle
task automatic rnd_idle_writes();
  /*verilator no_inline_task*/
  if (rnd_counts_loose) begin
    reg_write(REG_CTRL, 32'h2);
    rnd_counts_loose = 0;
    return;
  end
  case ($urandom_range(0, 5))
    0: reg_write(REG_CTRL, 32'h2);
    1: reg_write(REG_ERR, $urandom & 32'h7F);
    2: reg_write(REG_EVENT, 32'h1);
    3: reg_write(REG_IRQ_MASK, $urandom & 32'h1007F);
    default: ;
  endcase
endtask

task automatic rnd_checkpoint();
  /*verilator no_inline_task*/
  rnd_checking = 1;
  rnd_settle();
  rnd_idle_check($sformatf("checkpoint %0d (cycle %0d)", rnd_tally_checkpoints, cycle));
  rnd_idle_writes();
  rnd_checking = 0;
endtask

// THE RUN
task automatic rnd_run();
  /*verilator no_inline_task*/
  int since_check;
  since_check = 0;
  rnd_running = 1;
  fork
    rnd_reader();
    rnd_traffic();
  join_none

  // an open bare stream closed by the first memory stream's FIRST
  rnd_gap();
  rnd_disentangle();
  rnd_catch_up();
  rnd_tally_bare++;
  rnd_tally_open++;
  rnd_beat(rnd_sparse(200), (1 << SYN_FIRST) | (1 << SYN_X_VALID) | (1 << SYN_Z_VALID));
  rnd_beat(rnd_sparse(200), (1 << SYN_X_VALID) | (1 << SYN_Z_VALID));

  while (rnd_tally_shots < rnd_shots) begin
    int shots_before;
    bit force_clear, force_reset;
    if (!rnd_open) begin
      rnd_gap();
      if (!rnd_open && (rnd_tally_shots == rnd_shots / 2 || $urandom_range(0, 99) < 3)) rnd_burst();
    end
    shots_before = rnd_tally_shots;
    force_clear = rnd_clear_permille > 0 && rnd_tally_clears == 0 &&
        rnd_tally_shots >= rnd_shots / 3;
    force_reset = !force_clear && rnd_reset_permille > 0 && rnd_tally_resets == 0 &&
        rnd_tally_shots >= 2 * rnd_shots / 3;
    if (rnd_open_ops || (rnd_open && round_before(planned_round, rnd_stamp_hi)) ||
        (!force_clear && !force_reset && $urandom_range(0, 99) < rnd_bare_percent)) begin
      rnd_bare();
    end else begin
      if (!rnd_open) rnd_catch_up();
      rnd_shot(force_clear, force_reset);
    end
    if (rnd_tally_shots == shots_before) rnd_tally_aborted++;
    else since_check++;
    if (since_check >= rnd_checkpoint_every) begin
      rnd_checkpoint();
      since_check = 0;
    end
  end

  rnd_running = 0;
  rnd_traffic_calm();
  rnd_settle();
  rnd_add_totals();
  rnd_idle_check("end of test");
  rnd_summary();
endtask

task automatic rnd_summary();
  /*verilator no_inline_task*/
  $display("streams: %0d memory streams completed, %0d dropped, %0d abandoned, %0d bare (%0d left open), %0d stray beats",
           rnd_tally_shots, rnd_tally_aborted, rnd_tally_abandoned, rnd_tally_bare, rnd_tally_open,
           rnd_tally_stray);
  $display("ops sent: bad %0d, Pauli %0d, one-qubit %0d, two-qubit %0d, rotation %0d (%0d behind an X), measure %0d, reset %0d, low stamps %0d, inserted X seen %0d",
           rnd_tally_ops[OPCLASS_BAD], rnd_tally_ops[OPCLASS_PAULI],
           rnd_tally_ops[OPCLASS_CLIFFORD1], rnd_tally_ops[OPCLASS_CLIFFORD2],
           rnd_tally_ops[OPCLASS_ROTATION], rnd_tally_rotation_frame,
           rnd_tally_ops[OPCLASS_MEASURE], rnd_tally_ops[OPCLASS_RESET], rnd_tally_low,
           rnd_tally_inserted);
  $display("errors counted by the model: no stream %0d, perfect %0d, first %0d, bad op %0d, late %0d, stamp %0d, unpaired %0d, discards %0d",
           rnd_tally_err[0], rnd_tally_err[1], rnd_tally_err[2], rnd_tally_err[3],
           rnd_tally_err[4], rnd_tally_err[5], rnd_tally_err[6], rnd_tally_discards);
  $display("clears %0d, resets %0d, COUNTERS in traffic %0d, first-cycle transfers %0d",
           rnd_tally_clears, rnd_tally_resets, rnd_tally_counters, rnd_tally_first);
  $display("register reads checked in traffic %0d, idle checkpoints %0d", rnd_tally_reads,
           rnd_tally_checkpoints);
  $display("inputs presented and not taken: syndrome %0d, op %0d, raw %0d cycles; %0d cycles",
           syn_stall_cycles, op_stall_cycles, raw_stall_cycles, cycle);
  $display("checked: %0d X rows, %0d Z rows, %0d ops forwarded, %0d outcomes against the model",
           u_sb.rows_compared[0], u_sb.rows_compared[1], u_sb.forwards_compared,
           u_sb.outcomes_compared);
  $display("checked: %0d shots, %0d logical failures, %0d flips and %0d outcomes on the plant",
           plant.shots_checked, plant.logical_failures, plant.flips_compared,
           plant.outcomes_compared);

  // the run did what it is for
  check(plant.shots_checked >= rnd_shots / 4, "too few memory streams checked on the plant");
  check(plant.outcomes_compared > 0 && u_sb.outcomes_compared > 0, "no outcome compared");
  check(rnd_tally_clears > 0 || rnd_clear_permille == 0, "no clear");
  check(rnd_tally_resets > 0 || rnd_reset_permille == 0, "no reset");
  check(rnd_tally_first > 0, "no transfer in the first cycle after a clear or reset");
  check(rnd_tally_inserted > 0, "no X inserted ahead of a rotation");
  check(rnd_tally_err[ERR_NO_STREAM] > 0 && rnd_tally_err[ERR_FIRST] > 0 &&
        rnd_tally_err[ERR_BAD_OP] > 0 && rnd_tally_err[ERR_LATE] > 0 &&
        rnd_tally_err[ERR_STAMP] > 0, "an error case never occurred");
  check(syn_stall_cycles > 0 && op_stall_cycles > 0, "an input never saw backpressure");
  check(rnd_tally_reads > 0, "no register read checked in mid-traffic");
endtask

// THE TESTS
task automatic test_random_mix();
  /*verilator no_inline_task*/
  rnd_shots = D == 7 ? 36 : D == 5 ? 80 : 100;
  rnd_n_max = D == 7 ? 6 * D : 8 * D;
  rnd_bare_max = D == 7 ? 2 * D : 5 * D;
  rnd_ops_per_round = D == 7 ? 2 : 3;
  rnd_p_max = D == 7 ? 15000 : 30000;
  rnd_gap_ops = D == 7 ? 8 : 12;
  rnd_run();
endtask

task automatic test_random_clear();
  /*verilator no_inline_task*/
  rnd_shots = D == 5 ? 60 : 80;
  rnd_clear_permille = 25;
  rnd_reset_permille = 8;
  rnd_abandon_permille = 8;
  rnd_counters_percent = 40;
  rnd_checkpoint_every = 4;
  rnd_run();
endtask

task automatic test_random_ops();
  /*verilator no_inline_task*/
  rnd_shots = D == 5 ? 70 : 90;
  rnd_n_max = 4 * D;
  rnd_ops_per_round = D == 5 ? 3 : 4;
  rnd_op_percent = 60;
  rnd_gap_ops = 40;
  rnd_late_percent = 15;
  rnd_order_percent = 10;
  rnd_p_max = 10000;
  rnd_bare_percent = 8;
  rnd_run();
endtask
