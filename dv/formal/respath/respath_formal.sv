// Formal harness of the result path: statistics and the result FIFO, with a short record queue.
module respath_formal
  import jrb_pkg::*;
#(
    parameter int unsigned RECQ_DEPTH = 8,  // record queue entries, 40 when shipped
    parameter int unsigned MAX_GROUPS = 1  // enabled groups of a job
) (
    input logic          clk,
    input logic          rst_n,
    input logic          req,           // the emitter asks for the next shot
    input logic          readout,       // the oldest started shot is read out
    input logic          invalid,
    input logic          shot_last_blk,
    input logic          shot_last_job,
    input logic          abort,
    input logic          drop,          // end a queued job unstarted after an abort
    input logic          next_job,
    input mode_e         next_mode,
    input logic [NQ-1:0] next_mask,
    input logic          tready
);

  localparam int unsigned CNT_W = 3;
  localparam int unsigned SUM_W = RESQ_CNT_W + 2;
  localparam int unsigned INFLIGHT = 2;  // started shots not yet read out

  jrb_state_if state ();
  jrb_jobend_if jobend ();
  jrb_rec_if rec ();
  jrb_res_if res ();
  jrb_status_if status ();

  logic               tvalid;
  logic [AXIS_DW-1:0] tdata;
  logic               tlast;

  jrb_stats #(
      .RECQ_DEPTH(RECQ_DEPTH)
  ) u_stats (
      .clk   (clk),
      .rst_n (rst_n),
      .state (state),
      .jobend(jobend),
      .rec   (rec),
      .res   (res),
      .status(status)
  );

  jrb_host_resq u_resq (
      .clk              (clk),
      .rst_n            (rst_n),
      .res              (res),
      .rec              (rec),
      .m_axis_res_tvalid(tvalid),
      .m_axis_res_tready(tready),
      .m_axis_res_tdata (tdata),
      .m_axis_res_tlast (tlast)
  );

  // SEQUENCER AND EMITTER MODEL
  // One job runs at a time. Its shots start at a grant, are read out in
  // start order, and its job-end token is queued at its last start or at an
  // abort. After an abort the queued jobs end as dropped, and no job runs
  // until every job has retired.
  logic                 job_active;
  mode_e                job_mode;
  logic  [      NQ-1:0] job_mask;
  logic  [JOBSHOT_W-1:0] job_started;
  logic                 unwinding;  // aborted, jobs not yet retired
  logic  [   CNT_W-1:0] jobs_open;  // begun and not retired
  logic                 start;
  logic                 ends_job;

  // started shots waiting for their readout
  mode_e   [INFLIGHT-1:0]         fly_mode;
  logic    [INFLIGHT-1:0][NQ-1:0] fly_mask;
  logic    [INFLIGHT-1:0]         fly_blk;
  logic    [INFLIGHT-1:0]         fly_last;
  logic    [INFLIGHT-1:0]         fly_next;  // first readout of its job
  logic    [         1:0]         fly_count;

  // job-end tokens waiting for statistics, and their readout fence
  jobend_t [JOBQ_DEPTH-1:0]       tok_fifo;
  logic  [   CNT_W-1:0] tok_count;
  logic  [   CNT_W-1:0] fence;  // tokens queued before the job of the next readout

  assign res.req       = req && job_active && !unwinding && fly_count < 2'(INFLIGHT) &&
      tok_count < CNT_W'(JOBQ_DEPTH);
  assign res.req_beats = result_beats(job_mode, job_mask);
  assign start         = res.grant;
  assign ends_job      = start && shot_last_job;

  logic abort_now;
  logic drop_now;
  logic token_push;
  jobend_t token_new;
  logic begin_job;

  assign abort_now  = abort && job_active && !unwinding;
  assign drop_now   = drop && unwinding && !job_active && jobs_open < CNT_W'(JOBQ_DEPTH);
  assign token_push = ends_job || abort_now || drop_now;
  assign begin_job  = next_job && !job_active && !unwinding && next_mask != '0 &&
      $countones(next_mask) <= MAX_GROUPS && next_mask[NQ-1:NPAIR] == '0 &&
      jobs_open < CNT_W'(JOBQ_DEPTH) && tok_count < CNT_W'(JOBQ_DEPTH);

  always_comb begin
    token_new               = '0;
    token_new.mode          = drop_now ? next_mode : job_mode;
    token_new.mask          = drop_now ? next_mask : job_mask;
    token_new.status        = ends_job ? JOB_DONE : JOB_ABORTED;
    token_new.shots_started = drop_now ? '0 : job_started + JOBSHOT_W'(start);
  end

  // readout of the oldest started shot
  logic read_now;
  logic token_take;

  // Readouts come at least three cycles apart (the shortest shot gives five).
  logic [1:0] read_recent;

  assign read_now   = readout && fly_count != '0 && !(fly_next[0] && fence != '0) &&
      read_recent == '0;
  assign token_take = jobend.valid && jobend.ready;

  assign jobend.valid = tok_count != '0;
  assign jobend.token = tok_fifo[0];

  always_comb begin
    state.valid       = read_now;
    state.invalid     = invalid;
    state.state       = '0;
    state.tag         = '0;
    state.tag.mode    = fly_mode[0];
    state.tag.mask    = fly_mask[0];
    state.tag.last_blk = fly_blk[0] || fly_last[0];
    state.tag.last_job = fly_last[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active  <= 1'b0;
      job_started <= '0;
      unwinding   <= 1'b0;
      jobs_open   <= '0;
      fly_count   <= '0;
      tok_count   <= '0;
      fence       <= '0;
      read_recent <= '0;
    end else begin
      read_recent <= {read_recent[0], read_now};
      // jobs
      if (begin_job) begin
        job_active  <= 1'b1;
        job_mode    <= next_mode;
        job_mask    <= next_mask;
        job_started <= '0;
      end else if (ends_job || abort_now) begin
        job_active <= 1'b0;
      end else if (start) begin
        job_started <= job_started + 1'b1;
      end
      if (abort_now) unwinding <= 1'b1;
      else if (unwinding && jobs_open == '0 && !drop_now) unwinding <= 1'b0;
      jobs_open <= jobs_open + CNT_W'(begin_job) + CNT_W'(drop_now) - CNT_W'(rec.retire);

      // shots in flight
      for (int i = 0; i < INFLIGHT; i++) begin
        int unsigned from;
        from = read_now ? i + 1 : i;
        if (from < INFLIGHT) begin
          fly_mode[i] <= fly_mode[from];
          fly_mask[i] <= fly_mask[from];
          fly_blk[i]  <= fly_blk[from];
          fly_last[i] <= fly_last[from];
          fly_next[i] <= fly_next[from];
        end
        if (start && 32'(fly_count) - 32'(read_now) == i) begin
          fly_mode[i] <= job_mode;
          fly_mask[i] <= job_mask;
          fly_blk[i]  <= shot_last_blk;
          fly_last[i] <= shot_last_job;
          fly_next[i] <= job_started == '0;
        end
      end
      fly_count <= fly_count + 2'(start) - 2'(read_now);

      // tokens
      for (int i = 0; i < JOBQ_DEPTH; i++) begin
        int unsigned from;
        from = token_take ? i + 1 : i;
        if (from < JOBQ_DEPTH) tok_fifo[i] <= tok_fifo[from];
        if (token_push && 32'(tok_count) - 32'(token_take) == i) tok_fifo[i] <= token_new;
      end
      tok_count <= tok_count + CNT_W'(token_push) - CNT_W'(token_take);

      // A job's first readout waits until every earlier token is taken.
      if (begin_job) fence <= tok_count - CNT_W'(token_take) + CNT_W'(token_push);
      else if (token_take && fence != '0) fence <= fence - 1'b1;
    end
  end

  // ENVIRONMENT
  logic out_of_init = 1'b0;

  always_ff @(posedge clk) out_of_init <= 1'b1;

  always @(posedge clk) begin
    if (!out_of_init) assume (!rst_n);
  end

  // PROPERTIES
  logic [SUM_W-1:0] promised;
  logic [SUM_W-1:0] reserved_out;
  logic             quiet;

  assign promised     = SUM_W'(u_resq.occupancy) + SUM_W'(u_resq.reserved);
  assign reserved_out = SUM_W'(rec.valid && rec.ready && rec.reserved) +
      (res.release_valid ? SUM_W'(res.release_beats) : '0);
  assign quiet        = !job_active && fly_count == '0 && tok_count == '0 && jobs_open == '0 &&
      !unwinding;

  logic [3:0] quiet_for;

  always_ff @(posedge clk) begin
    if (!rst_n || !quiet) quiet_for <= '0;
    else if (quiet_for != '1) quiet_for <= quiet_for + 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      // the reservation never lets the FIFO overflow
      p_reserved_room : assert (!(rec.valid && rec.reserved) || rec.ready);
      p_promised : assert (promised <= SUM_W'(RESQ_DEPTH));
      p_not_negative : assert (reserved_out <= SUM_W'(u_resq.reserved));
      // no record is lost in the record queue
      p_recq_room : assert (32'(u_stats.recq_count) + 32'(u_stats.enq_count) <= RECQ_DEPTH);
      // every granted reservation is used or returned
      p_idle_free : assert (quiet_for < 4'd2 || u_resq.reserved == '0);
      p_tokens : assert (!jobend.valid || jobend.ready);
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_quiet_after_job : cover (quiet_for == 4'd2 && u_resq.occupancy != '0);
      c_partial : cover (u_stats.partial_close);
      c_dropped : cover (rec.valid && rec.ready && !rec.reserved);
      c_release : cover (res.release_valid && u_stats.held);
    end
  end

endmodule
