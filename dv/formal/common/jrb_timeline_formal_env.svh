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
