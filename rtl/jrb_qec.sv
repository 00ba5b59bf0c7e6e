// Streaming surface-code syndrome decoder and Pauli frame unit with flat AXI ports.
module jrb_qec
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned D = 5,
    localparam int unsigned S = (D * D - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // SYNDROME ROUNDS
    input  logic                  s_axis_syn_tvalid,
    output logic                  s_axis_syn_tready,
    input  logic [       2*S-1:0] s_axis_syn_tdata,
    input  logic [SYN_USER_W-1:0] s_axis_syn_tuser,

    // OPS IN
    input  logic            s_axis_op_tvalid,
    output logic            s_axis_op_tready,
    input  logic [OP_W-1:0] s_axis_op_tdata,

    // OPS OUT
    output logic                 m_axis_op_tvalid,
    input  logic                 m_axis_op_tready,
    output logic [     OP_W-1:0] m_axis_op_tdata,
    output logic [OP_USER_W-1:0] m_axis_op_tuser,

    // RAW OUTCOMES
    input  logic             s_axis_meas_tvalid,
    output logic             s_axis_meas_tready,
    input  logic [RAW_W-1:0] s_axis_meas_tdata,

    // CORRECTED OUTCOMES
    output logic              m_axis_meas_tvalid,
    input  logic              m_axis_meas_tready,
    output logic [MEAS_W-1:0] m_axis_meas_tdata,

    output logic irq
);

  jrb_qec_layer_if #(.S(S)) layer_x_bus ();
  jrb_qec_layer_if #(.S(S)) layer_z_bus ();
  jrb_qec_corr_if #(.NDATA(D * D)) corr_x_bus ();
  jrb_qec_corr_if #(.NDATA(D * D)) corr_z_bus ();
  jrb_qec_flip_if flip_bus ();
  jrb_qec_ctl_if ctl_bus ();
  jrb_qec_dec_stat_if stat_x_bus ();
  jrb_qec_dec_stat_if stat_z_bus ();

  jrb_qec_host #(
      .D(D)
  ) u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .ctl           (ctl_bus.host),
      .stat_x        (stat_x_bus.host),
      .stat_z        (stat_z_bus.host)
  );

  jrb_qec_front #(
      .D(D)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_syn_tvalid(s_axis_syn_tvalid),
      .s_axis_syn_tready(s_axis_syn_tready),
      .s_axis_syn_tdata (s_axis_syn_tdata),
      .s_axis_syn_tuser (s_axis_syn_tuser),
      .layer_x          (layer_x_bus.front),
      .layer_z          (layer_z_bus.front),
      .ctl              (ctl_bus.front)
  );

  jrb_qec_dec #(
      .D   (D),
      .TYPE(TYPE_X)
  ) u_dec_x (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_bus.clear),
      .round_next(ctl_bus.round_next),
      .layer     (layer_x_bus.dec),
      .corr      (corr_x_bus.dec),
      .stat      (stat_x_bus.dec)
  );

  jrb_qec_dec #(
      .D   (D),
      .TYPE(TYPE_Z)
  ) u_dec_z (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_bus.clear),
      .round_next(ctl_bus.round_next),
      .layer     (layer_z_bus.dec),
      .corr      (corr_z_bus.dec),
      .stat      (stat_z_bus.dec)
  );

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
