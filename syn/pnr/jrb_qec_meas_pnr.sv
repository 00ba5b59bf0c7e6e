// Measurement pairing unit with its interface ports brought out flat for layout.
module jrb_qec_meas_pnr
  import jrb_qec_pkg::*;
#(
    localparam int unsigned D = 5
) (
    input logic clk,
    input logic rst_n,

    // RAW OUTCOMES
    input  logic             s_axis_meas_tvalid,
    output logic             s_axis_meas_tready,
    input  logic [RAW_W-1:0] s_axis_meas_tdata,

    // CORRECTED OUTCOMES
    output logic              m_axis_meas_tvalid,
    input  logic              m_axis_meas_tready,
    output logic [MEAS_W-1:0] m_axis_meas_tdata,

    // FLIP SLOTS
    input  logic               flip_reserve,
    output logic               flip_room,
    input  logic [QUBIT_W-1:0] flip_qubit,
    input  logic               flip_basis,
    input  logic               flip_fill,
    input  logic               flip_flip,

    // CONTROL
    input  logic               ctl_clear,
    output logic               ctl_err_unpaired,
    output logic               ctl_discard,
    output logic [LEVEL_W-1:0] ctl_flipq_level,
    output logic [LEVEL_W-1:0] ctl_outq_level
);

  jrb_qec_flip_if flip_bus ();
  jrb_qec_ctl_if ctl_bus ();

  // FLIP SLOTS
  assign flip_bus.reserve = flip_reserve;
  assign flip_room = flip_bus.room;
  assign flip_bus.qubit = flip_qubit;
  assign flip_bus.basis = flip_basis;
  assign flip_bus.fill = flip_fill;
  assign flip_bus.flip = flip_flip;

  // CONTROL
  assign ctl_bus.clear = ctl_clear;
  assign ctl_err_unpaired = ctl_bus.err_unpaired;
  assign ctl_discard = ctl_bus.discard;
  assign ctl_flipq_level = ctl_bus.flipq_level;
  assign ctl_outq_level = ctl_bus.outq_level;

  jrb_qec_meas #(
      .D(D)
  ) u_meas (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_meas_tvalid(s_axis_meas_tvalid),
      .s_axis_meas_tready(s_axis_meas_tready),
      .s_axis_meas_tdata (s_axis_meas_tdata),
      .m_axis_meas_tvalid(m_axis_meas_tvalid),
      .m_axis_meas_tready(m_axis_meas_tready),
      .m_axis_meas_tdata (m_axis_meas_tdata),
      .flip              (flip_bus.meas),
      .ctl               (ctl_bus.meas)
  );

endmodule
