// Decoder block front end with its interface ports brought out flat for layout.
module jrb_qec_front_pnr
  import jrb_qec_pkg::*;
#(
    localparam int unsigned D = 5,
    localparam int unsigned S = (D * D - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // SYNDROME STREAM
    input  logic                  s_axis_syn_tvalid,
    output logic                  s_axis_syn_tready,
    input  logic [       2*S-1:0] s_axis_syn_tdata,
    input  logic [SYN_USER_W-1:0] s_axis_syn_tuser,

    // X LAYERS
    output logic               layer_x_valid,
    input  logic               layer_x_ready,
    output logic [ROUND_W-1:0] layer_x_round,
    output logic               layer_x_layer,
    output logic [      S-1:0] layer_x_defects,
    output logic               layer_x_first,
    output logic               layer_x_perfect,
    output logic               layer_x_close_prev,
    output logic               layer_x_close,

    // Z LAYERS
    output logic               layer_z_valid,
    input  logic               layer_z_ready,
    output logic [ROUND_W-1:0] layer_z_round,
    output logic               layer_z_layer,
    output logic [      S-1:0] layer_z_defects,
    output logic               layer_z_first,
    output logic               layer_z_perfect,
    output logic               layer_z_close_prev,
    output logic               layer_z_close,

    // CONTROL
    input  logic                     ctl_clear,
    input  logic [        NTYPE-1:0] ctl_random_first,
    output logic                     ctl_round_accepted,
    output logic [      ROUND_W-1:0] ctl_round_next,
    output logic                     ctl_stream_open,
    output logic                     ctl_stream_close,
    output logic [      ROUND_W-1:0] ctl_close_round,
    output logic [        NTYPE-1:0] ctl_stall,
    output logic [DEFECTS_ADD_W-1:0] ctl_defects_add_x,
    output logic [DEFECTS_ADD_W-1:0] ctl_defects_add_z,
    output logic                     ctl_err_no_stream,
    output logic                     ctl_err_perfect,
    output logic                     ctl_err_first
);

  jrb_qec_layer_if #(.S(S)) layer_x_bus ();
  jrb_qec_layer_if #(.S(S)) layer_z_bus ();
  jrb_qec_ctl_if ctl_bus ();

  // X LAYERS
  assign layer_x_valid = layer_x_bus.valid;
  assign layer_x_bus.ready = layer_x_ready;
  assign layer_x_round = layer_x_bus.round;
  assign layer_x_layer = layer_x_bus.layer;
  assign layer_x_defects = layer_x_bus.defects;
  assign layer_x_first = layer_x_bus.first;
  assign layer_x_perfect = layer_x_bus.perfect;
  assign layer_x_close_prev = layer_x_bus.close_prev;
  assign layer_x_close = layer_x_bus.close;

  // Z LAYERS
  assign layer_z_valid = layer_z_bus.valid;
  assign layer_z_bus.ready = layer_z_ready;
  assign layer_z_round = layer_z_bus.round;
  assign layer_z_layer = layer_z_bus.layer;
  assign layer_z_defects = layer_z_bus.defects;
  assign layer_z_first = layer_z_bus.first;
  assign layer_z_perfect = layer_z_bus.perfect;
  assign layer_z_close_prev = layer_z_bus.close_prev;
  assign layer_z_close = layer_z_bus.close;

  // CONTROL
  assign ctl_bus.clear = ctl_clear;
  assign ctl_bus.random_first = ctl_random_first;
  assign ctl_round_accepted = ctl_bus.round_accepted;
  assign ctl_round_next = ctl_bus.round_next;
  assign ctl_stream_open = ctl_bus.stream_open;
  assign ctl_stream_close = ctl_bus.stream_close;
  assign ctl_close_round = ctl_bus.close_round;
  assign ctl_stall = ctl_bus.stall;
  assign ctl_defects_add_x = ctl_bus.defects_add_x;
  assign ctl_defects_add_z = ctl_bus.defects_add_z;
  assign ctl_err_no_stream = ctl_bus.err_no_stream;
  assign ctl_err_perfect = ctl_bus.err_perfect;
  assign ctl_err_first = ctl_bus.err_first;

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

endmodule
