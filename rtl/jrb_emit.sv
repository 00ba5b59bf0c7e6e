// Gate emitter that expands Cliffords into native ops and owns the AWG timeline.
module jrb_emit
  import jrb_pkg::*;
  import jrb_cliff1_tables_pkg::*;
#(
    parameter int unsigned IN_DEPTH   = EMIT_IN_DEPTH,  // Clifford buffer of a lane or pair
    parameter int unsigned OPQ_SIZE   = 2 * OPQ_DEPTH,  // op queue of a lane
    parameter int unsigned OPQ_START  = OPQ_DEPTH,      // queued ops that allow a shot start
    parameter int unsigned ITEM_DEPTH = 32              // class items of a pair qubit
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    jrb_shot_if.dst shot,
    jrb_cliff_if.dst cliff,
    jrb_cliff_if.dst cliff_pair,
    jrb_flush_if.dst flush,
    jrb_res_if.emit res,
    jrb_meas_if.emit meas,
    jrb_state_if.dst state,
    jrb_status_if.emit status,

    output logic               m_axis_awg_tvalid,
    input  logic               m_axis_awg_tready,
    output logic [AXIS_DW-1:0] m_axis_awg_tdata,
    output logic               m_axis_awg_tuser,
    output logic               m_axis_awg_tlast
);

  localparam int unsigned NDESC = 2;

  // PARAMETER CHECKS
  // The buffer pointers wrap at their depth, so a depth that is not a power of
  // two would corrupt the queues.
  if ((IN_DEPTH & (IN_DEPTH - 1)) != 0 || (OPQ_SIZE & (OPQ_SIZE - 1)) != 0 ||
      (ITEM_DEPTH & (ITEM_DEPTH - 1)) != 0) begin : gen_depth_check
    $error("jrb_emit: IN_DEPTH, OPQ_SIZE and ITEM_DEPTH must be powers of two");
  end

  typedef struct packed {
    tag_t                  tag;
    logic                  reset_en;
    logic [6:0]            res_beats;
    logic                  rb;         // lanes take Cliffords
    logic                  pair;       // pairs expand two-qubit Cliffords
    logic [NQ-1:0]         lane_en;
    logic [NQ-1:0]         prep;       // X180 preparation of each lane
    logic [13:0]           gate;
    logic [CIDX_W-1:0]     pair_gate;  // interleaved two-qubit index
    logic [NQ-1:0]         phys_en;
    logic [NQ-1:0][QW-1:0] sel;        // lane of each physical slot
  } desc_t;

  function automatic desc_t make_desc(shot_t s);
    desc_t d;
    logic  pair_mode;
    d = '0;
    d.tag = s.tag;
    d.reset_en = s.reset_en;
    d.res_beats = s.res_beats;
    d.rb = (s.tag.mode == MODE_RB1) || (s.tag.mode == MODE_RB2);
    d.pair = s.tag.mode == MODE_RB2;
    pair_mode = (s.tag.mode == MODE_RB2) || (s.tag.mode == MODE_ASSIGN2);
    for (int l = 0; l < NQ; l++) begin
      d.lane_en[l] = pair_mode ? s.tag.mask[l/2] : s.tag.mask[l];
      d.prep[l] = (s.tag.mode == MODE_ASSIGN2) ? s.tag.len_idx[l%2] : s.tag.len_idx[0];
    end
    for (int l = 0; l < NQ; l++) begin
      if (d.lane_en[l]) begin
        d.phys_en[s.tag.qmap[l]] = 1'b1;
        d.sel[s.tag.qmap[l]] = QW'(l);
      end
    end
    if (s.ilv_en && (s.tag.mode == MODE_RB1) && (s.ilv_idx < CIDX_W'(NC1))) begin
      d.gate = C1_DEC[s.ilv_idx[C1_W-1:0]];
    end
    if (s.ilv_en && d.pair) d.pair_gate = s.ilv_idx;
    return d;
  endfunction

  // DESCRIPTORS
  desc_t                     desc            [NDESC];
  logic  [         1:0]      desc_rd;
  logic  [         1:0]      desc_wr;
  logic  [         1:0]      desc_count;
  logic  [         1:0]      desc_wr_flush;
  logic                      head_slot;
  logic                      head_valid;
  logic                      accept;
  logic                      start_ready;
  logic  [         1:0]      abort_wait;
  logic                      abort_hold;
  logic                      abort_block;

  // LANES
  logic  [      NQ-1:0][1:0] lane_ptr;
  logic  [      NQ-1:0]      lane_advance;
  logic  [      NQ-1:0]      lane_pair;
  logic  [      NQ-1:0]      single_advance;
  logic  [      NQ-1:0]      single_busy;
  logic  [      NQ-1:0]      single_wr_valid;
  logic  [      NQ-1:0][2:0] single_wr_count;
  slot_t [      NQ-1:0][3:0] single_wr_data;
  logic  [      NQ-1:0]      lane_keep;
  logic  [SHOTID_W-1:0]      keep_id;
  logic  [      NQ-1:0]      opq_wr_valid;
  logic  [      NQ-1:0][2:0] opq_wr_count;
  slot_t [      NQ-1:0][3:0] opq_wr_data;
  logic  [      NQ-1:0]      opq_wr_room;
  logic  [      NQ-1:0]      opq_start_ok;
  logic  [      NQ-1:0]      opq_truncate;
  logic  [      NQ-1:0]      opq_clear;
  slot_t [      NQ-1:0]      lane_head;
  logic  [      NQ-1:0]      lane_head_valid;
  logic  [      NQ-1:0]      lane_pop;
  logic                      queues_ok;

  // PAIRS
  logic  [   NPAIR-1:0]      pair_desc_valid;
  logic  [   NPAIR-1:0]      pair_advance;
  logic  [      NQ-1:0]      pair_held;
  logic  [   NPAIR-1:0]      pair_busy;
  logic  [      NQ-1:0]      pair_wr_valid;
  logic  [      NQ-1:0][2:0] pair_wr_count;
  slot_t [      NQ-1:0][3:0] pair_wr_data;

  // TIMELINE
  logic                      start_allowed;
  logic                      head_pop;
  logic                      waiting;
  logic                      playing;
  logic                      running;
  logic                      readout_pending;
  logic                      quiet;
  logic                      end_rep;
  logic                      end_settle;
  logic                      holdoff_elapsed;

  assign desc_count = desc_wr - desc_rd;
  assign head_valid = desc_count != 2'd0;
  assign head_slot = desc_rd[0];
  assign abort_block = abort_hold || flush.abort;

  // SHOT INPUT
  // The buffer holds the running shot and one more. A shot still in its readout counts as
  // the running one.
  assign shot.ready = rst_n && !abort_block
      && ((desc_count == 2'd0) || ((desc_count == 2'd1) && !readout_pending));
  assign accept = shot.valid && shot.ready;

  always_ff @(posedge clk) begin
    if (accept) desc[desc_wr[0]] <= make_desc(shot.shot);
  end

  assign desc_wr_flush = desc_rd + 2'(running);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_rd <= 2'd0;
      desc_wr <= 2'd0;
    end else begin
      desc_rd <= desc_rd + 2'(head_pop);
      if (flush.flush) desc_wr <= desc_wr_flush;
      else desc_wr <= desc_wr + 2'(accept);
    end
  end

  // ABORT
  // Nothing starts from the abort to its flush. The sequencer sends no flush when it has
  // nothing to unwind, so the hold also ends two cycles after the abort.
  always_ff @(posedge clk) begin
    if (!rst_n) abort_wait <= 2'd0;
    else if (flush.flush) abort_wait <= 2'd0;
    else if (flush.abort) abort_wait <= 2'd2;
    else if (abort_wait != 2'd0) abort_wait <= abort_wait - 2'd1;
  end

  assign abort_hold = abort_wait != 2'd0;

  // RESERVATION
  // The reservation is requested only once every other start condition holds, and the
  // grant starts the shot in the same cycle. A granted shot therefore always starts, so an
  // abort can never strand a reservation that nobody returns.
  //
  // Ready from the demodulator is registered with the other conditions. It cannot fall
  // between that cycle and the window, because calibration and weight writes are refused
  // while a shot is held, and an abort restarts the refill only by closing the window of a
  // shot that has already ended.
  always_ff @(posedge clk) begin
    if (!rst_n) start_ready <= 1'b0;
    else
      start_ready <= waiting && head_valid && holdoff_elapsed && queues_ok && !abort_block
          && meas.ready;
  end

  assign res.req = start_ready && waiting && !abort_block;
  assign res.req_beats = desc[head_slot].res_beats;
  assign start_allowed = res.req && res.grant;

  // KEPT SHOT
  // The id of the kept shot is a register copy of the head's id, to keep the descriptor
  // select off the flush's keep search. It is used only while the head shot plays, and the
  // head was already valid in the cycle before its start, so the copy is current then.
  always_ff @(posedge clk) begin
    if (!rst_n) keep_id <= '0;
    else keep_id <= desc[head_slot].tag.shot_id;
  end

  // LANE POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_ptr <= '0;
    end else begin
      for (int l = 0; l < NQ; l++) begin
        if (flush.flush) begin
          if (!(playing && (lane_ptr[l] == desc_rd))) lane_ptr[l] <= desc_wr_flush;
        end else if (lane_advance[l] || (head_pop && (lane_ptr[l] == desc_rd))) begin
          lane_ptr[l] <= lane_ptr[l] + 2'd1;
        end
      end
    end
  end

  // LANES
  for (genvar l = 0; l < NQ; l++) begin : g_lane
    logic slot;
    assign slot = lane_ptr[l][0];
    assign lane_keep[l] = playing && desc[head_slot].lane_en[l];
    assign lane_pair[l] = desc[slot].pair && desc[slot].lane_en[l];
    assign opq_truncate[l] = flush.flush && lane_keep[l];
    assign opq_clear[l] = flush.flush && !lane_keep[l];

    jrb_emit_expand #(
        .IN_DEPTH(IN_DEPTH)
    ) u_expand (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (cliff.valid[l]),
        .in_data   (cliff.data[l]),
        .credit    (cliff.credit[l]),
        .desc_valid((lane_ptr[l] != desc_wr) && !lane_pair[l] && !pair_busy[l/2]),
        .desc_id   (desc[slot].tag.shot_id),
        .desc_rb   (desc[slot].rb && desc[slot].lane_en[l]),
        .desc_prep (!desc[slot].rb && desc[slot].lane_en[l]),
        .desc_x180 (desc[slot].prep[l]),
        .desc_gate (desc[slot].gate),
        .advance   (single_advance[l]),
        .flush     (flush.flush),
        .keep      (lane_keep[l]),
        .keep_id   (keep_id),
        .wr_valid  (single_wr_valid[l]),
        .wr_count  (single_wr_count[l]),
        .wr_data   (single_wr_data[l]),
        .wr_room   (opq_wr_room[l]),
        .busy      (single_busy[l])
    );

    // The pair and the lane's own expander never fill the queue at the same time.
    assign lane_advance[l] = single_advance[l] || pair_advance[l/2];
    assign opq_wr_valid[l] = single_wr_valid[l] || pair_wr_valid[l];
    assign opq_wr_count[l] = pair_wr_valid[l] ? pair_wr_count[l] : single_wr_count[l];
    assign opq_wr_data[l]  = pair_wr_valid[l] ? pair_wr_data[l] : single_wr_data[l];

    jrb_emit_opq #(
        .DEPTH(OPQ_SIZE),
        .START(OPQ_START)
    ) u_opq (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (opq_wr_valid[l]),
        .wr_count  (opq_wr_count[l]),
        .wr_data   (opq_wr_data[l]),
        .wr_room   (opq_wr_room[l]),
        .head_valid(lane_head_valid[l]),
        .head      (lane_head[l]),
        .pop       (lane_pop[l]),
        .start_ok  (opq_start_ok[l]),
        .truncate  (opq_truncate[l]),
        .clear     (opq_clear[l])
    );
  end

  // PAIR EXPANSION
  // A pair fills an RB2 shot once both of its lanes point at it and their own expanders
  // have drained, so every queue takes its shots in order.
  for (genvar p = 0; p < NQ; p++) begin : g_pair
    if (p < NPAIR) begin : g_used
      logic slot;
      assign slot = lane_ptr[2*p][0];
      assign pair_desc_valid[p] = (lane_ptr[2*p] != desc_wr) && (lane_ptr[2*p] == lane_ptr[2*p+1])
          && lane_pair[2*p] && !single_busy[2*p] && !single_busy[2*p+1];

      jrb_emit_pair #(
          .IN_DEPTH  (IN_DEPTH),
          .ITEM_DEPTH(ITEM_DEPTH)
      ) u_pair (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (cliff_pair.valid[p]),
          .in_data   (cliff_pair.data[p]),
          .credit    (cliff_pair.credit[p]),
          .desc_valid(pair_desc_valid[p]),
          .desc_id   (desc[slot].tag.shot_id),
          .desc_gate (desc[slot].pair_gate),
          .desc_phys ({desc[slot].tag.qmap[2*p+1], desc[slot].tag.qmap[2*p]}),
          .advance   (pair_advance[p]),
          .flush     (flush.flush),
          .keep      (lane_keep[2*p]),
          .keep_id   (keep_id),
          .wr_valid  (pair_wr_valid[2*p+1:2*p]),
          .wr_count  (pair_wr_count[2*p+1:2*p]),
          .wr_data   (pair_wr_data[2*p+1:2*p]),
          .wr_room   (opq_wr_room[2*p+1:2*p]),
          .held      (pair_held[2*p+1:2*p]),
          .busy      (pair_busy[p])
      );
    end else begin : g_idle
      logic unused_channel;

      assign cliff_pair.credit[p] = 1'b0;
      assign unused_channel = ^{cliff_pair.valid[p], cliff_pair.data[p]};
    end
  end

  // SHOT START
  assign queues_ok = &(~desc[head_slot].lane_en | opq_start_ok
      | (pair_held & {NQ{desc[head_slot].pair}}));

  jrb_emit_timeline u_timeline (
      .clk            (clk),
      .rst_n          (rst_n),
      .dur_x90        (cfg.dur_x90),
      .dur_x180       (cfg.dur_x180),
      .dur_cz         (cfg.dur_cz),
      .start_allowed  (start_allowed),
      .head_lane_en   (desc[head_slot].lane_en),
      .head_phys_en   (desc[head_slot].phys_en),
      .head_sel       (desc[head_slot].sel),
      .head_reset_en  (desc[head_slot].reset_en),
      .head_id        (desc[head_slot].tag.shot_id),
      .head_pop       (head_pop),
      .started        (shot.started),
      .started_id     (shot.started_id),
      .lane_head      (lane_head),
      .lane_head_valid(lane_head_valid),
      .lane_pop       (lane_pop),
      .meas_pulse     (meas.meas),
      .win_end        (meas.win_end),
      .abort          (flush.abort),
      .state_valid    (state.valid),
      .state_invalid  (state.invalid),
      .state_id       (state.tag.shot_id),
      .state_bits     (state.state),
      .waiting        (waiting),
      .playing        (playing),
      .running        (running),
      .readout_pending(readout_pending),
      .quiet          (quiet),
      .end_rep        (end_rep),
      .end_settle     (end_settle),
      .late_ops       (status.late_ops),
      .awg_stalls     (status.awg_stalls),
      .tvalid         (m_axis_awg_tvalid),
      .tready         (m_axis_awg_tready),
      .tdata          (m_axis_awg_tdata),
      .tuser          (m_axis_awg_tuser),
      .tlast          (m_axis_awg_tlast)
  );

  assign meas.tag  = desc[head_slot].tag;
  assign shot.idle = (desc_count == 2'd0) && quiet;

  // HOLDOFF
  // An abort in the same cycle as a reset end event wins, so the longer delay applies.
  jrb_emit_holdoff u_holdoff (
      .clk       (clk),
      .rst_n     (rst_n),
      .rep_delay (cfg.rep_delay),
      .settle    (cfg.settle),
      .end_rep   (end_rep || flush.abort),
      .end_settle(end_settle && !flush.abort),
      .elapsed   (holdoff_elapsed)
  );

endmodule
