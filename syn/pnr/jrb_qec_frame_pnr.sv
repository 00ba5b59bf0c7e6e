// Pauli frame unit with its op queue and its interface ports brought out flat for layout.
module jrb_qec_frame_pnr
  import jrb_qec_pkg::*;
#(
    localparam int unsigned D = 5,
    localparam int unsigned NDATA = D * D
) (
    input logic clk,
    input logic rst_n,

    // OPS IN
    input  logic            s_axis_op_tvalid,
    output logic            s_axis_op_tready,
    input  logic [OP_W-1:0] s_axis_op_tdata,

    // OPS OUT
    output logic                 m_axis_op_tvalid,
    input  logic                 m_axis_op_tready,
    output logic [     OP_W-1:0] m_axis_op_tdata,
    output logic [OP_USER_W-1:0] m_axis_op_tuser,

    // X DECODER ROWS
    input  logic               corr_x_valid,
    output logic               corr_x_ready,
    input  logic [ROUND_W-1:0] corr_x_round,
    input  logic [  NDATA-1:0] corr_x_bits,
    input  logic [ROUND_W-1:0] corr_x_frontier,

    // Z DECODER ROWS
    input  logic               corr_z_valid,
    output logic               corr_z_ready,
    input  logic [ROUND_W-1:0] corr_z_round,
    input  logic [  NDATA-1:0] corr_z_bits,
    input  logic [ROUND_W-1:0] corr_z_frontier,

    // FLIP SLOTS
    output logic               flip_reserve,
    input  logic               flip_room,
    output logic [QUBIT_W-1:0] flip_qubit,
    output logic               flip_basis,
    output logic               flip_fill,
    output logic               flip_flip,

    // CONTROL
    input  logic               ctl_clear,
    input  logic [ROUND_W-1:0] ctl_round_next,
    output logic               ctl_err_bad_op,
    output logic               ctl_err_late,
    output logic               ctl_err_stamp,
    output logic [LEVEL_W-1:0] ctl_opq_level,
    output logic [     NQ-1:0] ctl_frame_x,
    output logic [     NQ-1:0] ctl_frame_z
);

  jrb_qec_corr_if #(.NDATA(NDATA)) corr_x_bus ();
  jrb_qec_corr_if #(.NDATA(NDATA)) corr_z_bus ();
  jrb_qec_flip_if flip_bus ();
  jrb_qec_ctl_if ctl_bus ();

  // X DECODER ROWS
  assign corr_x_bus.valid = corr_x_valid;
  assign corr_x_ready = corr_x_bus.ready;
  assign corr_x_bus.round = corr_x_round;
  assign corr_x_bus.bits = corr_x_bits;
  assign corr_x_bus.frontier = corr_x_frontier;

  // Z DECODER ROWS
  assign corr_z_bus.valid = corr_z_valid;
  assign corr_z_ready = corr_z_bus.ready;
  assign corr_z_bus.round = corr_z_round;
  assign corr_z_bus.bits = corr_z_bits;
  assign corr_z_bus.frontier = corr_z_frontier;

  // FLIP SLOTS
  assign flip_reserve = flip_bus.reserve;
  assign flip_bus.room = flip_room;
  assign flip_qubit = flip_bus.qubit;
  assign flip_basis = flip_bus.basis;
  assign flip_fill = flip_bus.fill;
  assign flip_flip = flip_bus.flip;

  // CONTROL
  assign ctl_bus.clear = ctl_clear;
  assign ctl_bus.round_next = ctl_round_next;
  assign ctl_err_bad_op = ctl_bus.err_bad_op;
  assign ctl_err_late = ctl_bus.err_late;
  assign ctl_err_stamp = ctl_bus.err_stamp;
  assign ctl_opq_level = ctl_bus.opq_level;
  assign ctl_frame_x = ctl_bus.frame_x;
  assign ctl_frame_z = ctl_bus.frame_z;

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
      .m_axis_op_tuser (m_axis_op_tuser),
      .corr_x          (corr_x_bus.frame),
      .corr_z          (corr_z_bus.frame),
      .flip            (flip_bus.frame),
      .ctl             (ctl_bus.frame)
  );

endmodule
