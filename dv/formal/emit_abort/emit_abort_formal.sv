// Formal harness of the whole gate emitter at reduced depths, for its abort and flush rules.
module emit_abort_formal
  import jrb_pkg::*;
#(
    parameter int unsigned IN_DEPTH   = 2,
    parameter int unsigned OPQ_SIZE   = 8,
    parameter int unsigned OPQ_START  = 4,
    parameter int unsigned ITEM_DEPTH = 4,
    parameter int unsigned LIVE       = NQ  // groups that get shots and Cliffords
) (
`include "jrb_emit_formal_ports.svh"
);

`include "jrb_emit_formal_env.svh"

  // FLUSH
  // A flush leaves only the running shot, unless its MEAS beat goes out in the same cycle.
  logic       flush_last;
  logic [1:0] kept;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_last <= 1'b0;
    else flush_last <= flush;
    kept <= 2'(u_emit.running) - 2'(u_emit.head_pop);
  end

  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !flush_last || (u_emit.desc_count == kept));

  // ABORT HOLD
  // Without a flush the emitter takes shots again in the third cycle after the abort.
  logic [1:0] since_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) since_abort <= 2'd3;
    else if (abort) since_abort <= 2'd0;
    else if (since_abort != 2'd3) since_abort <= since_abort + 2'd1;
  end

  a_hold_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_abort != 2'd2) || abort || !u_emit.abort_hold);

  // The hold counter stays within its range and follows the count since the abort.
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_emit.abort_wait <= 2'd2) && ((since_abort != 2'd0) || (u_emit.abort_wait == 2'd2)
      || (u_emit.abort_wait == 2'd0)) && ((since_abort != 2'd1) || (u_emit.abort_wait <= 2'd1)));

endmodule
