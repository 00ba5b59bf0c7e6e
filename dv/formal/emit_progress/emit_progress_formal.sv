// Formal harness of the emitter timeline's drain after an abort.
module emit_progress_formal
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [DUR_W-1:0] dur_x90,
    input logic [DUR_W-1:0] dur_x180,
    input logic [DUR_W-1:0] dur_cz,

    input logic                        start_allowed,
    input logic [      NQ-1:0]         head_lane_en,
    input logic [      NQ-1:0]         head_phys_en,
    input logic [      NQ-1:0][QW-1:0] head_sel,
    input logic                        head_reset_en,
    input logic [SHOTID_W-1:0]         head_id,

    input slot_t [NQ-1:0] lane_head,
    input logic  [NQ-1:0] lane_head_valid,

    input logic                win_end,
    input logic                abort,
    input logic                state_valid,
    input logic                state_invalid,
    input logic [SHOTID_W-1:0] state_id,
    input logic [      NQ-1:0] state_bits,

    input logic tready
);

  logic                head_pop;
  logic                started;
  logic [SHOTID_W-1:0] started_id;
  logic [      NQ-1:0] lane_pop;
  logic                meas_pulse;
  logic                waiting;
  logic                playing;
  logic                running;
  logic                readout_pending;
  logic                quiet;
  logic                end_rep;
  logic                end_settle;
  logic [        31:0] late_ops;
  logic [        31:0] awg_stalls;
  logic                tvalid;
  logic [ AXIS_DW-1:0] tdata;
  logic                tuser;
  logic                tlast;

  jrb_emit_timeline u_timeline (
      .clk            (clk),
      .rst_n          (rst_n),
      .dur_x90        (dur_x90),
      .dur_x180       (dur_x180),
      .dur_cz         (dur_cz),
      .start_allowed  (start_allowed),
      .head_lane_en   (head_lane_en),
      .head_phys_en   (head_phys_en),
      .head_sel       (head_sel),
      .head_reset_en  (head_reset_en),
      .head_id        (head_id),
      .head_pop       (head_pop),
      .started        (started),
      .started_id     (started_id),
      .lane_head      (lane_head),
      .lane_head_valid(lane_head_valid),
      .lane_pop       (lane_pop),
      .meas_pulse     (meas_pulse),
      .win_end        (win_end),
      .abort          (abort),
      .state_valid    (state_valid),
      .state_invalid  (state_invalid),
      .state_id       (state_id),
      .state_bits     (state_bits),
      .waiting        (waiting),
      .playing        (playing),
      .running        (running),
      .readout_pending(readout_pending),
      .quiet          (quiet),
      .end_rep        (end_rep),
      .end_settle     (end_settle),
      .late_ops       (late_ops),
      .awg_stalls     (awg_stalls),
      .tvalid         (tvalid),
      .tready         (tready),
      .tdata          (tdata),
      .tuser          (tuser),
      .tlast          (tlast)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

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
