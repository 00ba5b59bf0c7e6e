// Flat-port wrapper of the frame unit for the equivalence proof of a mutant.
module frame_flat
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D = 5,
    parameter bit TUSER_WITH_TVALID = 1'b0,  // TUSER is compared only with TVALID high
    localparam int unsigned NDATA = D * D
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 s_axis_op_tvalid,
    output logic                 s_axis_op_tready,
    input  logic [     OP_W-1:0] s_axis_op_tdata,
    output logic                 m_axis_op_tvalid,
    input  logic                 m_axis_op_tready,
    output logic [     OP_W-1:0] m_axis_op_tdata,
    output logic [OP_USER_W-1:0] m_axis_op_tuser,
    input  logic                 corr_x_valid,
    output logic                 corr_x_ready,
    input  logic [  ROUND_W-1:0] corr_x_round,
    input  logic [    NDATA-1:0] corr_x_bits,
    input  logic [  ROUND_W-1:0] corr_x_frontier,
    input  logic                 corr_z_valid,
    output logic                 corr_z_ready,
    input  logic [  ROUND_W-1:0] corr_z_round,
    input  logic [    NDATA-1:0] corr_z_bits,
    input  logic [  ROUND_W-1:0] corr_z_frontier,
    output logic                 flip_reserve,
    input  logic                 flip_room,
    output logic [  QUBIT_W-1:0] flip_qubit,
    output logic                 flip_basis,
    output logic                 flip_fill,
    output logic                 flip_flip,
    input  logic                 clear,
    input  logic [  ROUND_W-1:0] round_next,
    output logic                 err_bad_op,
    output logic                 err_late,
    output logic                 err_stamp,
    output logic [  LEVEL_W-1:0] opq_level,
    output logic [       NQ-1:0] frame_x,
    output logic [       NQ-1:0] frame_z
);

  jrb_qec_corr_if #(.NDATA(NDATA)) corr_x ();
  jrb_qec_corr_if #(.NDATA(NDATA)) corr_z ();
  jrb_qec_flip_if flip ();
  jrb_qec_ctl_if ctl ();
  logic [OP_USER_W-1:0] tuser;

  assign corr_x.valid    = corr_x_valid;
  assign corr_x.round    = corr_x_round;
  assign corr_x.bits     = corr_x_bits;
  assign corr_x.frontier = corr_x_frontier;
  assign corr_x_ready    = corr_x.ready;
  assign corr_z.valid    = corr_z_valid;
  assign corr_z.round    = corr_z_round;
  assign corr_z.bits     = corr_z_bits;
  assign corr_z.frontier = corr_z_frontier;
  assign corr_z_ready    = corr_z.ready;
  assign flip.room       = flip_room;
  assign flip_reserve    = flip.reserve;
  assign flip_qubit      = flip.qubit;
  assign flip_basis      = flip.basis;
  assign flip_fill       = flip.fill;
  assign flip_flip       = flip.flip;
  assign ctl.clear       = clear;
  assign ctl.round_next  = round_next;
  assign err_bad_op      = ctl.err_bad_op;
  assign err_late        = ctl.err_late;
  assign err_stamp       = ctl.err_stamp;
  assign opq_level       = ctl.opq_level;
  assign frame_x         = ctl.frame_x;
  assign frame_z         = ctl.frame_z;

  assign m_axis_op_tuser = (TUSER_WITH_TVALID && !m_axis_op_tvalid) ? '0 : tuser;

  jrb_qec_frame #(
      .D(D)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_op_tvalid(s_axis_op_tvalid),
      .s_axis_op_tready(s_axis_op_tready),
      .s_axis_op_tdata (s_axis_op_tdata),
      .m_axis_op_tvalid(m_axis_op_tvalid),
      .m_axis_op_tready(m_axis_op_tready),
      .m_axis_op_tdata (m_axis_op_tdata),
      .m_axis_op_tuser (tuser),
      .corr_x          (corr_x.frame),
      .corr_z          (corr_z.frame),
      .flip            (flip.frame),
      .ctl             (ctl.frame)
  );

endmodule
