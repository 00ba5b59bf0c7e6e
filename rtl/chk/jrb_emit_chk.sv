// Assertions on the gate emitter's handshakes, queues and shot sequencing.
module jrb_emit_chk
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AWG
    input logic               tvalid,
    input logic               tready,
    input logic [AXIS_DW-1:0] tdata,
    input logic               tuser,
    input logic               tlast,

    // SHOTS AND ABORT
    input logic                 shot_valid,
    input logic                 shot_ready,
    input logic                 started,
    input logic                 idle,
    input logic                 abort,
    input logic                 flush,
    input logic                 keep_valid,
    input logic  [SHOTID_W-1:0] keep_id,
    input logic                 abort_block,
    input logic                 running,
    input logic  [SHOTID_W-1:0] head_id,
    input logic  [         1:0] desc_count,

    // RESERVATION AND READOUT
    input logic meas_ready,
    input logic res_req,
    input logic res_grant,
    input logic meas_pulse,
    input logic win_end,
    input logic readout_pending,
    input logic reset_load,
    input logic state_got,

    // LANES
    input logic   [NQ-1:0]                          cliff_valid,
    input cliff_t [NQ-1:0]                          cliff_data,
    input logic   [NQ-1:0][$clog2(EMIT_IN_DEPTH):0] in_count,
    input logic   [NQ-1:0]                          opq_wr_valid,
    input logic   [NQ-1:0]                          opq_wr_room,
    input logic   [NQ-1:0][                    1:0] end_count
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
    assert property (cliff_valid[l] |-> in_count[l] < ($clog2(EMIT_IN_DEPTH) + 1)'(EMIT_IN_DEPTH));
    a_recovery_alone :
    assert property (cliff_valid[l] && cliff_data[l].last |-> !cliff_data[l].ilv);
    a_opq_room :
    assert property (opq_wr_valid[l] |-> opq_wr_room[l]);
    a_end_bound :
    assert property (end_count[l] <= 2'd2);
  end

endmodule

bind jrb_emit jrb_emit_chk u_emit_chk (
    .clk(clk),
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
    })
);
