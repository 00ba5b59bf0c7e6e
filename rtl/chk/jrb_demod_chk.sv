// Assertions on the demodulator, bound into every jrb_demod.
module jrb_demod_chk
  import jrb_pkg::*;
#(
    parameter int unsigned DONE_DELAY = DEMOD_LATENCY - 1,
    parameter int unsigned READ_LATENCY = 3,
    parameter int unsigned DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        meas,
    input logic        ready,
    input logic        first,
    input logic        last,
    input logic        unprimed,
    input logic        win_end,
    input logic        window_idle,
    input logic        iq_valid,
    input logic        wt_req,
    input logic        wt_we,
    input logic        wt_rvalid,
    input logic        pop,
    input logic        restart,
    input logic [ 3:0] count,
    input logic [ 3:0] credits_used,
    input logic [31:0] adc_missing
);

  // LATENCY
  a_iq_after_win_end :
  assert property (@(posedge clk) disable iff (!rst_n) win_end |-> ##(DONE_DELAY) iq_valid);

  a_iq_has_win_end :
  assert property (@(posedge clk) disable iff (!rst_n) iq_valid |-> $past(win_end, DONE_DELAY));

  // PROTOCOL
  a_meas_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) meas |-> window_idle);

  a_host_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wt_req |-> window_idle);

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_req && !wt_we |-> ##(READ_LATENCY) wt_rvalid);

  a_answer_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) wt_rvalid |-> $past(
      wt_req && !wt_we, READ_LATENCY
  ));

  // READINESS
  // A window whose MEAS found ready high must never take the unprimed fallback, and nothing
  // may restart the prefetch under it.
  logic trusted;
  logic trusted_now;

  assign trusted_now = trusted || (meas && ready);

  always_ff @(posedge clk) begin
    if (!rst_n) trusted <= 1'b0;
    else trusted <= trusted_now && !last;
  end

  a_ready_window_primed :
  assert property (@(posedge clk) disable iff (!rst_n) first && trusted_now |-> !unprimed);

  a_ready_window_kept :
  assert property (@(posedge clk) disable iff (!rst_n) trusted_now |-> !restart);

  a_not_ready_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart || wt_req |-> !ready);

  // PREFETCH BUFFER
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !restart |-> count != '0);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 4'(DEPTH));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits_used <= 4'(DEPTH) && count <= credits_used);

  // COUNTERS
  a_missing_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> adc_missing - $past(
      adc_missing
  ) <= 32'd1);

endmodule

bind jrb_demod jrb_demod_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .meas        (meas.meas),
    .ready       (meas.ready),
    .first       (u_window.first),
    .last        (u_window.last),
    .unprimed    (u_window.unprimed),
    .win_end     (meas.win_end),
    .window_idle (u_window.idle),
    .iq_valid    (iq.valid),
    .wt_req      (wt.req),
    .wt_we       (wt.we),
    .wt_rvalid   (wt.rvalid),
    .pop         (u_prefetch.pop),
    .restart     (u_prefetch.restart),
    .count       (u_prefetch.count),
    .credits_used(u_prefetch.credits_used),
    .adc_missing (status.adc_missing)
);
