// Random-index unit with its interface ports brought out flat for layout.
module jrb_rand_pnr
  import jrb_pkg::*;
#(
    // one random index record, as the index interface packs it
    localparam int unsigned RIDX_W = SHOTID_W + $bits(mode_e) + 2 * CIDX_W + 2
) (
    input logic clk,
    input logic rst_n,

    // RANDOM COMMANDS
    input  logic  rcmd_valid,
    input  rcmd_t rcmd_cmd,
    output logic  rcmd_ready,

    // FLUSH
    input logic                flush_abort,
    input logic                flush_flush,
    input logic                flush_keep_valid,
    input logic [SHOTID_W-1:0] flush_keep_id,

    // INDICES
    output logic [NQ-1:0]             idx_valid,
    output logic [NQ-1:0][RIDX_W-1:0] idx_data,
    input  logic [NQ-1:0]             idx_ready
);

  jrb_rcmd_if rcmd_bus ();
  jrb_flush_if flush_bus ();
  jrb_idx_if idx_bus ();

  // RANDOM COMMANDS
  assign rcmd_bus.valid = rcmd_valid;
  assign rcmd_bus.cmd = rcmd_cmd;
  assign rcmd_ready = rcmd_bus.ready;

  // FLUSH
  assign flush_bus.abort = flush_abort;
  assign flush_bus.flush = flush_flush;
  assign flush_bus.keep_valid = flush_keep_valid;
  assign flush_bus.keep_id = flush_keep_id;

  // INDICES
  assign idx_valid = idx_bus.valid;
  assign idx_data = idx_bus.data;
  assign idx_bus.ready = idx_ready;

  jrb_rand u_rand (
      .clk  (clk),
      .rst_n(rst_n),
      .rcmd (rcmd_bus.dst),
      .flush(flush_bus.dst),
      .idx  (idx_bus.src)
  );

endmodule
