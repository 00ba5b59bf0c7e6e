// Bound assertions of the Pauli frame unit.
module jrb_qec_frame_chk
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned DEPTH = OPQ_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // STREAMS
    input logic                 s_valid,
    input logic                 s_ready,
    input logic                 m_valid,
    input logic                 m_ready,
    input op_t                  m_data,
    input logic [OP_USER_W-1:0] m_user,

    // CORRECTIONS
    input logic               x_valid,
    input logic               x_ready,
    input logic [ROUND_W-1:0] x_round,
    input logic [ROUND_W-1:0] x_frontier,
    input logic               z_valid,
    input logic               z_ready,
    input logic [ROUND_W-1:0] z_round,
    input logic [ROUND_W-1:0] z_frontier,
    input logic               x_apply,
    input logic               x_held_valid,
    input logic [ROUND_W-1:0] x_held_round,
    input logic               z_apply,
    input logic               z_held_valid,
    input logic [ROUND_W-1:0] z_held_round,

    // FLIP SLOTS
    input logic flip_reserve,
    input logic flip_room,
    input logic flip_fill,

    // QUEUE
    input logic     [  PTR_W-1:0] level,
    input logic     [  PTR_W-1:0] wr_ptr,
    input logic     [  PTR_W-1:0] fwd_ptr,
    input logic     [  PTR_W-1:0] frm_ptr,
    input logic                   write,
    input op_t                    write_op,         // with its effective stamp
    input logic                   write_late,
    input opclass_e               write_class,
    input logic                   write_reordered,
    input logic     [ROUND_W-1:0] write_stamp,
    input logic                   prev_valid,
    input logic     [ROUND_W-1:0] prev_stamp,
    input logic     [ROUND_W-1:0] write_round,
    input logic                   intake_busy,

    // POINTERS
    input logic fwd_valid,
    input op_t fwd_op,
    input logic fwd_late,
    input opclass_e fwd_class,
    input logic fwd_advance,
    input logic load,
    input logic load_meas,
    input logic frm_valid,
    input logic frm_advance,
    input logic frm_late,
    input logic [ROUND_W-1:0] frm_stamp,
    input logic [OP_CODE_W-1:0] frm_code,
    input opclass_e frm_class,
    input logic frm_turn,  // the op at the frame pointer may execute when free
    input logic reach_x,  // both frontiers, as sampled, have reached its stamp
    input logic reach_z,
    input logic exec,
    input logic rot_executed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [PTR_W-1:0] tail;
  logic beat_shown;  // the beat on the port was already presented in the previous cycle
  logic new_beat;
  logic m_meas;
  logic [PTR_W-1:0] unfilled;  // slots reserved and not yet filled since reset or clear
  logic x_take;
  logic z_take;

  assign tail = rot_executed ? fwd_ptr : frm_ptr;
  assign new_beat = m_valid && !beat_shown;
  assign m_meas = qec_op_class(m_data.code) == OPCLASS_MEASURE;
  assign x_take = x_valid && x_ready;
  assign z_take = z_valid && z_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_shown <= 1'b0;
    else beat_shown <= m_valid && !m_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) unfilled <= '0;
    else unfilled <= unfilled + PTR_W'(flip_reserve) - PTR_W'(flip_fill);
  end

  // OP OUTPUT STREAM
  a_out_hold :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data) && $stable(m_user));
  a_out_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_valid);
  a_out_known :
  assert property (m_valid |-> qec_op_class(m_data.code) != OPCLASS_BAD);
  a_no_pauli_out :
  assert property (m_valid && !m_user[OP_USER_INSERTED] |-> qec_op_class(
      m_data.code
  ) != OPCLASS_PAULI);
  a_inserted_form :
  assert property (m_valid && m_user[OP_USER_INSERTED] |-> (m_data.code == OPC_X) &&
      (m_data.param == '0) && (m_data.pad_b == '0) && (m_data.qubit_b == '0) &&
      (m_data.pad_a == '0) && !m_user[OP_USER_LATE]);

  // OP INPUT STREAM
  a_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_ready);
  a_in_clear :
  assert property (clear |-> !s_ready);

  // QUEUE
  a_level_range :
  assert property (level <= PTR_W'(DEPTH));
  a_no_overflow :
  assert property (write |-> PTR_W'(wr_ptr - tail) < PTR_W'(DEPTH));
  a_fwd_behind_write :
  assert property (PTR_W'(wr_ptr - fwd_ptr) <= PTR_W'(DEPTH));
  a_frm_behind_fwd :
  assert property (!rot_executed |-> PTR_W'(fwd_ptr - frm_ptr) <= PTR_W'(DEPTH));
  a_frm_past_rotation :
  assert property (rot_executed |-> frm_ptr == PTR_W'(fwd_ptr + 1'b1));
  a_fwd_underflow :
  assert property (fwd_advance |-> fwd_valid);
  a_frm_underflow :
  assert property (frm_advance |-> frm_valid);
  a_stamp_order :
  assert property (write && prev_valid && !round_before(
      prev_stamp, write_round
  ) |-> !round_before(
      write_stamp, prev_stamp
  ));

  a_late_flag :
  assert property (write |-> write_late == round_before(write_stamp, write_round));

  // QUEUE ORDER
  // A copy of every op written, read at each pointer in turn.
  typedef struct packed {
    op_t      op;
    logic     late;
    opclass_e opclass;
  } copy_t;

  copy_t             copy         [DEPTH];
  logic  [PTR_W-1:0] copy_written;
  logic  [PTR_W-1:0] copy_fwd;
  logic  [PTR_W-1:0] copy_frm;
  copy_t             copy_at_fwd;
  copy_t             copy_at_frm;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      copy_written <= '0;
      copy_fwd     <= '0;
      copy_frm     <= '0;
    end else begin
      if (write)
        copy[copy_written[PTR_W-2:0]] <= '{op: write_op, late: write_late, opclass: write_class};
      copy_written <= copy_written + PTR_W'(write);
      copy_fwd     <= copy_fwd + PTR_W'(fwd_advance);
      copy_frm     <= copy_frm + PTR_W'(frm_advance);
    end
  end

  assign copy_at_fwd = copy[copy_fwd[PTR_W-2:0]];
  assign copy_at_frm = copy[copy_frm[PTR_W-2:0]];

  a_fwd_order :
  assert property (fwd_valid |-> (copy_fwd != copy_written) && (fwd_op == copy_at_fwd.op) &&
      (fwd_late == copy_at_fwd.late) && (fwd_class == copy_at_fwd.opclass));
  a_frm_order :
  assert property (frm_valid |-> (copy_frm != copy_written) &&
      (frm_stamp == copy_at_frm.op.stamp) && (frm_code == copy_at_frm.op.code) &&
      (frm_late == copy_at_frm.late) && (frm_class == copy_at_frm.opclass));

  // FORWARD ORDER
  // A measure is presented only with room, and reserves in its first cycle on the port.
  a_meas_room :
  assert property (load_meas |-> flip_room);
  a_reserve_first :
  assert property (flip_reserve == (new_beat && m_meas && !m_user[OP_USER_INSERTED]));
  a_fill_reserved :
  assert property (flip_fill |-> unfilled != '0);
  a_quiet_in_clear :
  assert property (clear |-> !load && !exec && !x_ready && !z_ready && !x_apply && !z_apply);

  // FRAME ORDER
  // A row counts as queued from the decoder's queue head until the frame applies it.
  a_exec_passed :
  assert property (exec |-> !rot_executed &&
      ((frm_ptr != fwd_ptr) || (frm_class == OPCLASS_ROTATION)));
  a_exec_frontier :
  assert property (exec && !frm_late |-> !round_before(
      x_frontier, frm_stamp
  ) && !round_before(
      z_frontier, frm_stamp
  ) && !(x_valid && round_before(
      x_round, frm_stamp
  )) && !(z_valid && round_before(
      z_round, frm_stamp
  )) && !(x_held_valid && round_before(
      x_held_round, frm_stamp
  )) && !(z_held_valid && round_before(
      z_held_round, frm_stamp
  )));
  a_x_row_order :
  assert property (x_apply |-> x_held_valid && (frm_valid ? round_before(
      x_held_round, frm_stamp
  ) : !intake_busy));
  a_z_row_order :
  assert property (z_apply |-> z_held_valid && (frm_valid ? round_before(
      z_held_round, frm_stamp
  ) : !intake_busy));
  a_x_row_due :
  assert property (x_held_valid && !clear && (frm_valid ? round_before(
      x_held_round, frm_stamp
  ) : !intake_busy) |-> x_apply);
  a_z_row_due :
  assert property (z_held_valid && !clear && (frm_valid ? round_before(
      z_held_round, frm_stamp
  ) : !intake_busy) |-> z_apply);
  a_x_row_kept :
  assert property (x_held_valid && !x_apply && !clear |=> x_held_valid && $stable(
      x_held_round
  ) && !$past(
      x_ready
  ));
  a_z_row_kept :
  assert property (z_held_valid && !z_apply && !clear |=> z_held_valid && $stable(
      z_held_round
  ) && !$past(
      z_ready
  ));
  a_one_step :
  assert property (!(exec && (x_apply || z_apply)));

  // No row of round r or later is applied while an op stamped r that is not late waits at the
  // frame pointer or behind it, the op in the intake stage included.
  logic x_passes_op;
  logic z_passes_op;

  always_comb begin
    x_passes_op = write && !write_late && !round_before(x_held_round, write_stamp);
    z_passes_op = write && !write_late && !round_before(z_held_round, write_stamp);
    for (int unsigned i = 0; i < DEPTH; i++) begin
      copy_t waiting;
      waiting = copy[(32'(copy_frm[PTR_W-2:0])+i)%DEPTH];
      if ((PTR_W'(i) < PTR_W'(copy_written - copy_frm)) && !waiting.late) begin
        if (!round_before(x_held_round, waiting.op.stamp)) x_passes_op = 1'b1;
        if (!round_before(z_held_round, waiting.op.stamp)) z_passes_op = 1'b1;
      end
    end
  end

  a_x_row_after_ops :
  assert property (x_apply |-> !x_passes_op);
  a_z_row_after_ops :
  assert property (z_apply |-> !z_passes_op);

  // DECODER CONTRACT
  // The frame order relies on rows of one type arriving in round order and on frontiers that
  // never move back.
  a_x_rows_rising :
  assert property (x_take |=> !x_valid || !round_before(x_round, $past(x_round)));
  a_z_rows_rising :
  assert property (z_take |=> !z_valid || !round_before(z_round, $past(z_round)));
  a_x_frontier_rising :
  assert property (##1 !round_before(x_frontier, $past(x_frontier)));
  a_z_frontier_rising :
  assert property (##1 !round_before(z_frontier, $past(z_frontier)));

  // COVER
  c_meas_no_room :
  cover property (fwd_valid && (fwd_class == OPCLASS_MEASURE) && !flip_room);
  cp_qec_insert_x :
  cover property (m_valid && m_ready && m_user[OP_USER_INSERTED]);
  cp_qec_opq_full :
  cover property (!clear && !s_ready);
  cp_qec_late_pauli :
  cover property (write && write_late && (write_class == OPCLASS_PAULI));
  cp_qec_late_clifford :
  cover property (write && write_late &&
      ((write_class == OPCLASS_CLIFFORD1) || (write_class == OPCLASS_CLIFFORD2)));
  cp_qec_late_rotation :
  cover property (write && write_late && (write_class == OPCLASS_ROTATION));
  cp_qec_late_measure :
  cover property (write && write_late && (write_class == OPCLASS_MEASURE));
  cp_qec_late_reset :
  cover property (write && write_late && (write_class == OPCLASS_RESET));
  cp_qec_stamp_order :
  cover property (write && write_reordered);
  cp_qec_frontiers_hold :
  cover property (!clear && frm_turn && (frm_class == OPCLASS_MEASURE) && !frm_late &&
      !reach_x && !reach_z);
  c_row_before_op :
  cover property (x_apply && frm_valid);
  c_late_exec :
  cover property (exec && frm_late);
  c_clear_beat_kept :
  cover property (clear && m_valid && !m_ready);

endmodule
