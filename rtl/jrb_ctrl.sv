// Job sequencer that walks queued jobs into shots and unwinds aborts.
module jrb_ctrl
  import jrb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          jrb_job_if.ctrl   job,
          jrb_rcmd_if.src   rcmd,
          jrb_shot_if.src   shot,
          jrb_flush_if.src  flush,
          jrb_jobend_if.src jobend
);

  localparam int unsigned NSHOTID = 1 << SHOTID_W;
  localparam int unsigned HELD_W = $clog2(JOBQ_DEPTH + 1);
  localparam int unsigned RING_W = $clog2(JOBQ_DEPTH);

  // ABORT AND FETCH
  logic abort_take;  // abort passed on this cycle
  logic abort_engage;  // and there is work to unwind
  logic flush_due;
  logic aborting;
  logic [HELD_W-1:0] drop_left;  // queued jobs still to fetch and drop
  logic [HELD_W-1:0] held;  // fetched jobs not yet retired
  logic run_fetch;  // the next job may run
  logic run_take;  // and has a bank if it needs one
  logic drop_fetch;

  // ASSIGNMENT BANKS
  logic [JOBQ_DEPTH-1:0] bank_held;  // running assignment jobs by queue entry
  logic [SLOT_W-1:0] retire_slot;  // oldest queue entry
  logic fetch_assign;
  logic bank_free;

  // CURRENT JOB
  logic cur_valid;
  logic [SLOT_W-1:0] cur_slot;
  logic [JOBID_W-1:0] cur_job_id;
  mode_e cur_mode;
  logic cur_assign;
  logic [NQ-1:0] cur_mask;
  logic [NQ-1:0][QW-1:0] cur_qmap;
  logic [NLEN_MAX-1:0][LEN_W-1:0] cur_len;
  logic [SEED_W-1:0] cur_seed;
  logic cur_ilv_en;
  logic [CIDX_W-1:0] cur_ilv_idx;
  logic cur_reset_en;
  logic [RES_BEATS_W-1:0] cur_res_beats;
  logic [SHOT_W-1:0] cur_shot_last;
  logic [LENIDX_W-1:0] cur_len_last;
  logic [SEQ_W-1:0] cur_seq_last;

  // WALK
  logic [SEQ_W-1:0] seq_count;
  logic [LENIDX_W-1:0] len_count;
  logic [SHOT_W-1:0] shot_count;
  logic block_last;
  logic len_last;
  logic seq_last;
  logic job_last;

  // ISSUE STAGE
  shot_t stage;
  logic [SEED_W-1:0] stage_seed;
  logic stage_new_block;
  logic rcmd_pending;
  logic shot_pending;
  logic stage_busy;
  logic stage_load;
  logic [SHOTID_W-1:0] next_id;
  logic [NSHOTID-1:0] shot_ends_job;  // by shot id

  // STARTS
  logic started_any;
  logic [SHOTID_W-1:0] started_last_id;
  logic start_count;
  logic start_ends_job;

  // JOB-END RING
  jobend_t ring[JOBQ_DEPTH];
  logic [JOBQ_DEPTH-1:0] ring_held;
  logic [JOBQ_DEPTH-1:0] ring_ended;
  logic [JOBQ_DEPTH-1:0] ring_held_next;
  logic [JOBQ_DEPTH-1:0] ring_ended_next;
  logic [RING_W-1:0] ring_head;
  logic [RING_W-1:0] ring_decide;  // oldest job without a decided end
  logic [RING_W-1:0] ring_tail;
  logic [RING_W-1:0] ring_tail_next;
  logic ring_open;  // the job at ring_decide is waiting for its end
  logic ring_pop;
  logic [JOBSHOT_W-1:0] start_total;  // shots started by the job at ring_decide
  logic [JOBSHOT_W-1:0] start_total_next;

  // ABORT AND FETCH

  // A second abort while one unwinds is not passed on, because it would close
  // the window of the shot that the first abort kept.
  assign abort_take = job.abort && !aborting;
  assign abort_engage = abort_take && (held != '0 || job.queued != '0 || !shot.idle);

  assign flush.abort = abort_take;
  assign flush.flush = flush_due;

  // While the emitter holds an unstarted descriptor it is not idle, so the
  // keep can name a shot that has already finished. No unit holds work for
  // that id, and no unstarted shot can share it.
  assign flush.keep_valid = started_any && !shot.idle;
  assign flush.keep_id = started_last_id;

  // Nothing is fetched or loaded in the abort cycle, so the queued count
  // taken with the abort is exact.
  assign run_fetch = job.valid && !job.abort && !aborting && (!cur_valid || (stage_load && job_last));
  assign run_take = run_fetch && (bank_free || !fetch_assign);
  assign drop_fetch = job.valid && aborting && drop_left != '0;
  assign job.fetch = run_take || drop_fetch;

  assign job.aborting = aborting;
  assign job.busy = held != '0 || !shot.idle || aborting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_due <= 1'b0;
      aborting  <= 1'b0;
      drop_left <= '0;
    end else begin
      flush_due <= abort_engage;
      if (abort_engage) begin
        aborting  <= 1'b1;
        drop_left <= HELD_W'(job.queued);
      end else begin
        if (drop_fetch) begin
          drop_left <= drop_left - 1'b1;
        end
        if (aborting && !flush_due && drop_left == '0 && held == '0) begin
          aborting <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(job.fetch) - HELD_W'(job.retire);
    end
  end

  // ASSIGNMENT BANKS

  // Statistics counts an assignment job into one of NBANK matrix banks, taken
  // in turn, and frees the bank with the job-end record. An assignment job is
  // therefore fetched to run only while fewer than NBANK assignment jobs are
  // held, so its readouts never reach a bank whose records are still queued.
  assign fetch_assign = job.job.mode inside {MODE_ASSIGN1, MODE_ASSIGN2};
  assign bank_free = $countones(bank_held) < NBANK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_held   <= '0;
      retire_slot <= '0;
    end else begin
      if (job.retire) begin
        bank_held[retire_slot] <= 1'b0;
        retire_slot            <= retire_slot + 1'b1;
      end
      if (run_take && fetch_assign) begin
        bank_held[job.slot] <= 1'b1;
      end
    end
  end

  // CURRENT JOB

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
    end else if (abort_engage) begin
      cur_valid <= 1'b0;
    end else if (run_take) begin
      cur_valid <= 1'b1;
    end else if (stage_load && job_last) begin
      cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (run_take) begin
      cur_slot      <= job.slot;
      cur_job_id    <= job.job.job_id;
      cur_mode      <= job.job.mode;
      cur_assign    <= job.job.mode inside {MODE_ASSIGN1, MODE_ASSIGN2};
      cur_mask      <= job.job.mask;
      cur_qmap      <= job.job.qmap;
      cur_len       <= job.job.len;
      cur_seed      <= job.job.seed;
      cur_ilv_en    <= job.job.ilv_en && job.job.mode inside {MODE_RB1, MODE_RB2};
      cur_ilv_idx   <= job.job.ilv_idx;
      cur_reset_en  <= job.job.reset_en;
      cur_res_beats <= result_beats(job.job.mode, job.job.mask);
      cur_shot_last <= job.job.shots - 1'b1;
      cur_seq_last  <= SEQ_W'(job.job.nseq - 1'b1);
      case (job.job.mode)
        MODE_RB1, MODE_RB2: cur_len_last <= LENIDX_W'(job.job.nlen - 1'b1);
        MODE_ASSIGN1:       cur_len_last <= LENIDX_W'(1);
        MODE_ASSIGN2:       cur_len_last <= LENIDX_W'(3);
      endcase
    end
  end

  // WALK

  assign block_last = shot_count == cur_shot_last;
  assign len_last   = len_count == cur_len_last;
  assign seq_last   = seq_count == cur_seq_last;
  assign job_last   = block_last && len_last && seq_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_count  <= '0;
      len_count  <= '0;
      shot_count <= '0;
    end else if (run_take) begin
      seq_count  <= '0;
      len_count  <= '0;
      shot_count <= '0;
    end else if (stage_load) begin
      if (!block_last) begin
        shot_count <= shot_count + 1'b1;
      end else begin
        shot_count <= '0;
        if (!len_last) begin
          len_count <= len_count + 1'b1;
        end else begin
          len_count <= '0;
          seq_count <= seq_count + 1'b1;
        end
      end
    end
  end

  // ISSUE STAGE

  // The stage reloads only once both sides have taken it, so no ready input
  // reaches the wide load enable. A shot and its readout take at least two
  // cycles, so one load every other cycle keeps up.
  assign stage_busy = rcmd_pending || shot_pending;
  assign stage_load = cur_valid && !stage_busy && !job.abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcmd_pending <= 1'b0;
      shot_pending <= 1'b0;
    end else if (abort_engage) begin
      rcmd_pending <= 1'b0;
      shot_pending <= 1'b0;
    end else if (stage_load) begin
      rcmd_pending <= !cur_assign;
      shot_pending <= 1'b1;
    end else begin
      if (rcmd.ready) begin
        rcmd_pending <= 1'b0;
      end
      if (shot.ready) begin
        shot_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage.tag.shot_id  <= next_id;
      stage.tag.slot     <= cur_slot;
      stage.tag.job_id   <= cur_job_id;
      stage.tag.mode     <= cur_mode;
      stage.tag.mask     <= cur_mask;
      stage.tag.qmap     <= cur_qmap;
      stage.tag.seq_idx  <= seq_count;
      stage.tag.len_idx  <= len_count;
      stage.tag.length   <= cur_assign ? '0 : cur_len[len_count];
      stage.tag.shot     <= shot_count;
      stage.tag.last_blk <= block_last;
      stage.tag.last_job <= job_last;
      stage.ilv_en       <= cur_ilv_en;
      stage.ilv_idx      <= cur_ilv_idx;
      stage.reset_en     <= cur_reset_en;
      stage.res_beats    <= cur_res_beats;
      stage_seed         <= cur_seed;
      stage_new_block    <= shot_count == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_id       <= '0;
      shot_ends_job <= '0;
    end else if (stage_load) begin
      next_id                <= next_id + 1'b1;
      shot_ends_job[next_id] <= job_last;
    end
  end

  assign rcmd.valid = rcmd_pending;
  assign rcmd.cmd.shot_id = stage.tag.shot_id;
  assign rcmd.cmd.new_block = stage_new_block;
  assign rcmd.cmd.mode = stage.tag.mode;
  assign rcmd.cmd.mask = stage.tag.mask;
  assign rcmd.cmd.seed = stage_seed;
  assign rcmd.cmd.seq_idx = stage.tag.seq_idx;
  assign rcmd.cmd.len_idx = stage.tag.len_idx;
  assign rcmd.cmd.length = stage.tag.length;
  assign rcmd.cmd.ilv_en = stage.ilv_en;
  assign rcmd.cmd.ilv_idx = stage.ilv_idx;

  assign shot.valid = shot_pending;
  assign shot.shot = stage;

  // STARTS

  // Starts reported while an abort unwinds are ignored. The emitter starts no
  // shot from the abort cycle on, and the flush has already decided every end.
  assign start_count = shot.started && !aborting;
  assign start_ends_job = shot_ends_job[shot.started_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_any     <= 1'b0;
      started_last_id <= '0;
    end else if (shot.started) begin
      started_any     <= 1'b1;
      started_last_id <= shot.started_id;
    end
  end

  // JOB-END RING

  // One entry per fetched job, in fetch order. Entries from ring_head up to
  // ring_decide have their end decided and wait for statistics to take the
  // token; entries from ring_decide to ring_tail are still running or waiting.
  assign ring_open = ring_held[ring_decide] && !ring_ended[ring_decide];
  assign ring_pop = jobend.valid && jobend.ready;
  assign ring_tail_next = ring_tail + RING_W'(job.fetch);
  assign start_total_next = start_total + 1'b1;

  assign jobend.valid = ring_held[ring_head] && ring_ended[ring_head];
  assign jobend.token = ring[ring_head];

  always_comb begin
    ring_held_next  = ring_held;
    ring_ended_next = ring_ended;
    if (ring_pop) begin
      ring_held_next[ring_head] = 1'b0;
    end
    if (flush_due) begin
      ring_ended_next = ring_ended | ring_held;
    end
    if (start_count && start_ends_job) begin
      ring_ended_next[ring_decide] = 1'b1;
    end
    if (job.fetch) begin
      ring_held_next[ring_tail]  = 1'b1;
      ring_ended_next[ring_tail] = drop_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_held   <= '0;
      ring_ended  <= '0;
      ring_head   <= '0;
      ring_decide <= '0;
      ring_tail   <= '0;
      start_total <= '0;
    end else begin
      ring_held  <= ring_held_next;
      ring_ended <= ring_ended_next;
      ring_tail  <= ring_tail_next;
      if (ring_pop) begin
        ring_head <= ring_head + 1'b1;
      end
      if (flush_due || drop_fetch) begin
        ring_decide <= ring_tail_next;
        start_total <= '0;
      end else if (start_count) begin
        if (start_ends_job) begin
          ring_decide <= ring_decide + 1'b1;
          start_total <= '0;
        end else begin
          start_total <= start_total_next;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job.fetch) begin
      ring[ring_tail].job_id        <= job.job.job_id;
      ring[ring_tail].mode          <= job.job.mode;
      ring[ring_tail].mask          <= job.job.mask;
      ring[ring_tail].status        <= JOB_ABORTED;
      ring[ring_tail].shots_started <= '0;
    end
    if (start_count && start_ends_job) begin
      ring[ring_decide].status        <= JOB_DONE;
      ring[ring_decide].shots_started <= start_total_next;
    end
    if (flush_due && ring_open) begin
      ring[ring_decide].shots_started <= start_total;
    end
  end

endmodule
