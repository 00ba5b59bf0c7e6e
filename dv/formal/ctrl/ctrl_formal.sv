// Formal harness of the job sequencer behind the job queue, both at their shipped sizes.
module ctrl_formal
  import jrb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                push,
    input job_t                push_job,
    input logic                abort,
    input logic                retire,
    input logic                rcmd_ready,
    input logic                shot_ready,
    input logic                started,
    input logic                idle,
    input logic                jobend_ready
);

  localparam int unsigned CNT_W = $clog2(JOBQ_DEPTH) + 1;
  localparam int unsigned PTR_W = $clog2(JOBQ_DEPTH);
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned FIRST_BOUND = 3;  // fetch to first descriptor, cycles without a wait

  logic [CNT_W-1:0] queue_count;

  jrb_job_if job ();
  jrb_rcmd_if rcmd ();
  jrb_shot_if shot ();
  jrb_flush_if flush ();
  jrb_jobend_if jobend ();

  jrb_host_jobq u_jobq (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .push_job(push_job),
      .abort   (abort),
      .retire  (retire),
      .count   (queue_count),
      .job     (job)
  );

  jrb_ctrl dut (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job),
      .rcmd  (rcmd),
      .shot  (shot),
      .flush (flush),
      .jobend(jobend)
  );

  assign rcmd.ready   = rcmd_ready;
  assign shot.ready   = shot_ready;
  assign shot.started = started;
  assign shot.idle    = idle;
  assign jobend.ready = jobend_ready;

  function automatic logic is_assign(mode_e mode);
    return mode == MODE_ASSIGN1 || mode == MODE_ASSIGN2;
  endfunction

  // EMITTER AND STATISTICS MODEL
  logic [         1:0] unstarted;  // descriptors taken by the emitter, not started
  logic [SHOTID_W-1:0] taken_id;  // id of the last descriptor taken
  logic [   CNT_W-1:0] tokens;  // job-end tokens taken and not yet retired
  logic                shot_take;

  assign shot_take = shot.valid && shot.ready;
  assign shot.started_id = taken_id - SHOTID_W'(unstarted) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unstarted <= '0;
      taken_id  <= '0;
      tokens    <= '0;
    end else begin
      if (flush.flush) unstarted <= '0;
      else unstarted <= unstarted + 2'(shot_take) - 2'(started);
      if (shot_take) taken_id <= shot.shot.tag.shot_id;
      tokens <= tokens + CNT_W'(jobend.valid && jobend.ready) - CNT_W'(retire);
    end
  end

  // SEQUENCER SHADOW
  // Jobs fetched to run whose last descriptor has not been loaded, assignment
  // jobs fetched to run and not retired, and the drops still owed to an abort.
  logic                  shot_seen;  // shot.valid last cycle
  logic                  fresh;  // a descriptor is presented for the first time
  logic                  fresh_last;
  logic [     CNT_W-1:0] running_count;
  logic [     CNT_W-1:0] running;
  logic                  run_fetch;
  logic [JOBQ_DEPTH-1:0] run_assign;  // by fetch order
  logic [     PTR_W-1:0] fetch_ptr;
  logic [     PTR_W-1:0] retire_ptr;
  logic [       PTR_W:0] assign_held;
  logic [     CNT_W-1:0] drops;
  logic [     CNT_W-1:0] held;  // fetched, not retired

  assign fresh         = shot.valid && !shot_seen;
  assign fresh_last    = fresh && shot.shot.tag.last_job;
  assign running       = running_count - CNT_W'(fresh_last);
  assign run_fetch     = job.fetch && !job.aborting;
  assign assign_held   = (PTR_W + 1)'($countones(run_assign));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shot_seen     <= 1'b0;
      running_count <= '0;
      run_assign    <= '0;
      fetch_ptr     <= '0;
      retire_ptr    <= '0;
      drops         <= '0;
      held          <= '0;
    end else begin
      shot_seen <= shot.valid;
      if (flush.abort) running_count <= '0;
      else running_count <= running + CNT_W'(run_fetch);
      if (retire) begin
        run_assign[retire_ptr] <= 1'b0;
        retire_ptr             <= retire_ptr + 1'b1;
      end
      if (job.fetch) begin
        run_assign[fetch_ptr] <= run_fetch && is_assign(job.job.mode);
        fetch_ptr             <= fetch_ptr + 1'b1;
      end
      if (flush.abort) drops <= CNT_W'(job.queued);
      else if (job.fetch && job.aborting) drops <= drops - 1'b1;
      held <= held + CNT_W'(job.fetch) - CNT_W'(retire);
    end
  end

  // ENVIRONMENT
  // Registers push only into a free entry. A job retires after statistics
  // took its job-end token. The emitter holds at most two unstarted
  // descriptors, starts them in order, starts none while an abort unwinds,
  // and is not idle while it holds one. An RB shot starts only after the
  // randomizer took its command, because its Cliffords come from there.
  logic out_of_init = 1'b0;

  always_ff @(posedge clk) out_of_init <= 1'b1;

  always @(posedge clk) begin
    if (!out_of_init) assume (!rst_n);
    if (rst_n) begin
      assume (!push || queue_count < CNT_W'(JOBQ_DEPTH));
      assume (!retire || tokens != '0);
      assume (!shot_ready || unstarted < 2'd2);
      assume (!started || unstarted != '0 && !job.aborting);
      assume (!idle || unstarted == '0);
      assume (!(started && rcmd.valid && rcmd.cmd.shot_id == shot.started_id));
    end
  end

  // PROGRESS PROPERTIES
  // A job at the queue head is fetched in the cycle its conditions hold: no
  // abort, no other job with shots left to issue, and for an assignment job
  // fewer than NBANK assignment jobs held.
  logic fetch_due;
  logic bank_ok;

  assign bank_ok   = !is_assign(job.job.mode) || assign_held < (PTR_W + 1)'(NBANK);
  assign fetch_due = job.valid && !job.abort && !job.aborting && bank_ok && running == '0;

  // The next job is fetched in the cycle its predecessor's last shot enters
  // the issue register, which is presented one cycle later.
  logic gap_due;
  logic gap_fetched;

  always_ff @(posedge clk) begin
    gap_due     <= rst_n && job.valid && !job.abort && !job.aborting && bank_ok &&
        running == CNT_W'(1);
    gap_fetched <= job.fetch;
  end

  // A job with shots left loads its next shot in the cycle after both sides
  // took the last one.
  logic issue_due;

  always_ff @(posedge clk) begin
    issue_due <= rst_n && running != '0 && !shot.valid && !rcmd.valid && !job.abort &&
        !job.aborting;
  end

  // The first descriptor of a fetched job is presented within FIRST_BOUND
  // cycles of the fetch, not counting cycles in which a presented command or
  // descriptor waits for its ready.
  logic              first_open;
  logic [SLOT_W-1:0] first_slot;
  logic [WAIT_W-1:0] first_wait;
  logic              first_seen;
  logic              waiting;

  assign first_seen = fresh && shot.shot.tag.slot == first_slot;
  assign waiting    = shot.valid && !shot.ready || rcmd.valid && !rcmd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush.abort) begin
      first_open <= 1'b0;
      first_wait <= '0;
    end else if (run_fetch) begin
      first_open <= 1'b1;
      first_slot <= job.slot;
      first_wait <= WAIT_W'(1);
    end else if (first_open && !first_seen) begin
      if (!waiting) first_wait <= first_wait + 1'b1;
    end else begin
      first_open <= 1'b0;
    end
  end

  // After an abort the jobs queued at the abort are fetched one a cycle, and
  // ABORTING falls in the second cycle after the last held job retires.
  logic abort_end_1;
  logic abort_end_2;

  always_ff @(posedge clk) begin
    abort_end_1 <= rst_n && job.aborting && !flush.flush && drops == '0 && retire &&
        held == CNT_W'(1) && !job.fetch;
    abort_end_2 <= rst_n && abort_end_1;
  end

  // Ring shape for the induction: held entries run from the head, the ended
  // ones first, and each undecided job is the current one or has its last
  // shot loaded and not started.
  logic [CNT_W-1:0] ring_count;
  logic [CNT_W-1:0] ring_ended_count;
  logic [CNT_W-1:0] ends_in_flight;

  assign ring_count = held - tokens;

  always_comb begin
    ring_ended_count = '0;
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      ring_ended_count = ring_ended_count + CNT_W'(dut.ring_held[i] && dut.ring_ended[i]);
    end
    ends_in_flight = '0;
    for (int k = 0; k < 2; k++) begin
      if (k < 32'(unstarted)) begin
        ends_in_flight = ends_in_flight + CNT_W'(dut.shot_ends_job[taken_id - SHOTID_W'(k)]);
      end
    end
    if (dut.shot_pending) begin
      ends_in_flight = ends_in_flight + CNT_W'(dut.shot_ends_job[dut.stage.tag.shot_id]);
    end
  end

  always_comb begin
    if (rst_n) begin
      i_decide : assert (dut.ring_decide == dut.ring_head + PTR_W'(ring_ended_count));
      for (int i = 0; i < JOBQ_DEPTH; i++) begin
        assert (!dut.ring_held[i] || dut.ring_ended[i] ==
                (CNT_W'(PTR_W'(PTR_W'(i) - dut.ring_head)) < ring_ended_count));
      end
      i_open : assert (job.aborting || ring_count - ring_ended_count ==
                       ends_in_flight + CNT_W'(dut.cur_valid));
      i_youngest : assert (job.aborting || dut.cur_valid ||
                           !(dut.shot_pending || unstarted != '0) ||
                           dut.shot_ends_job[dut.next_id - 1'b1]);
      i_rcmd_shot : assert (job.aborting || !dut.rcmd_pending || dut.shot_pending ||
                            unstarted != '0 && taken_id == dut.stage.tag.shot_id);
      i_drop_idle : assert (job.aborting || drops == '0);
      i_drop_queued : assert (CNT_W'(job.queued) >= drops);
      i_abort_empty : assert (!job.aborting || flush.flush || unstarted == '0);
      i_stage_job : assert (job.aborting || !(dut.shot_pending || dut.rcmd_pending) ||
                            dut.stage.tag.slot == fetch_ptr - 1'b1 -
                            PTR_W'(dut.shot_ends_job[dut.stage.tag.shot_id] && dut.cur_valid));
      i_stage_cur : assert (!(dut.shot_pending || dut.rcmd_pending) || !dut.cur_valid ||
                            dut.shot_ends_job[dut.stage.tag.shot_id] ||
                            dut.stage.tag.slot == dut.cur_slot);
      i_stage_slot : assert (!(dut.shot_pending || dut.rcmd_pending) ||
                             CNT_W'(PTR_W'(dut.stage.tag.slot - retire_ptr)) >= tokens &&
                             CNT_W'(PTR_W'(dut.stage.tag.slot - retire_ptr)) < held);
      i_cur_slot : assert (!dut.cur_valid || dut.cur_slot == fetch_ptr - 1'b1 && CNT_W'(PTR_W'(dut.cur_slot - retire_ptr)) >= tokens &&
                           CNT_W'(PTR_W'(dut.cur_slot - retire_ptr)) < held);
      i_stage_id : assert (!(dut.shot_pending || dut.rcmd_pending) ||
                           dut.stage.tag.shot_id == dut.next_id - 1'b1);
      i_taken_id : assert (job.aborting || unstarted == '0 ||
                           taken_id == dut.next_id - 1'b1 - SHOTID_W'(dut.shot_pending));
    end
  end

  always_comb begin
    if (rst_n) begin
      p_fetch : assert (!fetch_due || job.fetch);
      p_fetch_gap : assert (!(gap_due && fresh_last) || gap_fetched);
      p_issue : assert (!issue_due || fresh);
      p_first : assert (!first_open || first_seen || first_wait < WAIT_W'(FIRST_BOUND));
      p_first_bound : assert (!first_seen || !first_open || first_wait <= WAIT_W'(FIRST_BOUND));
      p_drop : assert (!(job.aborting && drops != '0) || job.valid && job.fetch);
      p_abort_end : assert (!abort_end_1 || job.aborting);
      p_abort_fall : assert (!abort_end_2 || !job.aborting);
      p_banks : assert (assign_held <= (PTR_W + 1)'(NBANK));

      // reachability
      c_first : cover (first_seen && first_open && first_wait == WAIT_W'(FIRST_BOUND));
      c_gap : cover (gap_due && fresh_last && gap_fetched);
      c_abort_end : cover (abort_end_2 && held == '0);
      c_drop : cover (job.aborting && drops == CNT_W'(2) && job.fetch);
      c_bank_wait : cover (job.valid && is_assign(job.job.mode) && !bank_ok && running == '0);

      // induction strengthening
      i_held : assert (dut.held == held && held == CNT_W'(u_jobq.fetch - u_jobq.head));
      i_tokens : assert ((CNT_W + 1)'($countones(dut.ring_held)) + (CNT_W + 1)'(tokens) ==
                         (CNT_W + 1)'(held));
      i_drops : assert (dut.drop_left == drops);
      i_running : assert (running <= CNT_W'(1) && dut.cur_valid == (running != '0));
      i_queue : assert (CNT_W'(u_jobq.tail - u_jobq.head) <= CNT_W'(JOBQ_DEPTH) &&
                        CNT_W'(u_jobq.fetch - u_jobq.head) <= CNT_W'(u_jobq.tail - u_jobq.head) &&
                        CNT_W'(u_jobq.tail_seen - u_jobq.fetch) <= CNT_W'(u_jobq.tail - u_jobq.fetch) &&
                        CNT_W'(u_jobq.tail - u_jobq.tail_seen) <= CNT_W'(1));
      i_cur_held : assert (!(dut.cur_valid || dut.shot_pending || dut.rcmd_pending) || held != '0);
      i_seen : assert (!fresh || dut.shot_pending);
      i_fetch_ptr : assert (fetch_ptr == u_jobq.fetch[PTR_W-1:0]);
      i_retire_ptr : assert (retire_ptr == u_jobq.head[PTR_W-1:0] && retire_ptr == dut.retire_slot);
      i_banks : assert (dut.bank_held == run_assign);
      i_first_cur : assert (!first_open || first_seen || dut.cur_valid && dut.cur_slot == first_slot);
      i_first_stage : assert (!first_open || first_seen || !shot.valid ||
                              shot.shot.tag.slot != first_slot);
      i_first_wait : assert (!first_open || first_seen ||
                             ((dut.shot_pending || dut.rcmd_pending) ? first_wait == WAIT_W'(1) :
                                                                       first_wait <= WAIT_W'(2)));
      i_aborting : assert (!job.aborting || !dut.cur_valid && !dut.shot_pending &&
                           !dut.rcmd_pending && running == '0 && !first_open);
      i_unstarted : assert (unstarted <= 2'd2);
      i_ring_tail : assert (dut.ring_tail == fetch_ptr);
      i_ring_head : assert (dut.ring_head == retire_ptr + PTR_W'(tokens));
      for (int i = 0; i < JOBQ_DEPTH; i++) begin
        assert (dut.ring_held[i] == (CNT_W'(PTR_W'(PTR_W'(i) - dut.ring_head)) < held - tokens));
        assert (CNT_W'(PTR_W'(PTR_W'(i) - retire_ptr)) < held || !run_assign[i]);
      end
    end
  end

endmodule
