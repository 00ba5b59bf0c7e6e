// Formal harness of the whole gate emitter at reduced depths, for its op queue writers.
module emit_writer_formal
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

  // ONE WRITER PER QUEUE
  for (genvar l = 0; l < NQ; l++) begin : g_lane
    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_emit.single_wr_valid[l] && u_emit.pair_wr_valid[l]));
    a_one_expander :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_emit.single_busy[l] && u_emit.pair_busy[l/2]));
  end

endmodule
