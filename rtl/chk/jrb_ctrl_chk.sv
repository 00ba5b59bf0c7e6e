// Assertions on the job sequencer, bound into every jrb_ctrl.
module jrb_ctrl_chk
  import jrb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     job_valid,
    input logic    [    SLOT_W-1:0] job_slot,
    input logic    [   JOBID_W-1:0] job_id,
    input mode_e                    job_mode,
    input logic    [        NQ-1:0] job_mask,
    input logic    [           2:0] job_queued,
    input logic                     job_fetch,
    input logic                     job_abort,
    input logic                     job_retire,
    input logic                     job_busy,
    input logic                     job_aborting,
    input logic                     rcmd_valid,
    input logic                     rcmd_ready,
    input rcmd_t                    rcmd_cmd,
    input logic                     shot_valid,
    input logic                     shot_ready,
    input shot_t                    shot_desc,
    input logic                     shot_started,
    input logic    [  SHOTID_W-1:0] shot_started_id,
    input logic                     shot_idle,
    input logic                     flush_abort,
    input logic                     flush_flush,
    input logic                     flush_keep_valid,
    input logic    [  SHOTID_W-1:0] flush_keep_id,
    input logic                     jobend_valid,
    input logic                     jobend_ready,
    input jobend_t                  jobend_token,
    input logic    [           2:0] held,
    input logic    [           2:0] drop_left,
    input logic    [JOBQ_DEPTH-1:0] ring_held,
    input logic                     ring_open,
    input logic    [  SHOTID_W-1:0] next_id
);

  localparam int unsigned PTR_W = $clog2(JOBQ_DEPTH);

  // SHADOW STATE
  logic [  SHOTID_W-1:0] expect_start;  // next shot the emitter may start
  logic [  SHOTID_W-1:0] expect_issue;  // next descriptor the emitter may take
  logic [  SHOTID_W-1:0] last_start;
  logic                  any_start;
  logic [   JOBID_W-1:0] fetched_id                                            [JOBQ_DEPTH];
  logic [     PTR_W-1:0] fetch_ptr;
  logic [     PTR_W-1:0] token_ptr;
  logic                  shot_take;
  logic                  token_take;

  // ASSIGNMENT JOBS HELD
  // counted from the fetch and retire order alone
  logic [JOBQ_DEPTH-1:0] run_assign;  // by fetch order
  logic [     PTR_W-1:0] retire_ptr;
  logic [       PTR_W:0] assign_held;

  assign assign_held = (PTR_W + 1)'($countones(run_assign));
  assign shot_take   = shot_valid && shot_ready;
  assign token_take  = jobend_valid && jobend_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_start <= '0;
      expect_issue <= '0;
      last_start   <= '0;
      any_start    <= 1'b0;
      fetch_ptr    <= '0;
      token_ptr    <= '0;
      retire_ptr   <= '0;
      run_assign   <= '0;
    end else begin
      if (flush_flush) begin
        expect_start <= next_id;
        expect_issue <= next_id;
      end else begin
        if (shot_started) begin
          expect_start <= shot_started_id + 1'b1;
        end
        if (shot_take) begin
          expect_issue <= shot_desc.tag.shot_id + 1'b1;
        end
      end
      if (shot_started) begin
        last_start <= shot_started_id;
        any_start  <= 1'b1;
      end
      if (job_fetch) begin
        fetched_id[fetch_ptr] <= job_id;
        fetch_ptr             <= fetch_ptr + 1'b1;
      end
      if (job_retire) begin
        retire_ptr             <= retire_ptr + 1'b1;
        run_assign[retire_ptr] <= 1'b0;
      end
      if (job_fetch) begin
        run_assign[fetch_ptr] <= !job_aborting && job_mode inside {MODE_ASSIGN1, MODE_ASSIGN2};
      end
      if (token_take) begin
        token_ptr <= token_ptr + 1'b1;
      end
    end
  end

  // HANDSHAKES
  // An abort may withdraw a command or descriptor that was never taken, in
  // the cycle the flush drops it everywhere.
  rcmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcmd_valid && !rcmd_ready && !flush_abort |=> rcmd_valid && $stable(
      rcmd_cmd
  ));

  shot_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    shot_valid && !shot_ready && !flush_abort |=> shot_valid && $stable(
      shot_desc
  ));

  token_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobend_valid && !jobend_ready |=> jobend_valid && $stable(
      jobend_token
  ));

  fetch_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_fetch |-> job_valid);

  // SHOT STREAMS
  rcmd_rb_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcmd_valid |-> rcmd_cmd.mode inside {MODE_RB1, MODE_RB2});

  rcmd_matches_shot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcmd_valid && shot_valid |-> rcmd_cmd.shot_id == shot_desc.tag.shot_id
      && rcmd_cmd.seq_idx == shot_desc.tag.seq_idx && rcmd_cmd.len_idx == shot_desc.tag.len_idx
      && rcmd_cmd.new_block == (shot_desc.tag.shot == '0));

  shot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    shot_take && !flush_flush |-> shot_desc.tag.shot_id == expect_issue);

  shot_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    shot_valid |-> shot_desc.res_beats == result_beats(
      shot_desc.tag.mode, shot_desc.tag.mask
  ) && (!shot_desc.tag.last_job || shot_desc.tag.last_blk));

  start_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    shot_started |-> shot_started_id == expect_start);

  // The progress proof assumes this of the emitter: an RB shot has its
  // Cliffords only once the randomizer took its command.
  start_after_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    shot_started |-> !(rcmd_valid && rcmd_cmd.shot_id == shot_started_id));

  start_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) shot_started && !job_aborting |-> ring_open);

  // ABORT
  abort_passed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_abort == (job_abort && !job_aborting));

  flush_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) flush_flush |-> $past(
      flush_abort
  ) && job_aborting);

  flush_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_abort && (job_busy || job_queued != '0) |=> flush_flush);

  keep_is_last_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_flush && flush_keep_valid |-> any_start && flush_keep_id == last_start);

  no_start_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) job_aborting |-> !shot_started);

  no_issue_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) job_aborting |-> !shot_valid && !rcmd_valid);

  fetch_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_aborting && job_fetch |-> drop_left != '0);

  // JOB ACCOUNTING
  held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 3'(JOBQ_DEPTH));

  retire_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_retire |-> held != '0);

  ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_fetch |-> !(&ring_held));

  token_in_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobend_valid |-> jobend_token.job_id == fetched_id[token_ptr]);

  token_done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobend_valid && jobend_token.status == JOB_DONE |-> jobend_token.shots_started != '0);

  busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_aborting || !shot_idle || held != '0 |-> job_busy);

  // ASSIGNMENT BANKS
  // Statistics has NBANK matrix banks and frees one only with its job's
  // job-end record, so more assignment jobs held would share a bank.
  assign_banks :
  assert property (@(posedge clk) disable iff (!rst_n) assign_held <= (PTR_W + 1)'(NBANK));

  // PROGRESS
  // Shadow of the jobs fetched to run whose last descriptor has not been
  // loaded, and of the drops owed to an abort. A descriptor is loaded in the
  // cycle before it is first presented.
  localparam int unsigned RUN_W = PTR_W + 1;

  logic             shot_seen;
  logic             fresh;
  logic             fresh_last;
  logic [RUN_W-1:0] running_count;
  logic [RUN_W-1:0] running;
  logic             run_fetch;
  logic [RUN_W-1:0] drops;
  logic [RUN_W-1:0] jobs_held;  // fetched, not retired
  logic             bank_ok;
  logic             due_base;
  logic             waiting;

  assign fresh      = shot_valid && !shot_seen;
  assign fresh_last = fresh && shot_desc.tag.last_job;
  assign running    = running_count - RUN_W'(fresh_last);
  assign run_fetch  = job_fetch && !job_aborting;
  assign bank_ok    = !(job_mode inside {MODE_ASSIGN1, MODE_ASSIGN2}) || assign_held < (PTR_W + 1)'(NBANK);
  assign due_base   = job_valid && !job_abort && !job_aborting && bank_ok;
  assign waiting    = shot_valid && !shot_ready || rcmd_valid && !rcmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shot_seen     <= 1'b0;
      running_count <= '0;
      drops         <= '0;
      jobs_held     <= '0;
    end else begin
      shot_seen <= shot_valid;
      if (flush_abort) running_count <= '0;
      else running_count <= running + RUN_W'(run_fetch);
      if (flush_abort) drops <= RUN_W'(job_queued);
      else if (job_fetch && job_aborting) drops <= drops - 1'b1;
      jobs_held <= jobs_held + RUN_W'(job_fetch) - RUN_W'(job_retire);
    end
  end

  // The first descriptor of a fetched job is presented within three cycles of
  // the fetch, not counting cycles in which a presented item waits for ready.
  logic              first_open;
  logic [SLOT_W-1:0] first_slot;
  logic [       3:0] first_wait;
  logic              first_seen;

  assign first_seen = fresh && shot_desc.tag.slot == first_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_abort) begin
      first_open <= 1'b0;
      first_wait <= '0;
    end else if (run_fetch) begin
      first_open <= 1'b1;
      first_slot <= job_slot;
      first_wait <= 4'd1;
    end else if (first_open && !first_seen) begin
      if (!waiting) first_wait <= first_wait + 1'b1;
    end else begin
      first_open <= 1'b0;
    end
  end

  fetch_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) due_base && running == '0 |-> job_fetch);

  fetch_at_last_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    due_base && running == RUN_W'(1) ##1 fresh_last |-> $past(
      job_fetch
  ));

  issue_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    running != '0 && !shot_valid && !rcmd_valid && !job_abort && !job_aborting |=> fresh);

  first_shot_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_open |-> first_wait < 4'd3 || first_seen && first_wait == 4'd3);

  drop_each_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_aborting && drops != '0 |-> job_valid && job_fetch);

  aborting_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_aborting && !flush_flush && drops == '0 && job_retire && jobs_held == RUN_W'(1) && !job_fetch
      |=> job_aborting ##1 !job_aborting);

  // COVER
  first_shot_late :
  cover property (@(posedge clk) disable iff (!rst_n) first_seen && first_open && first_wait == 4'd3);

  assign_fetch_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_fetch && !job_aborting && assign_held == (PTR_W + 1)'(NBANK)
      && job_mode inside {MODE_ASSIGN1, MODE_ASSIGN2});

  abort_with_start :
  cover property (@(posedge clk) disable iff (!rst_n) flush_flush && flush_keep_valid);

  abort_with_drops :
  cover property (@(posedge clk) disable iff (!rst_n) flush_flush && drop_left != '0);

  abort_while_idle :
  cover property (@(posedge clk) disable iff (!rst_n) flush_abort && !job_busy && job_queued == '0);

  second_abort :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && job_aborting);

  // ASSIGN1 job with all eight groups held from fetch while two assignment jobs are held
  cp_assign_third_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_fetch && !job_aborting && assign_held == (PTR_W + 1)'(NBANK)
      && job_mode == MODE_ASSIGN1 && job_mask == '1);

endmodule

bind jrb_ctrl jrb_ctrl_chk u_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job.valid),
    .job_slot        (job.slot),
    .job_id          (job.job.job_id),
    .job_mode        (job.job.mode),
    .job_mask        (job.job.mask),
    .job_queued      (job.queued),
    .job_fetch       (job.fetch),
    .job_abort       (job.abort),
    .job_retire      (job.retire),
    .job_busy        (job.busy),
    .job_aborting    (job.aborting),
    .rcmd_valid      (rcmd.valid),
    .rcmd_ready      (rcmd.ready),
    .rcmd_cmd        (rcmd.cmd),
    .shot_valid      (shot.valid),
    .shot_ready      (shot.ready),
    .shot_desc       (shot.shot),
    .shot_started    (shot.started),
    .shot_started_id (shot.started_id),
    .shot_idle       (shot.idle),
    .flush_abort     (flush.abort),
    .flush_flush     (flush.flush),
    .flush_keep_valid(flush.keep_valid),
    .flush_keep_id   (flush.keep_id),
    .jobend_valid    (jobend.valid),
    .jobend_ready    (jobend.ready),
    .jobend_token    (jobend.token),
    .held            (held),
    .drop_left       (drop_left),
    .ring_held       (ring_held),
    .ring_open       (ring_open),
    .next_id         (next_id)
);
