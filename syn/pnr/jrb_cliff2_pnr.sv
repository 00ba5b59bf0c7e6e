// Two-qubit Clifford unit with its interface ports brought out flat for layout.
module jrb_cliff2_pnr
  import jrb_pkg::*;
#(
    // one random index record, as the index interface packs it
    localparam int unsigned RIDX_W = SHOTID_W + $bits(mode_e) + 2 * CIDX_W + 2
) (
    input logic clk,
    input logic rst_n,

    // FLUSH
    input logic                flush_abort,
    input logic                flush_flush,
    input logic                flush_keep_valid,
    input logic [SHOTID_W-1:0] flush_keep_id,

    // INDICES
    input  logic [NQ-1:0]             idx_valid,
    input  logic [NQ-1:0][RIDX_W-1:0] idx_data,
    output logic [NQ-1:0]             idx_ready,

    // CLIFFORDS
    output logic   [NQ-1:0] cliff_valid,
    output cliff_t [NQ-1:0] cliff_data,
    input  logic   [NQ-1:0] cliff_credit
);

  jrb_flush_if flush_bus ();
  jrb_idx_if idx_bus ();
  jrb_cliff_if cliff_bus ();

  // FLUSH
  assign flush_bus.abort = flush_abort;
  assign flush_bus.flush = flush_flush;
  assign flush_bus.keep_valid = flush_keep_valid;
  assign flush_bus.keep_id = flush_keep_id;

  // INDICES
  assign idx_bus.valid = idx_valid;
  assign idx_bus.data = idx_data;
  assign idx_ready = idx_bus.ready;

  // CLIFFORDS
  assign cliff_valid = cliff_bus.valid;
  assign cliff_data = cliff_bus.data;
  assign cliff_bus.credit = cliff_credit;

  jrb_cliff2 u_cliff2 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush_bus.dst),
      .idx  (idx_bus.dst),
      .cliff(cliff_bus.src)
  );

endmodule
