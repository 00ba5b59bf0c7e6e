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

    // RESULT FIFO
    input logic                  rec_valid,
    input logic                  rec_ready,
    input logic                  rec_reserved,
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
    .rec_valid        (rec.valid),
    .rec_ready        (rec.ready),
    .rec_reserved     (rec.reserved),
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
