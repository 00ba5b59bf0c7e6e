// Decoder block register unit with its interface ports brought out flat for layout.
module jrb_qec_host_pnr
  import jrb_qec_pkg::*;
#(
    localparam int unsigned D = 5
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

    output logic irq,

    // CONTROL
    output logic                     ctl_clear,
    output logic [        NTYPE-1:0] ctl_random_first,
    input  logic                     ctl_round_accepted,
    input  logic [      ROUND_W-1:0] ctl_round_next,
    input  logic                     ctl_stream_open,
    input  logic                     ctl_stream_close,
    input  logic [      ROUND_W-1:0] ctl_close_round,
    input  logic [        NTYPE-1:0] ctl_stall,
    input  logic [DEFECTS_ADD_W-1:0] ctl_defects_add_x,
    input  logic [DEFECTS_ADD_W-1:0] ctl_defects_add_z,
    input  logic                     ctl_err_no_stream,
    input  logic                     ctl_err_perfect,
    input  logic                     ctl_err_first,
    input  logic                     ctl_err_bad_op,
    input  logic                     ctl_err_late,
    input  logic                     ctl_err_stamp,
    input  logic [      LEVEL_W-1:0] ctl_opq_level,
    input  logic [           NQ-1:0] ctl_frame_x,
    input  logic [           NQ-1:0] ctl_frame_z,
    input  logic                     ctl_err_unpaired,
    input  logic                     ctl_discard,
    input  logic [      LEVEL_W-1:0] ctl_flipq_level,
    input  logic [      LEVEL_W-1:0] ctl_outq_level,

    // X DECODER
    input logic                    stat_x_window_done,
    input logic [     WTIME_W-1:0] stat_x_window_cycles,
    input logic [WEIGHT_ADD_W-1:0] stat_x_weight_add,
    input logic                    stat_x_busy,
    input logic [     ROUND_W-1:0] stat_x_frontier,

    // Z DECODER
    input logic                    stat_z_window_done,
    input logic [     WTIME_W-1:0] stat_z_window_cycles,
    input logic [WEIGHT_ADD_W-1:0] stat_z_weight_add,
    input logic                    stat_z_busy,
    input logic [     ROUND_W-1:0] stat_z_frontier
);

  jrb_qec_ctl_if ctl_bus ();
  jrb_qec_dec_stat_if stat_x_bus ();
  jrb_qec_dec_stat_if stat_z_bus ();

  // CONTROL
  assign ctl_clear = ctl_bus.clear;
  assign ctl_random_first = ctl_bus.random_first;
  assign ctl_bus.round_accepted = ctl_round_accepted;
  assign ctl_bus.round_next = ctl_round_next;
  assign ctl_bus.stream_open = ctl_stream_open;
  assign ctl_bus.stream_close = ctl_stream_close;
  assign ctl_bus.close_round = ctl_close_round;
  assign ctl_bus.stall = ctl_stall;
  assign ctl_bus.defects_add_x = ctl_defects_add_x;
  assign ctl_bus.defects_add_z = ctl_defects_add_z;
  assign ctl_bus.err_no_stream = ctl_err_no_stream;
  assign ctl_bus.err_perfect = ctl_err_perfect;
  assign ctl_bus.err_first = ctl_err_first;
  assign ctl_bus.err_bad_op = ctl_err_bad_op;
  assign ctl_bus.err_late = ctl_err_late;
  assign ctl_bus.err_stamp = ctl_err_stamp;
  assign ctl_bus.opq_level = ctl_opq_level;
  assign ctl_bus.frame_x = ctl_frame_x;
  assign ctl_bus.frame_z = ctl_frame_z;
  assign ctl_bus.err_unpaired = ctl_err_unpaired;
  assign ctl_bus.discard = ctl_discard;
  assign ctl_bus.flipq_level = ctl_flipq_level;
  assign ctl_bus.outq_level = ctl_outq_level;

  // X DECODER
  assign stat_x_bus.window_done = stat_x_window_done;
  assign stat_x_bus.window_cycles = stat_x_window_cycles;
  assign stat_x_bus.weight_add = stat_x_weight_add;
  assign stat_x_bus.busy = stat_x_busy;
  assign stat_x_bus.frontier = stat_x_frontier;

  // Z DECODER
  assign stat_z_bus.window_done = stat_z_window_done;
  assign stat_z_bus.window_cycles = stat_z_window_cycles;
  assign stat_z_bus.weight_add = stat_z_weight_add;
  assign stat_z_bus.busy = stat_z_busy;
  assign stat_z_bus.frontier = stat_z_frontier;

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

endmodule
