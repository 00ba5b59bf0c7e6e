// Assertions on the host port handshakes, job queue and result FIFO reservations.
module jrb_host_chk
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE AND RESULT STREAM
    input logic               s_axil_awready,
    input logic               s_axil_wready,
    input logic               s_axil_arready,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready,
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_rvalid,
    input logic               s_axil_rready,
    input logic [AXIL_DW-1:0] s_axil_rdata,
    input logic [        1:0] s_axil_rresp,
    input logic               m_axis_res_tvalid,
    input logic               m_axis_res_tready,
    input logic [AXIS_DW-1:0] m_axis_res_tdata,
    input logic               m_axis_res_tlast,

    // JOB QUEUE
    input logic                        push,
    input logic [$clog2(JOBQ_DEPTH):0] queue_count,
    input job_t                        staged,
    input logic                        job_valid,
    input logic                        job_fetch,
    input logic                        job_abort,
    input logic [                 2:0] job_queued,
    input logic                        job_retire,
    input logic                        fetch_at_head,
    input job_t                        job_job,
    input logic [          SLOT_W-1:0] job_slot,

    // RESULT FIFO
    input logic                  rec_valid,
    input logic                  rec_ready,
    input logic                  rec_reserved,
    input logic [   AXIS_DW-1:0] rec_data,
    input logic                  rec_last,
    input logic                  res_req,
    input logic [           6:0] res_req_beats,
    input logic                  res_grant,
    input logic                  res_release_valid,
    input logic [           6:0] res_release_beats,
    input logic [RESQ_CNT_W-1:0] occupancy,
    input logic [RESQ_CNT_W-1:0] reserved,

    // WEIGHT WINDOW
    input logic wt_req,
    input logic wt_we,
    input logic wt_rvalid,
    input logic wt_active,

    // INTERRUPT
    input logic       irq,
    input logic [2:0] irq_status,
    input logic [2:0] irq_mask
);

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid && !m_axis_res_tvalid);

  // AXI4-LITE RESPONSES
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // RESULT STREAM
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_res_tvalid && !m_axis_res_tready |=> m_axis_res_tvalid &&
      $stable(
      m_axis_res_tdata
  ) && $stable(
      m_axis_res_tlast
  ));
  a_res_record_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_res_tvalid && m_axis_res_tready && !m_axis_res_tlast |=> m_axis_res_tvalid);

  // JOB QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(JOBQ_DEPTH));
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_count < 3'(JOBQ_DEPTH));
  a_queued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_queued <= queue_count);
  a_fetch_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_fetch |-> job_valid);
  a_retire_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) job_retire |-> queue_count != '0);
  a_retire_unfetched_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_retire && fetch_at_head |-> !(job_fetch && job_valid));
  a_abort_excludes_push :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort && $past(
      push
  ) |-> job_queued < queue_count);
  // the descriptor check is two flops deep
  a_desc_settled :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> $stable(
      staged
  ) && $past(
      $stable(staged)
  ));

  // JOB QUEUE MODEL
  // A reference queue of the pushed jobs. The sequencer sees a push one cycle
  // after it lands, and every fetched job keeps its entry until it retires.
  localparam int unsigned QCNT_W = $clog2(JOBQ_DEPTH) + 1;

  job_t              ref_job         [JOBQ_DEPTH];
  logic [QCNT_W-1:0] ref_unfetched;
  logic [QCNT_W-1:0] ref_fetched;  // fetched, not retired
  logic              ref_pushed_last;
  logic [SLOT_W-1:0] ref_push_slot;
  logic [SLOT_W-1:0] ref_fetch_slot;
  logic [QCNT_W-1:0] ref_visible;
  logic              job_take;

  assign ref_visible = ref_unfetched - QCNT_W'(ref_pushed_last);
  assign job_take    = job_valid && job_fetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_unfetched   <= '0;
      ref_fetched     <= '0;
      ref_pushed_last <= 1'b0;
      ref_push_slot   <= '0;
      ref_fetch_slot  <= '0;
    end else begin
      ref_unfetched   <= ref_unfetched + QCNT_W'(push) - QCNT_W'(job_take);
      ref_fetched     <= ref_fetched + QCNT_W'(job_take) - QCNT_W'(job_retire);
      ref_pushed_last <= push;
      if (push) begin
        ref_job[ref_push_slot] <= staged;
        ref_push_slot          <= ref_push_slot + 1'b1;
      end
      if (job_take) ref_fetch_slot <= ref_fetch_slot + 1'b1;
    end
  end

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (QCNT_W + 1)'(queue_count) == (QCNT_W + 1)'(ref_unfetched) + (QCNT_W + 1)'(ref_fetched));
  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid == (ref_visible != '0));
  a_queue_queued :
  assert property (@(posedge clk) disable iff (!rst_n) job_queued == 3'(ref_visible));
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> job_job == ref_job[ref_fetch_slot]);
  a_queue_slot :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_slot == ref_fetch_slot);
  a_retire_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) job_retire |-> ref_fetched != '0);

  // RESULT FIFO RESERVATIONS
  // A grant is already counted in reserved when its pulse is seen.
  logic [RESQ_CNT_W:0] reserved_out;

  assign reserved_out = (RESQ_CNT_W + 1)'(rec_valid && rec_ready && rec_reserved) +
      (res_release_valid ? (RESQ_CNT_W + 1)'(res_release_beats) : '0);

  a_reserved_never_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_reserved |-> rec_ready);
  a_reserved_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_out <= (RESQ_CNT_W + 1)'(reserved));
  a_space_promised :
  assert property (@(posedge clk) disable iff (!rst_n)
      (RESQ_CNT_W + 1)'(occupancy) + (RESQ_CNT_W + 1)'(reserved) <= (RESQ_CNT_W + 1)'(RESQ_DEPTH));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) res_grant |-> res_req);
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) res_grant |=> !res_grant);
  a_request_fits :
  assert property (@(posedge clk) disable iff (!rst_n) res_req |-> res_req_beats <= 7'(RESQ_DEPTH));
  a_unreserved_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_reserved |-> rec_last);

  // RESULT FIFO MODEL
  // Reference counts of the reservations and stored beats, and a reference
  // copy of every stored beat, checked as it leaves on the result stream.
  localparam int unsigned RPTR_W = $clog2(RESQ_DEPTH);

  logic [   AXIS_DW:0] ref_beat      [RESQ_DEPTH];  // {last, data}
  logic [RESQ_CNT_W-1:0] ref_owed;  // granted, not spent or returned
  logic [RESQ_CNT_W-1:0] ref_stored;  // written, not sent
  logic [RESQ_CNT_W-1:0] ref_closed;  // stored beats of records whose last beat is in
  logic [RESQ_CNT_W-1:0] ref_open;  // stored beats of the record being written
  logic [    RPTR_W-1:0] ref_wr;
  logic [    RPTR_W-1:0] ref_rd;
  logic                  ref_write;
  logic                  ref_send;
  logic                  idle_last;  // queue empty in the previous cycle

  assign ref_write = rec_valid && rec_ready;
  assign ref_send  = m_axis_res_tvalid && m_axis_res_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_owed   <= '0;
      ref_stored <= '0;
      ref_closed <= '0;
      ref_open   <= '0;
      ref_wr     <= '0;
      ref_rd     <= '0;
      idle_last  <= 1'b0;
    end else begin
      ref_owed <= ref_owed + (res_grant ? RESQ_CNT_W'(res_req_beats) : '0) -
          RESQ_CNT_W'(ref_write && rec_reserved) -
          (res_release_valid ? RESQ_CNT_W'(res_release_beats) : '0);
      ref_stored <= ref_stored + RESQ_CNT_W'(ref_write) - RESQ_CNT_W'(ref_send);
      if (ref_write && rec_last) begin
        ref_closed <= ref_closed + ref_open + 1'b1 - RESQ_CNT_W'(ref_send);
        ref_open   <= '0;
      end else begin
        ref_closed <= ref_closed - RESQ_CNT_W'(ref_send);
        if (ref_write) ref_open <= ref_open + 1'b1;
      end
      if (ref_write) begin
        ref_beat[ref_wr] <= {rec_last, rec_data};
        ref_wr           <= ref_wr + 1'b1;
      end
      if (ref_send) ref_rd <= ref_rd + 1'b1;
      idle_last <= queue_count == '0;
    end
  end

  a_reserved_exact :
  assert property (@(posedge clk) disable iff (!rst_n) reserved == ref_owed);
  a_occupancy_exact :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == ref_stored);
  a_res_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_send |-> {m_axis_res_tlast, m_axis_res_tdata} == ref_beat[ref_rd]);
  a_res_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ref_send |-> ref_closed != '0);
  // every granted reservation has been spent or returned once the queue is empty
  a_idle_no_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) idle_last && queue_count == '0 |-> reserved == '0);

  // WEIGHT WINDOW
  a_weight_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wt_req |-> queue_count == '0);
  a_weight_answer :
  assert property (@(posedge clk) disable iff (!rst_n) wt_req && !wt_we |-> ##[1:16] wt_rvalid);
  a_weight_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wt_rvalid |-> wt_active);

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == ($past(
      irq_status & irq_mask
  ) != '0));

  // COVER
  // a shot ready to start waits because the result FIFO has no room for its reservation
  cp_result_fifo_full_shot_held :
  cover property (@(posedge clk) disable iff (!rst_n) res_req && !res_grant);

endmodule

bind jrb_host jrb_host_chk u_host_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wready    (s_axil_wready),
    .s_axil_arready   (s_axil_arready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tready(m_axis_res_tready),
    .m_axis_res_tdata (m_axis_res_tdata),
    .m_axis_res_tlast (m_axis_res_tlast),
    .push             (push),
    .queue_count      (queue_count),
    .staged           (staged),
    .job_valid        (job.valid),
    .job_fetch        (job.fetch),
    .job_abort        (job.abort),
    .job_queued       (job.queued),
    .job_retire       (job.retire),
    .fetch_at_head    (u_jobq.fetch == u_jobq.head),
    .job_job          (job.job),
    .job_slot         (job.slot),
    .rec_valid        (rec.valid),
    .rec_ready        (rec.ready),
    .rec_reserved     (rec.reserved),
    .rec_data         (rec.data),
    .rec_last         (rec.last),
    .res_req          (res.req),
    .res_req_beats    (res.req_beats),
    .res_grant        (res.grant),
    .res_release_valid(res.release_valid),
    .res_release_beats(res.release_beats),
    .occupancy        (u_resq.occupancy),
    .reserved         (u_resq.reserved),
    .wt_req           (wt.req),
    .wt_we            (wt.we),
    .wt_rvalid        (wt.rvalid),
    .wt_active        (wt_active),
    .irq              (irq),
    .irq_status       (u_regs.irq_status),
    .irq_mask         (u_regs.irq_mask)
);
