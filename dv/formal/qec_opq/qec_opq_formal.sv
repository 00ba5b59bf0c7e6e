// Formal harness of the frame unit's op queue at four entries, with one tracked op.
module qec_opq_formal
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [ROUND_W-1:0] round_next,
    input logic               s_valid,
    input logic [   OP_W-1:0] s_data,
    input logic               fwd_advance,
    input logic               frm_advance,
    input logic               pick          // the op to track
);

  logic                     s_ready;
  logic                     err_bad_op;
  logic                     err_late;
  logic                     err_stamp;
  logic                     fwd_valid;
  op_t                      fwd_op;
  logic                     fwd_late;
  opclass_e                 fwd_class;
  logic                     frm_valid;
  logic     [  ROUND_W-1:0] frm_stamp;
  logic     [OP_CODE_W-1:0] frm_code;
  logic                     frm_late;
  opclass_e                 frm_class;
  logic     [       NQ-1:0] frm_select_a;
  logic     [       NQ-1:0] frm_select_b;
  logic                     frm_at_fwd;
  logic                     frm_ahead;
  logic                     intake_busy;
  logic     [    PTR_W-1:0] level;

  jrb_qec_frame_opq #(
      .DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .round_next  (round_next),
      .s_valid     (s_valid),
      .s_ready     (s_ready),
      .s_data      (s_data),
      .err_bad_op  (err_bad_op),
      .err_late    (err_late),
      .err_stamp   (err_stamp),
      .fwd_valid   (fwd_valid),
      .fwd_op      (fwd_op),
      .fwd_late    (fwd_late),
      .fwd_class   (fwd_class),
      .fwd_advance (fwd_advance),
      .frm_valid   (frm_valid),
      .frm_stamp   (frm_stamp),
      .frm_code    (frm_code),
      .frm_late    (frm_late),
      .frm_class   (frm_class),
      .frm_select_a(frm_select_a),
      .frm_select_b(frm_select_b),
      .frm_at_fwd  (frm_at_fwd),
      .frm_advance (frm_advance),
      .frm_ahead   (frm_ahead),
      .intake_busy (intake_busy),
      .level       (level)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // OP CLASSES, from the specification's table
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

  // REFERENCE AT THE HANDSHAKE
  // The effective stamp and lateness are worked out in the handshake cycle from the previous
  // queued op's effective stamp, which this harness keeps itself.
  op_t                    in_op;
  opclass_e               in_class;
  logic                   in_bad;
  logic                   in_reordered;
  logic                   in_late;
  logic                   accept;
  logic                   accept_good;
  logic                   prev_valid;
  logic     [ROUND_W-1:0] prev_stamp;
  op_t                    expect_op;

  assign accept = s_valid && s_ready;

  always_comb begin
    in_op = op_t'(s_data);
    in_class = class_of(in_op.code);
    in_bad = (in_class == OPCLASS_BAD) ||
        ((in_class == OPCLASS_CLIFFORD2) && (in_op.qubit_a == in_op.qubit_b));
    in_reordered = prev_valid && !round_before(prev_stamp, round_next) &&
        round_before(in_op.stamp, prev_stamp);
    expect_op = in_op;
    if (in_reordered) expect_op.stamp = prev_stamp;
    in_late = round_before(expect_op.stamp, round_next);
    accept_good = accept && !in_bad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_valid <= 1'b0;
      prev_stamp <= '0;
    end else if (accept_good) begin
      prev_valid <= 1'b1;
      prev_stamp <= expect_op.stamp;
    end
  end

  // COUNTS, from the end of the last reset or clear
  // An op accepted in one cycle is queued at the end of the next, unless that is a clear cycle.
  logic [  PTR_W-1:0] accepted;  // good ops accepted
  logic [  PTR_W-1:0] fwd_passed;
  logic [  PTR_W-1:0] frm_passed;
  logic               intake_any;  // an op, good or bad, accepted in the previous cycle
  logic               intake_good;
  op_t                intake_op;  // the op as received, for the induction only
  logic [ROUND_W-1:0] intake_round;
  logic [  PTR_W-1:0] written;  // good ops in the queue's storage
  logic [  PTR_W-1:0] freed;  // entries passed by both pointers
  logic [  PTR_W-1:0] held;
  logic               frm_one_ahead;  // frame pointer one entry past the forward pointer
  logic [        2:0] err_next;  // bad op, late, stamp
  logic [        2:0] err_expect;

  assign written = accepted - PTR_W'(intake_good);
  assign frm_one_ahead = frm_passed == fwd_passed + PTR_W'(1);
  assign freed = frm_one_ahead ? fwd_passed : frm_passed;
  assign held = written - freed;
  assign frm_ahead = frm_one_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accepted    <= '0;
      fwd_passed  <= '0;
      frm_passed  <= '0;
      intake_good <= 1'b0;
    end else begin
      accepted    <= accepted + PTR_W'(accept_good);
      fwd_passed  <= fwd_passed + PTR_W'(fwd_advance);
      frm_passed  <= frm_passed + PTR_W'(frm_advance);
      intake_good <= accept_good;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_any <= 1'b0;
      err_next   <= '0;
      err_expect <= '0;
    end else begin
      intake_any <= accept;
      intake_op <= in_op;
      intake_round <= round_next;
      err_next <= {
        accept && in_bad, accept && !in_bad && in_late, accept && !in_bad && in_reordered
      };
      err_expect <= err_next;
    end
  end

  // ENVIRONMENT
  // The frame unit advances a pointer only onto a queued op and never in a clear cycle. The
  // frame pointer passes the forward pointer by at most one entry, a rotation that it executed
  // while the forward pointer waited on it.
  always_comb begin
    if (rst_n) begin
      if (fwd_advance) assume (!clear && (written != fwd_passed));
      if (frm_advance) assume (!clear && (written != frm_passed) && !frm_one_ahead);
    end
  end

  // TRACKED OP
  // One good op, chosen by the solver, is recorded with its expected queue entry and the
  // number of good ops ahead of it at each pointer.
  typedef enum logic [1:0] {
    TRACK_IDLE   = 2'd0,
    TRACK_QUEUED = 2'd1,
    TRACK_DONE   = 2'd2
  } track_e;

  track_e               track;
  op_t                  track_op;
  logic                 track_late;
  opclass_e             track_class;
  logic     [PTR_W-1:0] track_index;  // good ops accepted before it
  logic                 track_in_intake;
  logic                 track_at_fwd;
  logic                 track_at_frm;

  logic                 track_fwd_passed;
  logic                 track_frm_passed;
  logic                 track_live;  // queued and not yet passed by both pointers

  assign track_fwd_passed = ((fwd_passed - track_index) != '0) &&
      ((fwd_passed - track_index) <= PTR_W'(DEPTH));
  assign track_frm_passed = ((frm_passed - track_index) != '0) &&
      ((frm_passed - track_index) <= PTR_W'(DEPTH));
  assign track_live = (track == TRACK_QUEUED) && !(track_fwd_passed && track_frm_passed);
  assign track_at_fwd = track_live && !track_in_intake && (fwd_passed == track_index);
  assign track_at_frm = track_live && !track_in_intake && (frm_passed == track_index);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      track <= TRACK_IDLE;
      track_in_intake <= 1'b0;
    end else begin
      track_in_intake <= 1'b0;
      if (track == TRACK_IDLE && accept_good && pick) begin
        track <= TRACK_QUEUED;
        track_op <= expect_op;
        track_late <= in_late;
        track_class <= in_class;
        track_index <= accepted;
        track_in_intake <= 1'b1;
      end else if (track == TRACK_QUEUED && !track_live) begin
        track <= TRACK_DONE;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // room, levels and errors
      p_ready : assert (s_ready == (!clear && ((held + PTR_W'(intake_any)) != PTR_W'(DEPTH))));
      p_level : assert (level == held + PTR_W'(intake_good));
      p_intake : assert (intake_busy == intake_any);
      p_errors : assert ({err_bad_op, err_late, err_stamp} == err_expect);

      // each pointer sees the queued ops, and no other
      p_fwd_valid : assert (fwd_valid == (written != fwd_passed));
      p_frm_valid : assert (frm_valid == (written != frm_passed));
      p_at_fwd : assert (frm_at_fwd == (frm_passed == fwd_passed));
      p_held : assert (held <= PTR_W'(DEPTH));

      // the tracked op reaches each pointer unchanged, in its turn
      p_fwd_op :
      assert (!track_at_fwd || ((fwd_op == track_op) && (fwd_late == track_late) &&
          (fwd_class == track_class)));
      p_frm_op :
      assert (!track_at_frm || ((frm_stamp == track_op.stamp) &&
          (frm_code == track_op.code) && (frm_late == track_late) && (frm_class == track_class) &&
          (frm_select_a == NQ'(1) << track_op.qubit_a) &&
          (frm_select_b == NQ'(1) << track_op.qubit_b)));
    end
  end

  // INDUCTION STRENGTHENING
  logic [IDX_W-1:0] track_slot;
  logic [ROUND_W-1:0] slot_stamp;
  logic [OP_W-ROUND_W-1:0] slot_fields;
  logic slot_late;
  opclass_e slot_class;
  logic [IDX_W-1:0] fwd_slot;
  logic [IDX_W-1:0] frm_slot;
  op_t fwd_stored;
  logic fwd_stored_late;
  opclass_e fwd_stored_class;
  op_t frm_stored;
  logic frm_stored_late;
  opclass_e frm_stored_class;

  always_comb begin
    track_slot = IDX_W'(dut.wr_ptr - written + track_index);
    fwd_slot = dut.fwd_ptr[IDX_W-1:0];
    frm_slot = dut.frm_ptr[IDX_W-1:0];
    slot_stamp = dut.mem_stamp[track_slot];
    slot_fields = dut.mem_body[track_slot].fields;
    slot_late = dut.mem_body[track_slot].late;
    slot_class = dut.mem_body[track_slot].opclass;
    fwd_stored = {dut.mem_body[fwd_slot].fields, dut.mem_stamp[fwd_slot]};
    fwd_stored_late = dut.mem_body[fwd_slot].late;
    fwd_stored_class = dut.mem_body[fwd_slot].opclass;
    frm_stored = {dut.mem_body[frm_slot].fields, dut.mem_stamp[frm_slot]};
    frm_stored_late = dut.mem_body[frm_slot].late;
    frm_stored_class = dut.mem_body[frm_slot].opclass;
  end

  always_comb begin
    if (rst_n) begin
      i_written : assert (dut.wr_ptr - dut.fwd_ptr == written - fwd_passed);
      i_pointers : assert (dut.fwd_ptr - dut.frm_ptr == fwd_passed - frm_passed);
      i_intake : assert (dut.in_valid == intake_any);
      i_intake_op :
      assert (!dut.in_valid || ((dut.in_op == intake_op) &&
          (dut.in_round == intake_round) &&
          (dut.in_late_own == round_before(
          intake_op.stamp, intake_round
      ))));
      i_intake_good : assert (!dut.in_valid || (intake_good == !dut.in_bad));
      i_prev :
      assert ((dut.in_valid && !dut.in_bad) || ((dut.prev_valid == prev_valid) &&
          (!prev_valid || (dut.prev_stamp == prev_stamp))));
      i_prev_intake :
      assert (!dut.in_valid || dut.in_bad || (prev_valid && (prev_stamp == dut.wdata.op.stamp)));
      i_err :
      assert (err_next == {dut.in_valid && dut.in_bad,
          dut.in_valid && !dut.in_bad && dut.in_late, dut.in_valid && !dut.in_bad && dut.in_reordered});
      i_fwd_passed : assert ((written - fwd_passed) <= held);
      i_frm_passed : assert (frm_one_ahead || ((fwd_passed - frm_passed) <= held));
      i_fwd_head :
      assert (!fwd_valid || ((dut.fwd_head.op == fwd_stored) &&
          (dut.fwd_head.late == fwd_stored_late) && (dut.fwd_head.opclass == fwd_stored_class)));
      i_frm_head :
      assert (!frm_valid || ((dut.frm_head.op == frm_stored) &&
          (dut.frm_head.late == frm_stored_late) && (dut.frm_head.opclass == frm_stored_class) &&
          (frm_select_a == NQ'(1) << dut.frm_head.op.qubit_a) &&
          (frm_select_b == NQ'(1) << dut.frm_head.op.qubit_b)));
    end
    if (rst_n && track_live && !track_in_intake) begin
      i_track_held : assert ((track_index - freed) < held);
      i_track_entry :
      assert ((slot_stamp == track_op.stamp) &&
          (slot_fields == track_op[OP_W-1:ROUND_W]) && (slot_late == track_late) &&
          (slot_class == track_class));
    end
    if (rst_n && track_in_intake) begin
      i_track_intake :
      assert ((track == TRACK_QUEUED) && dut.in_valid && intake_good &&
          (dut.wdata.op == track_op) && (dut.wdata.late == track_late) &&
          (dut.wdata.opclass == track_class) && (track_index == written));
    end
  end

endmodule
