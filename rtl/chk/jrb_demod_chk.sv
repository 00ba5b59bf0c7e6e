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
    input logic [31:0] adc_missing,

    // COVER
    input logic                     beat,     // window beat
    input logic                     missing,
    input logic [NQ-1:0][NCO_W-1:0] ftw,
    input logic [NQ-1:0][NCO_W-1:0] phase,
    input logic [NQ-1:0]            sat_i,
    input logic [NQ-1:0]            sat_q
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

  // COVER
  // Phase of lane 0 in each window beat, PH + 6 n FTW
  logic [NQ-1:0][NCO_W-1:0] beat_phase;
  logic [NQ-1:0][NCO_W-1:0] next_phase;
  logic [NQ-1:0]            wrap;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      logic [NCO_W:0] lane_phase;
      beat_phase[q] = first ? phase[q] : next_phase[q];
      wrap[q] = 1'b0;
      lane_phase = {1'b0, beat_phase[q]};
      for (int k = 1; k < NLANE; k++) begin
        lane_phase = {1'b0, lane_phase[NCO_W-1:0]} + {1'b0, ftw[q]};
        wrap[q] = wrap[q] || lane_phase[NCO_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (beat) next_phase[q] <= beat_phase[q] + NCO_W'(NLANE) * ftw[q];
    end
  end

  // carry out of a tone's 32-bit phase between two lanes of one window beat
  cp_nco_wrap_in_beat :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (wrap != '0));

  // window beat with adc_valid low, counted as missing
  cp_adc_gap_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) missing);

  // an I accumulator clamps at its 40-bit limit
  cp_acc_sat_i :
  cover property (@(posedge clk) disable iff (!rst_n) sat_i != '0);

  // a Q accumulator clamps at its 40-bit limit
  cp_acc_sat_q :
  cover property (@(posedge clk) disable iff (!rst_n) sat_q != '0);

endmodule

bind jrb_demod jrb_demod_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .meas(meas.meas),
    .ready(meas.ready),
    .first(u_window.first),
    .last(u_window.last),
    .unprimed(u_window.unprimed),
    .win_end(meas.win_end),
    .window_idle(u_window.idle),
    .iq_valid(iq.valid),
    .wt_req(wt.req),
    .wt_we(wt.we),
    .wt_rvalid(wt.rvalid),
    .pop(u_prefetch.pop),
    .restart(u_prefetch.restart),
    .count(u_prefetch.count),
    .credits_used(u_prefetch.credits_used),
    .adc_missing(status.adc_missing),
    .beat(u_window.beat),
    .missing(u_window.missing),
    .ftw(cfg.ftw),
    .phase(cfg.phase),
    .sat_i({
      g_tone[7].u_acc.clamp_max[0] || g_tone[7].u_acc.clamp_min[0],
      g_tone[6].u_acc.clamp_max[0] || g_tone[6].u_acc.clamp_min[0],
      g_tone[5].u_acc.clamp_max[0] || g_tone[5].u_acc.clamp_min[0],
      g_tone[4].u_acc.clamp_max[0] || g_tone[4].u_acc.clamp_min[0],
      g_tone[3].u_acc.clamp_max[0] || g_tone[3].u_acc.clamp_min[0],
      g_tone[2].u_acc.clamp_max[0] || g_tone[2].u_acc.clamp_min[0],
      g_tone[1].u_acc.clamp_max[0] || g_tone[1].u_acc.clamp_min[0],
      g_tone[0].u_acc.clamp_max[0] || g_tone[0].u_acc.clamp_min[0]
    }),
    .sat_q({
      g_tone[7].u_acc.clamp_max[1] || g_tone[7].u_acc.clamp_min[1],
      g_tone[6].u_acc.clamp_max[1] || g_tone[6].u_acc.clamp_min[1],
      g_tone[5].u_acc.clamp_max[1] || g_tone[5].u_acc.clamp_min[1],
      g_tone[4].u_acc.clamp_max[1] || g_tone[4].u_acc.clamp_min[1],
      g_tone[3].u_acc.clamp_max[1] || g_tone[3].u_acc.clamp_min[1],
      g_tone[2].u_acc.clamp_max[1] || g_tone[2].u_acc.clamp_min[1],
      g_tone[1].u_acc.clamp_max[1] || g_tone[1].u_acc.clamp_min[1],
      g_tone[0].u_acc.clamp_max[1] || g_tone[0].u_acc.clamp_min[1]
    })
);
