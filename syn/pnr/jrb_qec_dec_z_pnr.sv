// Z-type decoder with its graph and its interface ports brought out flat for layout.
module jrb_qec_dec_z_pnr
  import jrb_qec_pkg::*;
#(
    localparam int unsigned D = 5,
    localparam int unsigned S = (D * D - 1) / 2,
    localparam int unsigned NDATA = D * D
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [ROUND_W-1:0] round_next,

    // LAYERS
    input  logic               layer_valid,
    output logic               layer_ready,
    input  logic [ROUND_W-1:0] layer_round,
    input  logic               layer_layer,
    input  logic [      S-1:0] layer_defects,
    input  logic               layer_first,
    input  logic               layer_perfect,
    input  logic               layer_close_prev,
    input  logic               layer_close,

    // CORRECTION ROWS
    output logic               corr_valid,
    input  logic               corr_ready,
    output logic [ROUND_W-1:0] corr_round,
    output logic [  NDATA-1:0] corr_bits,
    output logic [ROUND_W-1:0] corr_frontier,

    // WINDOW EVENTS
    output logic                    stat_window_done,
    output logic [     WTIME_W-1:0] stat_window_cycles,
    output logic [WEIGHT_ADD_W-1:0] stat_weight_add,
    output logic                    stat_busy,
    output logic [     ROUND_W-1:0] stat_frontier
);

  jrb_qec_layer_if #(.S(S)) layer_bus ();
  jrb_qec_corr_if #(.NDATA(NDATA)) corr_bus ();
  jrb_qec_dec_stat_if stat_bus ();

  // LAYERS
  assign layer_bus.valid = layer_valid;
  assign layer_ready = layer_bus.ready;
  assign layer_bus.round = layer_round;
  assign layer_bus.layer = layer_layer;
  assign layer_bus.defects = layer_defects;
  assign layer_bus.first = layer_first;
  assign layer_bus.perfect = layer_perfect;
  assign layer_bus.close_prev = layer_close_prev;
  assign layer_bus.close = layer_close;

  // CORRECTION ROWS
  assign corr_valid = corr_bus.valid;
  assign corr_bus.ready = corr_ready;
  assign corr_round = corr_bus.round;
  assign corr_bits = corr_bus.bits;
  assign corr_frontier = corr_bus.frontier;

  // WINDOW EVENTS
  assign stat_window_done = stat_bus.window_done;
  assign stat_window_cycles = stat_bus.window_cycles;
  assign stat_weight_add = stat_bus.weight_add;
  assign stat_busy = stat_bus.busy;
  assign stat_frontier = stat_bus.frontier;

  jrb_qec_dec #(
      .D   (D),
      .TYPE(TYPE_Z)
  ) u_dec (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .round_next(round_next),
      .layer     (layer_bus.dec),
      .corr      (corr_bus.dec),
      .stat      (stat_bus.dec)
  );

endmodule
