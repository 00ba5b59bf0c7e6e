// Beat timeline of a shot, its readout handshake and the active-reset beat.
module jrb_emit_timeline
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CALIBRATION
    input logic [DUR_W-1:0] dur_x90,
    input logic [DUR_W-1:0] dur_x180,
    input logic [DUR_W-1:0] dur_cz,

    // HEAD SHOT
    input logic start_allowed,  // reservation granted with every other condition met
    input logic [NQ-1:0] head_lane_en,
    input logic [NQ-1:0] head_phys_en,
    input logic [NQ-1:0][QW-1:0] head_sel,  // lane of each physical slot
    input logic head_reset_en,
    input logic [SHOTID_W-1:0] head_id,
    output logic head_pop,  // MEAS handshake
    output logic started,
    output logic [SHOTID_W-1:0] started_id,

    // LANES
    input  slot_t [NQ-1:0] lane_head,
    input  logic  [NQ-1:0] lane_head_valid,
    output logic  [NQ-1:0] lane_pop,

    // READOUT
    output logic                meas_pulse,
    input  logic                win_end,
    input  logic                abort,
    input  logic                state_valid,
    input  logic                state_invalid,
    input  logic [SHOTID_W-1:0] state_id,
    input  logic [      NQ-1:0] state_bits,

    // PHASE
    output logic waiting,          // waiting for the next shot start
    output logic playing,          // beats of the head shot are still being built
    output logic running,          // head shot started, MEAS not yet accepted
    output logic readout_pending,  // window or reset beat of a started shot pending
    output logic quiet,            // no beat, readout or reset beat pending
    output logic end_rep,
    output logic end_settle,

    // STATUS
    output logic [31:0] late_ops,
    output logic [31:0] awg_stalls,

    // AWG
    output logic               tvalid,
    input  logic               tready,
    output logic [AXIS_DW-1:0] tdata,
    output logic               tuser,
    output logic               tlast
);

  localparam int unsigned FEEDBACK_W = $clog2(FB_LATENCY);
  // reset beat loaded this many cycles after win_end, presented one cycle later
  localparam logic [FEEDBACK_W-1:0] FEEDBACK_COUNT = FEEDBACK_W'(FB_LATENCY - 3);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_PLAY,
    PH_MEAS,
    PH_WINDOW,
    PH_FEEDBACK,
    PH_RESET,
    PH_SETTLE
  } phase_e;

  phase_e                             phase;
  logic                               out_valid;
  logic                               out_free;
  logic                               handshake;
  logic                               build;
  logic                               start;

  // LANE TIMING
  logic   [        NQ-1:0][DUR_W-1:0] remain;
  logic   [        NQ-1:0]            lane_free;
  logic   [        NQ-1:0]            lane_cz;  // free with a CZ at the head of the queue
  logic   [        NQ-1:0]            lane_issue;
  logic   [        NQ-1:0]            lane_done;
  logic   [        NQ-1:0]            lane_starve;
  logic   [        NQ-1:0]            late_flag;
  logic   [        NQ-1:0]            late_hit;
  logic   [           3:0]            late_inc;
  logic                               all_done;
  slot_t  [        NQ-1:0]            lane_slot;
  beat_t                              beat;

  // READOUT STATE
  logic                               window_reset_en;
  logic   [        NQ-1:0]            window_phys_en;
  logic   [  SHOTID_W-1:0]            window_id;
  logic                               state_got;
  logic                               state_held_invalid;
  logic   [        NQ-1:0]            state_held;
  logic                               reset_valid;  // reset beat carries a valid readout
  logic   [FEEDBACK_W-1:0]            feedback_count;
  logic   [     DUR_W-1:0]            settle_count;
  logic                               reset_load;
  beat_t                              reset_beat;
  logic                               reset_from_state;
  logic                               abort_last;  // abort in the previous cycle

  function automatic logic [DUR_W-1:0] duration(op_e op, logic [DUR_W-1:0] x90,
                                                logic [DUR_W-1:0] x180, logic [DUR_W-1:0] cz);
    unique case (op)
      OP_X180: return x180;
      OP_CZ:   return cz;
      default: return x90;
    endcase
  endfunction

  // HANDSHAKE
  assign out_free = !out_valid || tready;
  assign handshake = out_valid && tready;
  assign start = (phase == PH_IDLE) && start_allowed;
  assign build = start || ((phase == PH_PLAY) && out_free);

  // LANE STEP
  // A CZ issues only together with the CZ at the head of the pair's other lane. Waiting for
  // it is not a late op.
  always_comb begin
    for (int l = 0; l < NQ; l++) begin
      lane_free[l] = remain[l] == '0;
      lane_cz[l] = head_lane_en[l] && lane_free[l] && lane_head_valid[l]
          && (lane_head[l].op == OP_CZ);
    end
    for (int l = 0; l < NQ; l++) begin
      lane_issue[l] = head_lane_en[l] && lane_free[l] && lane_head_valid[l]
          && (lane_head[l].op != OP_MEAS) && ((lane_head[l].op != OP_CZ) || lane_cz[l^1]);
      lane_done[l] = !head_lane_en[l] || (lane_free[l] && lane_head_valid[l]
          && (lane_head[l].op == OP_MEAS));
      lane_starve[l] = head_lane_en[l] && lane_free[l] && !lane_head_valid[l];
    end
    all_done = &lane_done;
    for (int l = 0; l < NQ; l++) begin
      lane_slot[l] = '0;
      if (all_done ? head_lane_en[l] : lane_issue[l]) lane_slot[l] = lane_head[l];
      lane_pop[l] = build && (all_done ? head_lane_en[l] : lane_issue[l]);
      late_hit[l] = lane_pop[l] && late_flag[l];
    end
  end

  // SLOT MAPPING
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      beat[q] = head_phys_en[q] ? lane_slot[head_sel[q]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain <= '0;
      late_flag <= '0;
    end else if (build) begin
      for (int l = 0; l < NQ; l++) begin
        if (lane_issue[l] && !all_done) begin
          remain[l] <= duration(lane_head[l].op, dur_x90, dur_x180, dur_cz) - DUR_W'(1);
        end else if (!lane_free[l]) begin
          remain[l] <= remain[l] - DUR_W'(1);
        end
        late_flag[l] <= (late_flag[l] && !lane_pop[l]) || lane_starve[l];
      end
    end
  end

  // RESET BEAT
  assign reset_from_state = state_got && !state_held_invalid;
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      reset_beat[q] = '0;
      if (reset_from_state && window_phys_en[q] && state_held[q]) reset_beat[q].op = OP_X180;
    end
  end

  assign reset_load = (phase == PH_FEEDBACK) && (feedback_count == '0);

  // PHASES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PH_IDLE;
      feedback_count <= '0;
      settle_count <= '0;
      reset_valid <= 1'b0;
      window_reset_en <= 1'b0;
      window_phys_en <= '0;
      window_id <= '0;
    end else begin
      unique case (phase)
        PH_IDLE: begin
          if (start) phase <= all_done ? PH_MEAS : PH_PLAY;
        end
        PH_PLAY: begin
          if (build && all_done) phase <= PH_MEAS;
        end
        PH_MEAS: begin
          if (handshake) begin
            phase <= PH_WINDOW;
            window_reset_en <= head_reset_en;
            window_phys_en <= head_phys_en;
            window_id <= head_id;
          end
        end
        PH_WINDOW: begin
          if (win_end) begin
            phase <= window_reset_en ? PH_FEEDBACK : PH_IDLE;
            feedback_count <= FEEDBACK_COUNT;
          end
        end
        PH_FEEDBACK: begin
          if (feedback_count == '0) begin
            phase <= PH_RESET;
            reset_valid <= reset_from_state;
          end else begin
            feedback_count <= feedback_count - FEEDBACK_W'(1);
          end
        end
        PH_RESET: begin
          if (handshake) begin
            phase <= PH_SETTLE;
            settle_count <= dur_x180 - DUR_W'(1);
          end
        end
        PH_SETTLE: begin
          if (settle_count == '0) phase <= PH_IDLE;
          else settle_count <= settle_count - DUR_W'(1);
        end
        default: phase <= PH_IDLE;
      endcase
    end
  end

  // A window that an abort closed early gives no end event of its own, because the abort
  // one cycle before already restarted the holdoff.
  always_ff @(posedge clk) begin
    if (!rst_n) abort_last <= 1'b0;
    else abort_last <= abort;
  end

  assign end_rep = ((phase == PH_WINDOW) && win_end && !window_reset_en && !abort_last)
      || ((phase == PH_SETTLE) && (settle_count == '0) && !reset_valid);
  assign end_settle = (phase == PH_SETTLE) && (settle_count == '0) && reset_valid;

  assign head_pop = (phase == PH_MEAS) && handshake;
  assign meas_pulse = head_pop;
  assign waiting = phase == PH_IDLE;
  assign playing = phase == PH_PLAY;
  assign running = (phase == PH_PLAY) || (phase == PH_MEAS);
  assign readout_pending = (phase == PH_WINDOW) || (phase == PH_FEEDBACK) || (phase == PH_RESET);
  assign quiet = (phase == PH_IDLE) || (phase == PH_SETTLE);

  // READOUT STATES
  // A state of an earlier shot can still arrive after this shot's MEAS, so the id is checked.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_got <= 1'b0;
      state_held_invalid <= 1'b0;
      state_held <= '0;
    end else if (head_pop) begin
      state_got <= 1'b0;
    end else if (state_valid && (state_id == window_id)) begin
      state_got <= 1'b1;
      state_held_invalid <= state_invalid;
      state_held <= state_bits;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      tuser <= 1'b0;
      tlast <= 1'b0;
    end else if (build) begin
      out_valid <= 1'b1;
      tuser <= start;
      tlast <= all_done;
    end else if (reset_load) begin
      out_valid <= 1'b1;
      tuser <= 1'b0;
      tlast <= 1'b1;
    end else if (handshake) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (build) tdata <= beat;
    else if (reset_load) tdata <= reset_beat;
  end

  assign tvalid = out_valid && rst_n;

  // START REPORT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      started_id <= '0;
    end else begin
      started <= start;
      if (start) started_id <= head_id;
    end
  end

  // STATUS COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_inc   <= '0;
      late_ops   <= '0;
      awg_stalls <= '0;
    end else begin
      late_inc <= 4'($countones(late_hit));
      late_ops <= late_ops + 32'(late_inc);
      if (out_valid && !tready) awg_stalls <= awg_stalls + 32'd1;
    end
  end

endmodule
