// Formal harness of the frame order: the frame unit at D = 3 with four op entries and two decoders.
module qec_frame_formal
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned D     = 3,
    parameter  int unsigned SLOTS = 4,
    localparam int unsigned NDATA = D * D,
    localparam int unsigned PTR_W = $clog2(SLOTS) + 1,
    localparam int unsigned ROWS  = 2,                  // rows a decoder model holds
    localparam int unsigned LIMIT = 30                  // every round stays below 2^LIMIT
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [ROUND_W-1:0] round_next,

    // ops
    input logic            s_valid,
    input logic [OP_W-1:0] s_data,
    input logic            m_ready,
    input logic            flip_room,

    // decoders, X at 0 and Z at 1
    input logic [NTYPE-1:0]              push,
    input logic [NTYPE-1:0][ROUND_W-1:0] push_round,
    input logic [NTYPE-1:0][  NDATA-1:0] push_bits,
    input logic [NTYPE-1:0][ROUND_W-1:0] frontier_step, // added to the frontier

    input logic pick_op,   // the op to track
    input logic pick_row,  // the row to track
    input logic pick_type  // and its type
);

  // FRAME UNIT
  logic                 s_ready;
  logic                 m_valid;
  logic [     OP_W-1:0] m_data;
  logic [OP_USER_W-1:0] m_user;

  jrb_qec_corr_if #(.NDATA(NDATA)) corr_x ();
  jrb_qec_corr_if #(.NDATA(NDATA)) corr_z ();
  jrb_qec_flip_if flip ();
  jrb_qec_ctl_if ctl ();

  assign ctl.clear = clear;
  assign ctl.round_next = round_next;
  assign flip.room = flip_room;

  jrb_qec_frame #(
      .D        (D),
      .OPQ_SLOTS(SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_op_tvalid(s_valid),
      .s_axis_op_tready(s_ready),
      .s_axis_op_tdata (s_data),
      .m_axis_op_tvalid(m_valid),
      .m_axis_op_tready(m_ready),
      .m_axis_op_tdata (m_data),
      .m_axis_op_tuser (m_user),
      .corr_x          (corr_x.frame),
      .corr_z          (corr_z.frame),
      .flip            (flip.frame),
      .ctl             (ctl.frame)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  localparam logic [ROUND_W-1:0] TOP = ROUND_W'(1) << LIMIT;

  // ROUND COUNTER
  // Rounds stay below 2^LIMIT, so serial order is plain order, and the counter moves by at most
  // one a cycle and only forward while reset is high.
  logic               was_running;
  logic [ROUND_W-1:0] round_last;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    round_last  <= round_next;
  end

  always_comb begin
    assume (round_next < ROUND_W'(1) << LIMIT);
    if (rst_n && was_running) begin
      assume ((round_next == round_last) || (round_next == round_last + 1'b1));
    end
  end

  // DECODER MODELS
  // Each decoder offers its rows in rising round order, each row below its frontier, and pushes
  // a row only at or above the frontier, which never moves back. A clear empties the queue and
  // moves the frontier to the round counter.
  logic [NTYPE-1:0][   ROWS-1:0][ROUND_W-1:0] row_round;
  logic [NTYPE-1:0][   ROWS-1:0][  NDATA-1:0] row_bits;
  logic [NTYPE-1:0][   ROWS-1:0]              row_tracked;
  logic [NTYPE-1:0][        1:0]              row_count;
  logic [NTYPE-1:0][ROUND_W-1:0]              frontier;
  logic [NTYPE-1:0][ROUND_W-1:0]              frontier_next;
  logic [NTYPE-1:0]                           take;
  logic [NTYPE-1:0]                           pushed_any;  // a row was pushed since reset or clear
  logic [NTYPE-1:0][ROUND_W-1:0]              pushed_last;
  logic [NTYPE-1:0]                           corr_ready;
  logic                                       row_pick;  // the push that is tracked
  logic                                       row_pick_type;

  assign corr_x.valid = row_count[TYPE_X] != '0;
  assign corr_x.round = row_round[TYPE_X][0];
  assign corr_x.bits = row_bits[TYPE_X][0];
  assign corr_x.frontier = frontier[TYPE_X];
  assign corr_z.valid = row_count[TYPE_Z] != '0;
  assign corr_z.round = row_round[TYPE_Z][0];
  assign corr_z.bits = row_bits[TYPE_Z][0];
  assign corr_z.frontier = frontier[TYPE_Z];
  assign corr_ready = {corr_z.ready, corr_x.ready};

  for (genvar t = 0; t < NTYPE; t++) begin : g_dec
    assign take[t] = (row_count[t] != '0) && corr_ready[t];
    assign frontier_next[t] = frontier[t] + frontier_step[t];

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        row_count[t]   <= '0;
        frontier[t]    <= round_next;
        pushed_any[t]  <= 1'b0;
        pushed_last[t] <= '0;
      end else begin
        logic [1:0] left;
        left = row_count[t] - 2'(take[t]);
        if (take[t]) begin
          row_round[t][0]   <= row_round[t][1];
          row_bits[t][0]    <= row_bits[t][1];
          row_tracked[t][0] <= row_tracked[t][1];
        end
        if (push[t]) begin
          row_round[t][left[0]]   <= push_round[t];
          row_bits[t][left[0]]    <= push_bits[t];
          row_tracked[t][left[0]] <= row_pick && (row_pick_type == t[0]);
          pushed_any[t]           <= 1'b1;
          pushed_last[t]          <= push_round[t];
        end
        row_count[t] <= left + 2'(push[t]);
        frontier[t]  <= frontier_next[t];
      end
    end

    always_comb begin
      assume (frontier_step[t] < ROUND_W'(4));
      if (rst_n) begin
        assume (frontier[t] <= round_next);
        assume (frontier_next[t] < ROUND_W'(1) << LIMIT);
        if (push[t]) begin
          assume ((row_count[t] < 2'(ROWS)) || take[t]);
          assume (!clear);
          assume (push_round[t] >= frontier[t]);
          assume (!pushed_any[t] || (push_round[t] > pushed_last[t]));
          assume (frontier_next[t] > push_round[t]);
        end
      end
    end
  end

  // OP REFERENCE
  // Class, effective stamp and lateness of each op at its handshake, from the specification.
  function automatic opclass_e class_of(input logic [OP_CODE_W-1:0] code);
    opclass_e opclass;
    opclass = OPCLASS_BAD;
    if (code >= 8'h01 && code <= 8'h03) opclass = OPCLASS_PAULI;
    if (code >= 8'h04 && code <= 8'h08) opclass = OPCLASS_CLIFFORD1;
    if (code >= 8'h09 && code <= 8'h0B) opclass = OPCLASS_CLIFFORD2;
    if (code >= 8'h0C && code <= 8'h0E) opclass = OPCLASS_ROTATION;
    if (code == 8'h0F || code == 8'h10) opclass = OPCLASS_MEASURE;
    if (code == 8'h11) opclass = OPCLASS_RESET;
    return opclass;
  endfunction

  op_t                    in_op;
  opclass_e               in_class;
  logic                   in_bad;
  logic                   in_late;
  logic     [ROUND_W-1:0] in_stamp;
  logic                   accept_good;
  logic                   prev_valid;
  logic     [ROUND_W-1:0] prev_stamp;

  always_comb begin
    in_op = op_t'(s_data);
    in_class = class_of(in_op.code);
    in_bad = (in_class == OPCLASS_BAD) ||
        ((in_class == OPCLASS_CLIFFORD2) && (in_op.qubit_a == in_op.qubit_b));
    in_stamp = in_op.stamp;
    if (prev_valid && !round_before(
            prev_stamp, round_next
        ) && round_before(
            in_op.stamp, prev_stamp
        ))
      in_stamp = prev_stamp;
    in_late = round_before(in_stamp, round_next);
    accept_good = s_valid && s_ready && !in_bad;
  end

  always_comb begin
    assume (in_op.stamp < ROUND_W'(1) << LIMIT);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_valid <= 1'b0;
      prev_stamp <= '0;
    end else if (accept_good) begin
      prev_valid <= 1'b1;
      prev_stamp <= in_stamp;
    end
  end

  // TRACKED OP
  // One good op is recorded with its effective stamp, lateness and place among the good ops of
  // its clear interval. It executes when the frame pointer has executed every op before it.
  logic [  PTR_W-1:0] accepted;
  logic [  PTR_W-1:0] executed;
  logic               op_tracked;  // accepted and not yet executed
  logic               op_done;  // executed
  logic [ROUND_W-1:0] op_stamp;
  logic               op_late;
  logic [  PTR_W-1:0] op_index;
  logic               op_exec;

  assign op_exec = op_tracked && dut.exec && (executed == op_index);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accepted   <= '0;
      executed   <= '0;
      op_tracked <= 1'b0;
      op_done    <= 1'b0;
    end else begin
      accepted <= accepted + PTR_W'(accept_good);
      executed <= executed + PTR_W'(dut.exec);
      if (!op_tracked && !op_done && accept_good && pick_op) begin
        op_tracked <= 1'b1;
        op_stamp   <= in_stamp;
        op_late    <= in_late;
        op_index   <= accepted;
      end
      if (op_exec) begin
        op_tracked <= 1'b0;
        op_done    <= 1'b1;
      end
    end
  end

  // TRACKED ROW
  // One pushed row, of either type, is followed from its push until the frame applies it.
  logic               row_in_queue;
  logic               row_held;  // in the frame's row register
  logic               row_done;  // applied
  logic               row_type;
  logic [ROUND_W-1:0] row_at;  // its round
  logic [  NDATA-1:0] row_flips;
  logic               row_apply;
  logic               row_taken;
  logic [  NTYPE-1:0] apply;

  assign apply = {dut.apply_z, dut.apply_x};
  assign row_pick = pick_row && !row_in_queue && !row_held && !row_done && push[row_pick_type];
  assign row_taken = row_in_queue && take[row_type] && row_tracked[row_type][0];
  assign row_apply = row_held && apply[row_type];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_in_queue <= 1'b0;
      row_held     <= 1'b0;
      row_done     <= 1'b0;
    end else begin
      if (row_pick) begin
        row_in_queue <= 1'b1;
        row_type     <= row_pick_type;
        row_at       <= push_round[row_pick_type];
        row_flips    <= push_bits[row_pick_type];
      end
      if (row_taken) begin
        row_in_queue <= 1'b0;
        row_held     <= 1'b1;
      end
      if (row_apply) begin
        row_held <= 1'b0;
        row_done <= 1'b1;
      end
    end
  end

  assign row_pick_type = pick_type;

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // no row of round r or later before an op stamped r that is not late
      p_row_after_op : assert (!(row_apply && op_tracked && !op_late && (row_at >= op_stamp)));

      // no op stamped r before every row below r, queued or still to come
      p_op_after_row :
      assert (!(op_exec && !op_late && (row_in_queue || row_held) && (row_at < op_stamp)));
      p_op_after_frontier :
      assert (!(op_exec && !op_late && ((frontier[TYPE_X] < op_stamp) ||
          (frontier[TYPE_Z] < op_stamp))));
    end
  end

  // INDUCTION STRENGTHENING
  // op queue, as in the op queue proof
  logic [  PTR_W-1:0] forwarded;
  logic               intake_any;
  logic               intake_good;
  op_t                intake_op;
  logic [ROUND_W-1:0] intake_round;
  logic [  PTR_W-1:0] written;
  logic               frm_one_ahead;
  logic [  PTR_W-1:0] held;

  assign written = accepted - PTR_W'(intake_good);
  assign frm_one_ahead = executed == forwarded + PTR_W'(1);
  assign held = written - (frm_one_ahead ? forwarded : executed);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      forwarded   <= '0;
      intake_good <= 1'b0;
    end else begin
      forwarded   <= forwarded + PTR_W'(dut.fwd_advance);
      intake_good <= accept_good;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) intake_any <= 1'b0;
    else intake_any <= s_valid && s_ready;
    intake_op    <= in_op;
    intake_round <= round_next;
  end

  localparam int unsigned IDX_W = $clog2(SLOTS);

  logic     [  IDX_W-1:0] frm_slot;
  logic     [  IDX_W-1:0] fwd_slot;
  logic     [  IDX_W-1:0] op_slot;
  logic     [ROUND_W-1:0] stamp_at                                                        [SLOTS];
  logic                   late_at                                                         [SLOTS];
  opclass_e               class_at                                                        [SLOTS];
  logic     [  SLOTS-1:0] passed;  // forwarded entries the frame pointer has not executed
  logic     [  SLOTS-1:0] waiting;  // entries the frame pointer has not executed
  logic     [  SLOTS-1:0] ahead;  // waiting entries ahead of the tracked op
  logic                   op_in_intake;
  logic     [  PTR_W-1:0] op_ahead;

  assign op_in_intake = op_tracked && (op_index == written) && intake_good;
  assign op_ahead = op_index - executed;

  always_comb begin
    frm_slot = dut.u_opq.frm_ptr[IDX_W-1:0];
    fwd_slot = dut.u_opq.fwd_ptr[IDX_W-1:0];
    op_slot  = IDX_W'(dut.u_opq.frm_ptr + op_ahead);
    for (int unsigned i = 0; i < SLOTS; i++) begin
      logic [IDX_W-1:0] offset;  // from the frame pointer
      offset = IDX_W'(i) - frm_slot;
      stamp_at[i] = dut.u_opq.mem_stamp[i];
      late_at[i] = dut.u_opq.mem_body[i].late;
      class_at[i] = dut.u_opq.mem_body[i].opclass;
      passed[i] = !frm_one_ahead && (PTR_W'(offset) < (forwarded - executed));
      waiting[i] = PTR_W'(offset) < (written - executed);
      ahead[i] = PTR_W'(offset) < op_ahead;
    end
  end

  always_comb begin
    if (rst_n) begin
      i_written : assert (dut.u_opq.wr_ptr - dut.u_opq.fwd_ptr == written - forwarded);
      i_pointers : assert (dut.u_opq.fwd_ptr - dut.u_opq.frm_ptr == forwarded - executed);
      i_limit_stamps :
      assert ((!prev_valid || (prev_stamp < TOP)) &&
          (!dut.u_opq.prev_valid || (dut.u_opq.prev_stamp < TOP)) &&
          (!intake_any || ((intake_op.stamp < TOP) && (intake_round < TOP))) &&
          (!(op_tracked || op_done) || (op_stamp < TOP)) &&
          (!(row_in_queue || row_held || row_done) || (row_at < TOP)) &&
          (dut.frontier_x_q < TOP) && (dut.frontier_z_q < TOP));
      i_rotation : assert (dut.rot_executed == frm_one_ahead);
      i_rotation_head :
      assert (!dut.rot_executed || ((written != forwarded) &&
          (dut.u_opq.fwd_head.opclass == OPCLASS_ROTATION)));
      i_rotation_state : assert (dut.rot_executed || (!dut.rot_x && !dut.x_sent));
      i_held : assert (held <= PTR_W'(SLOTS));
      i_fwd_passed : assert ((written - forwarded) <= held);
      i_frm_passed : assert (frm_one_ahead || ((forwarded - executed) <= held));
      i_intake : assert (dut.u_opq.in_valid == intake_any);
      i_intake_op :
      assert (!intake_any || ((dut.u_opq.in_op == intake_op) &&
          (dut.u_opq.in_round == intake_round) &&
          (dut.u_opq.in_late_own == round_before(
          intake_op.stamp, intake_round
      ))));
      i_intake_good : assert (!intake_any || (intake_good == !dut.u_opq.in_bad));
      i_prev :
      assert ((intake_any && intake_good) || ((dut.u_opq.prev_valid == prev_valid) &&
          (!prev_valid || (dut.u_opq.prev_stamp == prev_stamp))));
      i_prev_intake :
      assert (!intake_any || !intake_good || (prev_valid &&
          (prev_stamp == dut.u_opq.wdata.op.stamp)));
      i_fwd_head :
      assert ((written == forwarded) ||
          ((dut.u_opq.fwd_head.op.stamp == stamp_at[fwd_slot]) &&
          (dut.u_opq.fwd_head.op[OP_W-1:ROUND_W] == dut.u_opq.mem_body[fwd_slot].fields) &&
          (dut.u_opq.fwd_head.late == late_at[fwd_slot]) &&
          (dut.u_opq.fwd_head.opclass == dut.u_opq.mem_body[fwd_slot].opclass)));
      i_frm_head :
      assert ((written == executed) ||
          ((dut.u_opq.frm_head.op.stamp == stamp_at[frm_slot]) &&
          (dut.u_opq.frm_head.op[OP_W-1:ROUND_W] == dut.u_opq.mem_body[frm_slot].fields) &&
          (dut.u_opq.frm_head.late == late_at[frm_slot]) &&
          (dut.u_opq.frm_head.opclass == dut.u_opq.mem_body[frm_slot].opclass) &&
          (dut.u_opq.frm_select_a == NQ'(1) << dut.u_opq.frm_head.op.qubit_a) &&
          (dut.u_opq.frm_select_b == NQ'(1) << dut.u_opq.frm_head.op.qubit_b)));
    end

    // the tracked op in the queue, and every op ahead of it not after its stamp
    if (rst_n && op_tracked) begin
      i_op_ahead : assert (op_ahead < PTR_W'(written - executed) || op_in_intake);
    end
    if (rst_n && op_tracked && !op_in_intake) begin
      i_op_entry : assert ((stamp_at[op_slot] == op_stamp) && (late_at[op_slot] == op_late));
    end
    if (rst_n && op_in_intake) begin
      i_op_intake :
      assert ((dut.u_opq.wdata.op.stamp == op_stamp) && (dut.u_opq.wdata.late == op_late));
    end
  end

  // decoder models and the frame's row registers
  logic [NTYPE-1:0]              held_valid;
  logic [NTYPE-1:0][ROUND_W-1:0] held_round;
  logic [NTYPE-1:0][ROUND_W-1:0] frontier_last;  // the frontier a cycle earlier

  assign held_valid = {dut.held_z_valid, dut.held_x_valid};
  assign held_round = {dut.held_z_round, dut.held_x_round};

  always_ff @(posedge clk) begin
    if (!rst_n) frontier_last <= '0;
    else frontier_last <= frontier;
  end

  always_comb begin
    if (rst_n) begin
      i_frontier_x : assert (dut.frontier_x_q == frontier_last[TYPE_X]);
      i_frontier_z : assert (dut.frontier_z_q == frontier_last[TYPE_Z]);
    end

    // the tracked row
    if (rst_n && row_in_queue) begin
      i_row_queued :
      assert ((row_count[row_type] != '0) && (row_tracked[row_type][0] ||
          ((row_count[row_type] == 2'd2) && row_tracked[row_type][1])));
      i_row_entry :
      assert (row_tracked[row_type][0] ? ((row_round[row_type][0] == row_at) &&
          (row_bits[row_type][0] == row_flips)) : ((row_round[row_type][1] == row_at) &&
          (row_bits[row_type][1] == row_flips)));
      i_row_after_held : assert (!held_valid[row_type] || (row_at > held_round[row_type]));
      i_row_after_frontier : assert (held_valid[row_type] || (row_at >= frontier_last[row_type]));
    end
    if (rst_n && row_in_queue) begin
      i_row_single :
      assert (!(row_tracked[row_type][0] && row_tracked[row_type][1] &&
          (row_count[row_type] == 2'd2)) && !(row_count[!row_type] != '0 &&
          row_tracked[!row_type][0]) && !(row_count[!row_type] == 2'd2 && row_tracked[!row_type][1]));
    end
    if (rst_n && row_held) begin
      i_row_held : assert (held_valid[row_type] && (held_round[row_type] == row_at));
    end
    if (rst_n) begin
      i_row_states : assert (2'(row_in_queue) + 2'(row_held) + 2'(row_done) <= 2'd1);
      i_op_states : assert (!(op_tracked && op_done));
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_entry
    always_comb begin
      // every waiting op is before the round counter or not after the previous stamp
      if (rst_n) begin
        i_limit_entry : assert (!waiting[i] || (stamp_at[i] < TOP));
        i_passed_not_rotation : assert (!passed[i] || (class_at[i] != OPCLASS_ROTATION));
        i_stamps_bounded :
        assert (!waiting[i] || (stamp_at[i] < round_next) ||
            (prev_valid && (stamp_at[i] <= prev_stamp)));
      end

      // no op ahead of the tracked op is after its stamp
      if (rst_n && op_tracked && !op_late) begin
        i_ahead_before : assert (!(ahead[i] && waiting[i]) || (stamp_at[i] <= op_stamp));
      end
    end
  end

  for (genvar t = 0; t < NTYPE; t++) begin : g_type
    always_comb begin
      if (rst_n) begin
        i_frontier_rising : assert (frontier_last[t] <= frontier[t]);
        i_frontier_limit :
        assert ((frontier[t] < TOP) && (frontier_last[t] < TOP) &&
            (!held_valid[t] || (held_round[t] < TOP)) && (pushed_last[t] < TOP) &&
            ((row_count[t] == '0) || (row_round[t][0] < TOP)) &&
            ((row_count[t] < 2'd2) || (row_round[t][1] < TOP)));
        i_count : assert (row_count[t] <= 2'(ROWS));
        i_rows_rising : assert ((row_count[t] < 2'd2) || (row_round[t][0] < row_round[t][1]));
        i_last_pushed :
        assert ((row_count[t] == '0) || (pushed_any[t] &&
            (row_round[t][row_count[t][0]^1'b1] == pushed_last[t])));
        i_pushed_frontier : assert (!pushed_any[t] || (pushed_last[t] < frontier[t]));
        i_held_frontier : assert (!held_valid[t] || (held_round[t] < frontier[t]));
        i_held_first :
        assert (!held_valid[t] || (row_count[t] == '0) || (held_round[t] < row_round[t][0]));
        i_held_pushed :
        assert (!held_valid[t] || (pushed_any[t] && (held_round[t] <= pushed_last[t])));
      end
      if (rst_n && !(row_in_queue && (row_type == t[0]))) begin
        i_row_untracked :
        assert ((!row_tracked[t][0] || (row_count[t] == '0)) &&
            (!row_tracked[t][1] || (row_count[t] < 2'd2)));
      end
    end
  end

endmodule
