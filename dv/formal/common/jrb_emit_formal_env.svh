  localparam int unsigned CREDIT_W = $clog2(IN_DEPTH + 1);

  jrb_shot_if u_shot ();
  jrb_cliff_if u_cliff ();
  jrb_cliff_if u_pair ();
  jrb_flush_if u_flush ();
  jrb_res_if u_res ();
  jrb_meas_if u_meas ();
  jrb_state_if u_state ();
  jrb_status_if u_status ();

  logic               tvalid;
  logic [AXIS_DW-1:0] tdata;
  logic               tuser;
  logic               tlast;

  assign u_shot.valid = shot_valid;
  assign u_shot.shot = shot_data;
  assign u_cliff.valid = cliff_valid;
  assign u_cliff.data = cliff_data;
  assign u_pair.valid = pair_valid;
  assign u_pair.data = pair_data;
  assign u_flush.abort = abort;
  assign u_flush.flush = flush;
  assign u_res.grant = grant;
  assign u_res.release_valid = 1'b0;
  assign u_res.release_beats = '0;
  assign u_meas.win_end = win_end;
  assign u_meas.ready = meas_ready;
  assign u_state.valid = state_valid;
  assign u_state.invalid = state_invalid;
  assign u_state.tag = state_tag;
  assign u_state.state = state_bits;

  // The sequencer keeps the running shot, which is the emitter's head.
  assign u_flush.keep_valid = u_emit.running;
  assign u_flush.keep_id = u_emit.desc[u_emit.head_slot].tag.shot_id;

  jrb_emit #(
      .IN_DEPTH  (IN_DEPTH),
      .OPQ_SIZE  (OPQ_SIZE),
      .OPQ_START (OPQ_START),
      .ITEM_DEPTH(ITEM_DEPTH)
  ) u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .shot             (u_shot),
      .cliff            (u_cliff),
      .cliff_pair       (u_pair),
      .flush            (u_flush),
      .res              (u_res),
      .meas             (u_meas),
      .state            (u_state),
      .status           (u_status),
      .m_axis_awg_tvalid(tvalid),
      .m_axis_awg_tready(tready),
      .m_axis_awg_tdata (tdata),
      .m_axis_awg_tuser (tuser),
      .m_axis_awg_tlast (tlast)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // SOURCE CREDITS
  logic [NQ-1:0][CREDIT_W-1:0] lane_credits;
  logic [NQ-1:0][CREDIT_W-1:0] pair_credits;
  logic                        abort_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_credits <= {NQ{CREDIT_W'(IN_DEPTH)}};
      pair_credits <= {NQ{CREDIT_W'(IN_DEPTH)}};
      abort_last   <= 1'b0;
    end else begin
      abort_last <= abort;
      for (int l = 0; l < NQ; l++) begin
        lane_credits[l] <= lane_credits[l] + CREDIT_W'(u_cliff.credit[l]) - CREDIT_W'(cliff_valid[l]);
        pair_credits[l] <= pair_credits[l] + CREDIT_W'(u_pair.credit[l]) - CREDIT_W'(pair_valid[l]);
      end
    end
  end

  // ENVIRONMENT
  // The algebras send only with a credit in hand, the sequencer flushes only in the cycle
  // after an abort, the result FIFO grants only a request, the demodulator ends only an
  // open window, and every qubit map is a permutation.
  always_comb begin
    if (rst_n) begin
      assume ((cfg.dur_x90 != '0) && (cfg.dur_x180 != '0) && (cfg.dur_cz != '0));
      for (int l = 0; l < NQ; l++) begin
        if (cliff_valid[l]) assume ((lane_credits[l] != '0) && (l < LIVE));
        if (pair_valid[l]) assume ((pair_credits[l] != '0) && (l < LIVE / 2 + LIVE % 2));
        for (int m = 0; m < l; m++) assume (shot_data.tag.qmap[l] != shot_data.tag.qmap[m]);
      end
      if (shot_valid) begin
        for (int g = LIVE; g < NQ; g++) assume (!shot_data.tag.mask[g]);
      end
      if (flush) assume (abort_last);
      if (grant) assume (u_res.req);
      if (win_end) assume (u_emit.readout_pending);
    end
  end
