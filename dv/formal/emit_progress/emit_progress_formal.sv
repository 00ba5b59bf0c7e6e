// Formal harness of the emitter timeline's drain after an abort.
module emit_progress_formal
  import jrb_pkg::*;
(
`include "jrb_timeline_formal_ports.svh"
);

`include "jrb_timeline_formal_env.svh"

  // ENVIRONMENT
  // The demodulator ends only an open window. Phase codes of the timeline: 3 window, 4
  // feedback, 5 reset beat.
  always_comb begin
    if (rst_n && win_end) assume (readout_pending && (u_timeline.phase == 3'd3));
  end

  // DRAIN
  // After an abort and until a new shot starts, the count runs in every cycle with TREADY
  // high in which no shot plays, waits for its MEAS handshake or has its window open. It
  // restarts on the abort, on the window end and on TREADY low.
  localparam int unsigned BOUND = FB_LATENCY - 1;

  logic       aborted;
  logic [5:0] drain;
  logic       open_phase;

  assign open_phase = running || (u_timeline.phase == 3'd3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      drain   <= '0;
    end else begin
      if (abort) aborted <= 1'b1;
      else if (u_timeline.start) aborted <= 1'b0;
      if (abort || win_end || open_phase || !tready) drain <= '0;
      else if (drain != '1) drain <= drain + 6'd1;
    end
  end

  a_drain_open :
  assert property (@(posedge clk) disable iff (!rst_n) !aborted || !open_phase || (drain == '0));

  // The feedback wait and the reset beat bound the count.
  a_drain_feedback :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_timeline.phase != 3'd4)
      || (8'(drain) + 8'(u_timeline.feedback_count) <= 8'(FB_LATENCY - 3)));
  a_drain_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_timeline.phase != 3'd5) || (u_timeline.out_valid && (drain <= 6'(FB_LATENCY - 2))));

  a_drain_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !aborted || (drain < 6'(BOUND)) || quiet);

endmodule
