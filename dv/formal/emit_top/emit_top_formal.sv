// Formal harness of the whole gate emitter at reduced depths, for bounded runs from reset.
module emit_top_formal
  import jrb_pkg::*;
#(
    parameter int unsigned IN_DEPTH   = 2,
    parameter int unsigned OPQ_SIZE   = 8,
    parameter int unsigned OPQ_START  = 4,
    parameter int unsigned ITEM_DEPTH = 4,
    // The other lanes are copies of the first LIVE groups.
    parameter int unsigned LIVE       = 2   // groups that get shots and Cliffords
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

  // CZ ON THE AWG
  beat_t beat;

  assign beat = tdata;

  for (genvar q = 0; q < NQ; q++) begin : g_slot
    a_cz_paired :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tvalid || (beat[q].op != OP_CZ) || ((beat[q].partner != QW'(q))
        && (beat[beat[q].partner].op == OP_CZ) && (beat[beat[q].partner].partner == QW'(q))
        && (beat[q].vz == 2'd0)));
  end

endmodule
