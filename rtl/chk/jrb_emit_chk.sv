// Assertions on the gate emitter's handshakes, queues and shot sequencing.
module jrb_emit_chk
  import jrb_pkg::*;
#(
    parameter  int unsigned IN_DEPTH = EMIT_IN_DEPTH,
    parameter  int unsigned OPQ_SIZE = 2 * OPQ_DEPTH,
    localparam int unsigned IN_W     = $clog2(IN_DEPTH) + 1,
    localparam int unsigned OPQ_W    = $clog2(OPQ_SIZE) + 1
) (
    input logic clk,
    input logic rst_n,

    // AWG
    input logic               tvalid,
    input logic               tready,
    input logic [AXIS_DW-1:0] tdata,
    input logic               tuser,
    input logic               tlast,

    // SHOTS AND ABORT
    input logic                shot_valid,
    input logic                shot_ready,
    input logic                started,
    input logic                idle,
    input logic                abort,
    input logic                flush,
    input logic                keep_valid,
    input logic [SHOTID_W-1:0] keep_id,
    input logic                abort_block,
    input logic                running,
    input logic [SHOTID_W-1:0] head_id,
    input logic [         1:0] desc_count,
    input logic                kept_id_ok,   // the kept-id copy matches the head while it plays

    // RESERVATION AND READOUT
    input logic meas_ready,
    input logic res_req,
    input logic res_grant,
    input logic meas_pulse,
    input logic win_end,
    input logic readout_pending,
    input logic reset_load,
    input logic state_got,

    // COVER
    input logic [JOBID_W-1:0] shot_job,
    input logic [JOBID_W-1:0] meas_job,
    input logic               playing,
    input logic [     NQ-1:0] lane_cz,   // free with a CZ at the head of the queue
    input logic [        3:0] late_inc,

    // LANES
    input logic   [      NQ-1:0]               cliff_valid,
    input cliff_t [      NQ-1:0]               cliff_data,
    input logic   [      NQ-1:0][    IN_W-1:0] in_count,
    input logic   [      NQ-1:0]               opq_wr_valid,
    input logic   [      NQ-1:0]               opq_wr_room,
    input logic   [      NQ-1:0][         1:0] end_count,
    input logic   [      NQ-1:0][   OPQ_W-1:0] opq_count,
    input logic   [      NQ-1:0]               single_wr_valid,
    input logic   [      NQ-1:0]               single_busy,
    input logic   [      NQ-1:0][         2:0] opq_wr_count,
    input slot_t  [      NQ-1:0][         3:0] opq_wr_data,
    input logic   [      NQ-1:0]               opq_truncate,
    input logic   [      NQ-1:0]               opq_clear,
    input logic   [      NQ-1:0]               opq_push_end,
    input logic   [      NQ-1:0]               opq_pop_end,
    input logic   [      NQ-1:0][   OPQ_W-1:0] opq_wr_ptr,
    input logic   [      NQ-1:0][   OPQ_W-1:0] opq_end_ptr,      // oldest end marker
    input logic   [      NQ-1:0]               cliff_credit,
    input logic   [      NQ-1:0][    IN_W-1:0] in_flushed,
    input logic   [      NQ-1:0][    IN_W-1:0] in_owed,
    input logic   [      NQ-1:0]               in_keep,
    input logic   [      NQ-1:0]               in_head_valid,
    input logic   [      NQ-1:0][SHOTID_W-1:0] in_head_id,
    input logic   [SHOTID_W-1:0]               lane_keep_id,     // kept shot as the lanes see it
    input logic   [      NQ-1:0]               lane_pop,
    input slot_t  [      NQ-1:0]               lane_head,

    // PAIRS
    input logic   [   NQ-1:0]                    pair_valid,
    input cliff_t [   NQ-1:0]                    pair_data,
    input logic   [NPAIR-1:0][    IN_W-1:0]      pair_in_count,
    input logic   [NPAIR-1:0][    IN_W-1:0]      pair_owed,
    input logic   [NPAIR-1:0]                    pair_desc_valid,
    input logic   [NPAIR-1:0]                    pair_busy,
    input logic   [NPAIR-1:0][         1:0]      pair_wr_valid,
    input logic   [NPAIR-1:0]                    class_valid,
    input logic   [NPAIR-1:0]                    class_push,
    input logic   [NPAIR-1:0][        25:0]      class_entry,
    input logic   [NPAIR-1:0][         1:0]      item_room,
    input logic   [NPAIR-1:0][         1:0]      list_valid,
    input logic   [NPAIR-1:0][         1:0]      list_done,
    input logic   [NPAIR-1:0][         1:0]      list_fire,
    input logic   [NPAIR-1:0][         1:0][3:0] list_left,
    input logic   [   NQ-1:0]                    pair_credit,
    input logic   [NPAIR-1:0][    IN_W-1:0]      pair_flushed,
    input logic   [NPAIR-1:0]                    pair_keep,
    input logic   [NPAIR-1:0]                    pair_head_valid,
    input logic   [NPAIR-1:0][SHOTID_W-1:0]      pair_head_id,

    // HEAD SHOT AND TIMELINE
    input logic                                  build,
    input logic                                  start,
    input logic [                NQ-1:0]         head_lane_en,
    input logic [                NQ-1:0]         head_phys_en,
    input logic [                NQ-1:0][QW-1:0] head_sel,
    input logic [                NQ-1:0][QW-1:0] head_qmap,
    input logic                                  quiet,
    input logic                                  window_phase,
    input logic                                  feedback_phase,
    input logic                                  reset_phase,
    input logic [$clog2(FB_LATENCY)-1:0]         feedback_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic  in_packet;
  beat_t beat;
  assign beat = tdata;

  always_ff @(posedge clk) begin
    if (!rst_n) in_packet <= 1'b0;
    else if (tvalid && tready && tuser && !tlast) in_packet <= 1'b1;
    else if (tvalid && tready && tlast) in_packet <= 1'b0;
  end

  // AWG STREAM
  a_awg_hold :
  assert property (tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));
  a_awg_gapless :
  assert property (in_packet |-> tvalid);
  a_awg_reset_low :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !tvalid);

  for (genvar q = 0; q < NQ; q++) begin : g_slot
    a_op_code :
    assert property (tvalid |-> beat[q].op inside {OP_NOP, OP_X90, OP_Y90, OP_X180, OP_CZ, OP_MEAS});
    a_partner_zero :
    assert property (tvalid && (beat[q].op != OP_CZ) |-> beat[q].partner == '0);
    a_cz_paired :
    assert property (tvalid && (beat[q].op == OP_CZ) |->
        (beat[q].partner != QW'(q)) && (beat[beat[q].partner].op == OP_CZ)
        && (beat[beat[q].partner].partner == QW'(q)) && (beat[q].vz == 2'd0));
    a_meas_only_last :
    assert property (tvalid && (beat[q].op == OP_MEAS) |-> tlast);
  end

  // SHOT START
  a_started_first_beat :
  assert property (started |-> tvalid && tuser && !$past(tvalid && tuser));
  a_no_start_in_abort :
  assert property (abort_block |=> !started);
  a_idle_quiet :
  assert property (idle |-> !tvalid && !in_packet);
  a_desc_bound :
  assert property (3'(desc_count) + 3'(readout_pending) <= 3'd2);

  // ABORT
  a_flush_follows :
  assert property (abort && !idle |-> ##[1:2] flush);
  a_keep_running :
  assert property (flush && running |-> keep_valid && (keep_id == head_id));

  // RESERVATION
  a_req_hold :
  assert property (res_req && !res_grant && !abort |=> res_req || abort_block);
  a_grant_starts :
  assert property (res_req && res_grant |=> started);

  // DEMODULATOR READY
  // A shot starts only while the combined weights are ready, and nothing restarts them
  // before its MEAS beat is accepted.
  a_start_on_ready :
  assert property (res_req && res_grant |-> meas_ready);
  a_ready_until_meas :
  assert property (running |-> meas_ready);

  // READOUT
  a_meas_handshake :
  assert property (meas_pulse |-> tvalid && tready && tlast && !readout_pending);
  a_win_end_expected :
  assert property (win_end |-> readout_pending);
  a_state_before_reset :
  assert property (reset_load |-> state_got);

  // LANES
  for (genvar l = 0; l < NQ; l++) begin : g_lane
    a_credit_room :
    assert property (cliff_valid[l] |-> in_count[l] < IN_W'(IN_DEPTH));
    a_recovery_alone :
    assert property (cliff_valid[l] && cliff_data[l].last |-> !cliff_data[l].ilv);
    a_opq_room :
    assert property (opq_wr_valid[l] |-> opq_wr_room[l]);
    a_end_bound :
    assert property (end_count[l] <= 2'd2);
    a_opq_bound :
    assert property (opq_count[l] <= OPQ_W'(OPQ_SIZE));
    a_one_writer :
    assert property (!(single_wr_valid[l] && pair_wr_valid[l/2][l%2]));
    a_one_expander :
    assert property (!(single_busy[l] && pair_busy[l/2]));

    // OP QUEUE WRITES AND FLUSH
    a_no_write_on_flush :
    assert property (opq_wr_valid[l] |-> !flush);
    for (genvar k = 0; k < 3; k++) begin : g_write
      a_end_last :
      assert property (opq_wr_valid[l] && (3'(k + 1) < opq_wr_count[l])
          |-> opq_wr_data[l][k].op != OP_MEAS);
    end
    a_end_room :
    assert property (opq_push_end[l] |-> (end_count[l] < 2'd2) || opq_pop_end[l]);
    a_flush_keeps_shot :
    assert property (opq_truncate[l] && (end_count[l] != 2'd0) && !opq_pop_end[l]
        |=> (end_count[l] == 2'd1) && (opq_end_ptr[l] + OPQ_W'(1) == opq_wr_ptr[l]));
    a_clear_empties :
    assert property (opq_clear[l] |=> (opq_count[l] == '0) && (end_count[l] == 2'd0));

    // CLIFFORD BUFFER
    // Every Clifford sent and not yet credited is held, or its credit is on its way back.
    logic [IN_W+1:0] outstanding;

    always_ff @(posedge clk) begin
      if (!rst_n) outstanding <= '0;
      else outstanding <= outstanding + (IN_W + 2)'(cliff_valid[l]) - (IN_W + 2)'(cliff_credit[l]);
    end

    a_credit_exact :
    assert property (outstanding == (IN_W + 2)'(in_count[l]) + (IN_W + 2)'(in_flushed[l])
        + (IN_W + 2)'(in_owed[l]));
    a_buffer_kept :
    assert property (flush |=> !in_head_valid[l] || ($past(
        in_keep[l]
    ) && (in_head_id[l] == $past(
        lane_keep_id
    ))));

    // CZ PAIRING
    a_cz_together :
    assert property (lane_pop[l] && (lane_head[l].op == OP_CZ)
        |-> lane_pop[l^1] && (lane_head[l^1].op == OP_CZ));
    a_cz_names_partner :
    assert property (lane_pop[l] && (lane_head[l].op == OP_CZ)
        |-> (lane_head[l].partner == head_qmap[l^1]) && (lane_head[l].vz == 2'd0));
    a_partner_only_cz :
    assert property (lane_pop[l] && (lane_head[l].op != OP_CZ) |-> lane_head[l].partner == '0);
  end

  // HEAD MAP
  // A shot that builds beats maps its enabled lanes one to one onto physical slots.
  logic map_ok;

  always_comb begin
    logic [NQ-1:0][3:0] slots;
    slots  = '0;
    map_ok = 1'b1;
    for (int q = 0; q < NQ; q++) begin
      if (head_phys_en[q]) begin
        slots[head_sel[q]] = slots[head_sel[q]] + 4'd1;
        if (!head_lane_en[head_sel[q]]) map_ok = 1'b0;
      end
    end
    for (int l = 0; l < NQ; l++) begin
      if (slots[l] != (head_lane_en[l] ? 4'd1 : 4'd0)) map_ok = 1'b0;
    end
  end

  a_head_map :
  assert property (build |-> map_ok);

  // PAIRS
  for (genvar p = 0; p < NQ; p++) begin : g_pair
    if (p < NPAIR) begin : g_used
      a_pair_credit_room :
      assert property (pair_valid[p] |-> pair_in_count[p] < IN_W'(IN_DEPTH));
      a_pair_credit_bound :
      assert property (pair_in_count[p] + pair_owed[p] <= IN_W'(IN_DEPTH));
      logic [IN_W+1:0] outstanding;

      always_ff @(posedge clk) begin
        if (!rst_n) outstanding <= '0;
        else outstanding <= outstanding + (IN_W + 2)'(pair_valid[p]) - (IN_W + 2)'(pair_credit[p]);
      end

      a_pair_credit_exact :
      assert property (outstanding == (IN_W + 2)'(pair_in_count[p])
          + (IN_W + 2)'(pair_flushed[p]) + (IN_W + 2)'(pair_owed[p]));
      a_pair_buffer_kept :
      assert property (flush |=> !pair_head_valid[p] || ($past(
          pair_keep[p]
      ) && (pair_head_id[p] == $past(
          lane_keep_id
      ))));
      a_pair_recovery_alone :
      assert property (pair_valid[p] && pair_data[p].last |-> !pair_data[p].ilv);
      a_pair_index_range :
      assert property (pair_valid[p] |-> pair_data[p].idx < CIDX_W'(NC2));
      a_pair_start_drained :
      assert property (pair_desc_valid[p] |-> !single_busy[2*p] && !single_busy[2*p+1]);
      a_class_push_room :
      assert property (class_push[p] |-> &item_room[p]);
      a_class_hold :
      assert property (class_valid[p] && !class_push[p] && !flush |=> class_valid[p] && $stable(
          class_entry[p]
      ));
      for (genvar k = 0; k < 2; k++) begin : g_lane
        a_list_hold :
        assert property (list_valid[p][k] && !list_done[p][k] && !flush |=> list_valid[p][k]);
        a_list_step :
        assert property (list_fire[p][k] && !list_done[p][k] |=> list_left[p][k] == $past(
            list_left[p][k]
        ) - 4'd4);
        a_list_done :
        assert property (list_done[p][k] |-> list_fire[p][k] && list_left[p][k] <= 4'd4);
      end
    end else begin : g_idle
      a_pair_idle :
      assert property (!pair_valid[p]);
    end
  end

  // FLUSH AND DRAIN
  // A flush leaves the running shot alone in the descriptor buffer.
  a_flush_drops :
  assert property (flush |=> desc_count == $past(2'(running) - 2'(meas_pulse)));

  // After an abort and until a new shot starts, the drain count runs in every cycle with
  // TREADY high in which no shot plays, waits for its MEAS handshake or has its window
  // open. It restarts on the abort, on the window end and on TREADY low. The timeline is
  // quiet once it reaches FB_LATENCY - 1.
  logic       aborted;
  logic [5:0] drain;
  logic       open_phase;

  assign open_phase = running || window_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      drain   <= '0;
    end else begin
      if (abort) aborted <= 1'b1;
      else if (start) aborted <= 1'b0;
      if (abort || win_end || open_phase || !tready) drain <= '0;
      else if (drain != '1) drain <= drain + 6'd1;
    end
  end

  a_win_end_window :
  assert property (win_end |-> window_phase);
  a_drain_open :
  assert property (aborted && open_phase |-> drain == '0);
  a_drain_feedback :
  assert property (feedback_phase |-> 8'(drain) + 8'(feedback_count) <= 8'(FB_LATENCY - 3));
  a_drain_reset :
  assert property (reset_phase |-> tvalid && (drain <= 6'(FB_LATENCY - 2)));
  a_drain_quiet :
  assert property (aborted && (drain >= 6'(FB_LATENCY - 1)) |-> quiet);

  // KEPT SHOT ID
  assert property (kept_id_ok);

  // COVER
  logic               window_open;
  logic [JOBID_W-1:0] window_job;
  logic               cz_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) window_open <= 1'b0;
    else if (meas_pulse) window_open <= 1'b1;
    else if (win_end) window_open <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (meas_pulse) window_job <= meas_job;
  end

  always_comb begin
    cz_wait = 1'b0;
    for (int l = 0; l < NQ; l++) cz_wait = cz_wait || (lane_cz[l] && !lane_cz[l^1]);
  end

  // shot of another job accepted between a MEAS handshake and its window end
  cp_window_straddles_job :
  cover property (window_open && shot_valid && shot_ready && (shot_job != window_job));

  // TVALID high and TREADY low while a lane holds a ready CZ and its partner lane does not
  cp_awg_stall_cz_wait :
  cover property (playing && tvalid && !tready && cz_wait);

  // the late-op counter steps
  cp_late_op :
  cover property (late_inc != '0);

endmodule

bind jrb_emit jrb_emit_chk #(
    .IN_DEPTH(IN_DEPTH),
    .OPQ_SIZE(OPQ_SIZE)
) u_emit_chk (
    .clk(clk),
    .kept_id_ok(!playing || (keep_id == desc[head_slot].tag.shot_id)),
    .rst_n(rst_n),
    .tvalid(m_axis_awg_tvalid),
    .tready(m_axis_awg_tready),
    .tdata(m_axis_awg_tdata),
    .tuser(m_axis_awg_tuser),
    .tlast(m_axis_awg_tlast),
    .shot_valid(shot.valid),
    .shot_ready(shot.ready),
    .started(shot.started),
    .idle(shot.idle),
    .abort(flush.abort),
    .flush(flush.flush),
    .keep_valid(flush.keep_valid),
    .keep_id(flush.keep_id),
    .abort_block(abort_block),
    .running(running),
    .head_id(desc[head_slot].tag.shot_id),
    .desc_count(desc_count),
    .meas_ready(meas.ready),
    .res_req(res.req),
    .res_grant(res.grant),
    .meas_pulse(meas.meas),
    .win_end(meas.win_end),
    .readout_pending(readout_pending),
    .reset_load(u_timeline.reset_load),
    .state_got(u_timeline.state_got),
    .shot_job(shot.shot.tag.job_id),
    .meas_job(meas.tag.job_id),
    .playing(playing),
    .lane_cz(u_timeline.lane_cz),
    .late_inc(u_timeline.late_inc),
    .cliff_valid(cliff.valid),
    .cliff_data(cliff.data),
    .in_count({
      g_lane[7].u_expand.u_inbuf.count,
      g_lane[6].u_expand.u_inbuf.count,
      g_lane[5].u_expand.u_inbuf.count,
      g_lane[4].u_expand.u_inbuf.count,
      g_lane[3].u_expand.u_inbuf.count,
      g_lane[2].u_expand.u_inbuf.count,
      g_lane[1].u_expand.u_inbuf.count,
      g_lane[0].u_expand.u_inbuf.count
    }),
    .opq_wr_valid(opq_wr_valid),
    .opq_wr_room(opq_wr_room),
    .end_count({
      g_lane[7].u_opq.end_count,
      g_lane[6].u_opq.end_count,
      g_lane[5].u_opq.end_count,
      g_lane[4].u_opq.end_count,
      g_lane[3].u_opq.end_count,
      g_lane[2].u_opq.end_count,
      g_lane[1].u_opq.end_count,
      g_lane[0].u_opq.end_count
    }),
    .opq_count({
      g_lane[7].u_opq.count,
      g_lane[6].u_opq.count,
      g_lane[5].u_opq.count,
      g_lane[4].u_opq.count,
      g_lane[3].u_opq.count,
      g_lane[2].u_opq.count,
      g_lane[1].u_opq.count,
      g_lane[0].u_opq.count
    }),
    .single_wr_valid(single_wr_valid),
    .single_busy(single_busy),
    .pair_valid(cliff_pair.valid),
    .pair_data(cliff_pair.data),
    .pair_in_count({
      g_pair[3].g_used.u_pair.u_inbuf.count,
      g_pair[2].g_used.u_pair.u_inbuf.count,
      g_pair[1].g_used.u_pair.u_inbuf.count,
      g_pair[0].g_used.u_pair.u_inbuf.count
    }),
    .pair_owed({
      g_pair[3].g_used.u_pair.u_inbuf.owed,
      g_pair[2].g_used.u_pair.u_inbuf.owed,
      g_pair[1].g_used.u_pair.u_inbuf.owed,
      g_pair[0].g_used.u_pair.u_inbuf.owed
    }),
    .pair_desc_valid(pair_desc_valid),
    .pair_busy(pair_busy),
    .pair_wr_valid(pair_wr_valid),
    .class_valid({
      g_pair[3].g_used.u_pair.class_valid,
      g_pair[2].g_used.u_pair.class_valid,
      g_pair[1].g_used.u_pair.class_valid,
      g_pair[0].g_used.u_pair.class_valid
    }),
    .class_push({
      g_pair[3].g_used.u_pair.push,
      g_pair[2].g_used.u_pair.push,
      g_pair[1].g_used.u_pair.push,
      g_pair[0].g_used.u_pair.push
    }),
    .class_entry({
      g_pair[3].g_used.u_pair.class_entry,
      g_pair[2].g_used.u_pair.class_entry,
      g_pair[1].g_used.u_pair.class_entry,
      g_pair[0].g_used.u_pair.class_entry
    }),
    .item_room({
      g_pair[3].g_used.u_pair.lane_room,
      g_pair[2].g_used.u_pair.lane_room,
      g_pair[1].g_used.u_pair.lane_room,
      g_pair[0].g_used.u_pair.lane_room
    }),
    .list_valid({
      {g_pair[3].g_used.u_pair.u_second.list_valid, g_pair[3].g_used.u_pair.u_first.list_valid},
      {g_pair[2].g_used.u_pair.u_second.list_valid, g_pair[2].g_used.u_pair.u_first.list_valid},
      {g_pair[1].g_used.u_pair.u_second.list_valid, g_pair[1].g_used.u_pair.u_first.list_valid},
      {g_pair[0].g_used.u_pair.u_second.list_valid, g_pair[0].g_used.u_pair.u_first.list_valid}
    }),
    .list_done({
      {g_pair[3].g_used.u_pair.u_second.list_done, g_pair[3].g_used.u_pair.u_first.list_done},
      {g_pair[2].g_used.u_pair.u_second.list_done, g_pair[2].g_used.u_pair.u_first.list_done},
      {g_pair[1].g_used.u_pair.u_second.list_done, g_pair[1].g_used.u_pair.u_first.list_done},
      {g_pair[0].g_used.u_pair.u_second.list_done, g_pair[0].g_used.u_pair.u_first.list_done}
    }),
    .list_fire({
      {g_pair[3].g_used.u_pair.u_second.write_fire, g_pair[3].g_used.u_pair.u_first.write_fire},
      {g_pair[2].g_used.u_pair.u_second.write_fire, g_pair[2].g_used.u_pair.u_first.write_fire},
      {g_pair[1].g_used.u_pair.u_second.write_fire, g_pair[1].g_used.u_pair.u_first.write_fire},
      {g_pair[0].g_used.u_pair.u_second.write_fire, g_pair[0].g_used.u_pair.u_first.write_fire}
    }),
    .list_left({
      {g_pair[3].g_used.u_pair.u_second.list_left, g_pair[3].g_used.u_pair.u_first.list_left},
      {g_pair[2].g_used.u_pair.u_second.list_left, g_pair[2].g_used.u_pair.u_first.list_left},
      {g_pair[1].g_used.u_pair.u_second.list_left, g_pair[1].g_used.u_pair.u_first.list_left},
      {g_pair[0].g_used.u_pair.u_second.list_left, g_pair[0].g_used.u_pair.u_first.list_left}
    }),
    .opq_wr_count(opq_wr_count),
    .opq_wr_data(opq_wr_data),
    .opq_truncate(opq_truncate),
    .opq_clear(opq_clear),
    .opq_push_end({
      g_lane[7].u_opq.push_end,
      g_lane[6].u_opq.push_end,
      g_lane[5].u_opq.push_end,
      g_lane[4].u_opq.push_end,
      g_lane[3].u_opq.push_end,
      g_lane[2].u_opq.push_end,
      g_lane[1].u_opq.push_end,
      g_lane[0].u_opq.push_end
    }),
    .opq_pop_end({
      g_lane[7].u_opq.pop_end,
      g_lane[6].u_opq.pop_end,
      g_lane[5].u_opq.pop_end,
      g_lane[4].u_opq.pop_end,
      g_lane[3].u_opq.pop_end,
      g_lane[2].u_opq.pop_end,
      g_lane[1].u_opq.pop_end,
      g_lane[0].u_opq.pop_end
    }),
    .opq_wr_ptr({
      g_lane[7].u_opq.wr_ptr,
      g_lane[6].u_opq.wr_ptr,
      g_lane[5].u_opq.wr_ptr,
      g_lane[4].u_opq.wr_ptr,
      g_lane[3].u_opq.wr_ptr,
      g_lane[2].u_opq.wr_ptr,
      g_lane[1].u_opq.wr_ptr,
      g_lane[0].u_opq.wr_ptr
    }),
    .opq_end_ptr({
      g_lane[7].u_opq.end_ptr[0],
      g_lane[6].u_opq.end_ptr[0],
      g_lane[5].u_opq.end_ptr[0],
      g_lane[4].u_opq.end_ptr[0],
      g_lane[3].u_opq.end_ptr[0],
      g_lane[2].u_opq.end_ptr[0],
      g_lane[1].u_opq.end_ptr[0],
      g_lane[0].u_opq.end_ptr[0]
    }),
    .cliff_credit(cliff.credit),
    .in_flushed({
      g_lane[7].u_expand.u_inbuf.flushed,
      g_lane[6].u_expand.u_inbuf.flushed,
      g_lane[5].u_expand.u_inbuf.flushed,
      g_lane[4].u_expand.u_inbuf.flushed,
      g_lane[3].u_expand.u_inbuf.flushed,
      g_lane[2].u_expand.u_inbuf.flushed,
      g_lane[1].u_expand.u_inbuf.flushed,
      g_lane[0].u_expand.u_inbuf.flushed
    }),
    .in_owed({
      g_lane[7].u_expand.u_inbuf.owed,
      g_lane[6].u_expand.u_inbuf.owed,
      g_lane[5].u_expand.u_inbuf.owed,
      g_lane[4].u_expand.u_inbuf.owed,
      g_lane[3].u_expand.u_inbuf.owed,
      g_lane[2].u_expand.u_inbuf.owed,
      g_lane[1].u_expand.u_inbuf.owed,
      g_lane[0].u_expand.u_inbuf.owed
    }),
    .in_keep(lane_keep),
    .in_head_valid({
      g_lane[7].u_expand.in_head_valid,
      g_lane[6].u_expand.in_head_valid,
      g_lane[5].u_expand.in_head_valid,
      g_lane[4].u_expand.in_head_valid,
      g_lane[3].u_expand.in_head_valid,
      g_lane[2].u_expand.in_head_valid,
      g_lane[1].u_expand.in_head_valid,
      g_lane[0].u_expand.in_head_valid
    }),
    .in_head_id({
      g_lane[7].u_expand.in_head.shot_id,
      g_lane[6].u_expand.in_head.shot_id,
      g_lane[5].u_expand.in_head.shot_id,
      g_lane[4].u_expand.in_head.shot_id,
      g_lane[3].u_expand.in_head.shot_id,
      g_lane[2].u_expand.in_head.shot_id,
      g_lane[1].u_expand.in_head.shot_id,
      g_lane[0].u_expand.in_head.shot_id
    }),
    .lane_keep_id(keep_id),
    .lane_pop(lane_pop),
    .lane_head(lane_head),
    .pair_credit(cliff_pair.credit),
    .pair_flushed({
      g_pair[3].g_used.u_pair.u_inbuf.flushed,
      g_pair[2].g_used.u_pair.u_inbuf.flushed,
      g_pair[1].g_used.u_pair.u_inbuf.flushed,
      g_pair[0].g_used.u_pair.u_inbuf.flushed
    }),
    .pair_keep({lane_keep[6], lane_keep[4], lane_keep[2], lane_keep[0]}),
    .pair_head_valid({
      g_pair[3].g_used.u_pair.in_head_valid,
      g_pair[2].g_used.u_pair.in_head_valid,
      g_pair[1].g_used.u_pair.in_head_valid,
      g_pair[0].g_used.u_pair.in_head_valid
    }),
    .pair_head_id({
      g_pair[3].g_used.u_pair.in_head.shot_id,
      g_pair[2].g_used.u_pair.in_head.shot_id,
      g_pair[1].g_used.u_pair.in_head.shot_id,
      g_pair[0].g_used.u_pair.in_head.shot_id
    }),
    .build(u_timeline.build),
    .start(u_timeline.start),
    .head_lane_en(desc[head_slot].lane_en),
    .head_phys_en(desc[head_slot].phys_en),
    .head_sel(desc[head_slot].sel),
    .head_qmap(desc[head_slot].tag.qmap),
    .quiet(quiet),
    // phase codes of the timeline: 3 window, 4 feedback, 5 reset beat
    .window_phase(u_timeline.phase == 3'd3),
    .feedback_phase(u_timeline.phase == 3'd4),
    .reset_phase(u_timeline.phase == 3'd5),
    .feedback_count(u_timeline.feedback_count)
);
