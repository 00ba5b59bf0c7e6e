// Readout window timing, missing beats, forced close and the readout tag.
module jrb_demod_window
  import jrb_pkg::*;
#(
    parameter int unsigned DONE_DELAY = 7  // last beat to done, cycles
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [RO_DELAY_W-1:0] ro_delay,
    input  logic [RO_BEATS_W-1:0] ro_beats,
    input  logic                  meas,
    input  tag_t                  meas_tag,
    input  logic                  abort,
    input  logic                  adc_valid,
    input  logic                  ready,        // combined weights are prefetched
    output logic                  beat,         // adc_data is a window beat
    output logic                  first,
    output logic                  last,
    output logic                  zero,         // integrate this beat as zero
    output logic                  forced,       // closed by abort
    output logic                  use_vec,      // consume one combined weight
    output logic                  win_end,
    output logic [          31:0] adc_missing,
    output logic                  done,
    output tag_t                  done_tag,
    output logic                  done_invalid
);

  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_WAIT,
    WIN_OPEN
  } win_e;

  win_e                  state;
  logic [RO_DELAY_W-1:0] delay_left;
  logic [RO_BEATS_W-1:0] beat_idx;
  tag_t                  tag_q;
  logic                  invalid_q;
  logic                  unprimed_q;

  // BEAT DECODE
  logic                  idle;
  logic                  start;
  logic                  unprimed;
  logic                  missing;
  logic                  invalid_now;
  logic [RO_BEATS_W-1:0] index;
  tag_t                  tag_now;

  assign idle = state == WIN_IDLE;
  assign start = meas && idle;
  assign first = (start && ro_delay == '0) || (state == WIN_WAIT && delay_left == '0);
  assign beat = first || state == WIN_OPEN;
  assign index = first ? '0 : beat_idx;
  assign forced = beat && abort;
  assign last = beat && (abort || index == ro_beats - 1'b1);
  // The emitter starts a shot only while ready, so this is a fallback for a MEAS that
  // came without one.
  assign unprimed = first ? !ready : unprimed_q;
  assign missing = beat && !adc_valid && !abort;
  assign zero = beat && (!adc_valid || abort || unprimed);
  assign use_vec = beat && !unprimed;
  assign invalid_now = (!first && invalid_q) || missing || forced || unprimed;
  assign tag_now = start ? meas_tag : tag_q;

  // WINDOW STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WIN_IDLE;
      delay_left <= '0;
      beat_idx <= '0;
      invalid_q <= 1'b0;
      unprimed_q <= 1'b0;
    end else begin
      unique case (state)
        WIN_IDLE: if (start && !first) state <= WIN_WAIT;
        WIN_WAIT: if (delay_left != '0) delay_left <= delay_left - 1'b1;
        default:  ;
      endcase
      if (start) delay_left <= ro_delay - 1'b1;
      if (beat) begin
        state <= last ? WIN_IDLE : WIN_OPEN;
        beat_idx <= index + 1'b1;
        invalid_q <= invalid_now;
        unprimed_q <= unprimed;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) tag_q <= meas_tag;
  end

  // COUNTERS AND WINDOW END
  // A missing beat is counted one cycle late, so that the count does not add its
  // carry chain to the window decode behind TREADY.
  logic missing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_end <= 1'b0;
      missing_q <= 1'b0;
      adc_missing <= '0;
    end else begin
      win_end   <= last;
      missing_q <= missing;
      if (missing_q) adc_missing <= adc_missing + 1'b1;
    end
  end

  // TAG PIPELINE
  // A one-beat window may close in the cycle after the previous one, so every
  // readout in flight keeps its own tag until its result leaves.
  logic [DONE_DELAY-1:0] pipe_valid;
  logic [DONE_DELAY-1:0] pipe_invalid;
  tag_t                  pipe_tag     [DONE_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[DONE_DELAY-2:0], last};
    end
  end

  always_ff @(posedge clk) begin
    pipe_invalid <= {pipe_invalid[DONE_DELAY-2:0], invalid_now};
    pipe_tag[0]  <= tag_now;
    for (int s = 1; s < DONE_DELAY; s++) pipe_tag[s] <= pipe_tag[s-1];
  end

  assign done = pipe_valid[DONE_DELAY-1];
  assign done_tag = pipe_tag[DONE_DELAY-1];
  assign done_invalid = pipe_invalid[DONE_DELAY-1];

endmodule
