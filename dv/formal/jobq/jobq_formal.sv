// Formal harness of the job queue at its shipped depth of four entries.
module jobq_formal
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input job_t push_job,
    input logic abort,
    input logic retire,
    input logic fetch,
    input logic pick      // the push to track
);

  localparam int unsigned CNT_W = $clog2(JOBQ_DEPTH) + 1;
  localparam int unsigned IDX_W = $clog2(JOBQ_DEPTH);

  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_QUEUED  = 2'd1,
    TRACK_FETCHED = 2'd2
  } track_e;

  logic [CNT_W-1:0] count;

  jrb_job_if job ();

  jrb_host_jobq dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .push_job(push_job),
      .abort   (abort),
      .retire  (retire),
      .count   (count),
      .job     (job)
  );

  assign job.fetch    = fetch;
  assign job.busy     = 1'b0;
  assign job.aborting = 1'b0;

  // SHADOW QUEUE
  logic [CNT_W-1:0] unfetched;  // pushed, not fetched
  logic [CNT_W-1:0] held;  // fetched, not retired
  logic             pushed_last;  // pushed last cycle, not yet seen by the sequencer
  logic [CNT_W-1:0] visible;
  logic [IDX_W-1:0] fetched_total;  // fetches since reset, modulo the depth
  logic             take;
  logic [  CNT_W:0] stored;

  assign visible = unfetched - CNT_W'(pushed_last);
  assign take    = fetch && job.valid;
  assign stored  = (CNT_W + 1)'(unfetched) + (CNT_W + 1)'(held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unfetched     <= '0;
      held          <= '0;
      pushed_last   <= 1'b0;
      fetched_total <= '0;
    end else begin
      unfetched     <= unfetched + CNT_W'(push) - CNT_W'(take);
      held          <= held + CNT_W'(take) - CNT_W'(retire);
      pushed_last   <= push;
      fetched_total <= fetched_total + IDX_W'(take);
    end
  end

  // TRACKED ENTRY
  // One push, chosen by the solver, is recorded with the number of entries
  // ahead of it. It must be the entry presented when that number reaches zero.
  track_e           track;
  job_t             track_job;
  logic [CNT_W-1:0] track_ahead;
  logic [IDX_W-1:0] track_index;  // queue entry, for the induction only
  logic             track_take;

  assign track_take = take && track == TRACK_QUEUED && track_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
    end else if (track == TRACK_IDLE && push && pick) begin
      track       <= TRACK_QUEUED;
      track_job   <= push_job;
      track_ahead <= unfetched - CNT_W'(take);
      track_index <= dut.tail[IDX_W-1:0];
    end else if (track == TRACK_QUEUED && take) begin
      if (track_ahead == '0) track <= TRACK_FETCHED;
      else track_ahead <= track_ahead - 1'b1;
    end
  end

  // ENVIRONMENT
  // Registers push only into a free entry, and a job retires only after it
  // was fetched, as the sequencer and statistics do.
  logic out_of_init = 1'b0;

  always_ff @(posedge clk) out_of_init <= 1'b1;

  always @(posedge clk) begin
    if (!out_of_init) assume (!rst_n);
    if (rst_n) begin
      assume (!push || stored < (CNT_W + 1)'(JOBQ_DEPTH));
      assume (!retire || held != '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // full and empty exact
      p_count : assert ((CNT_W + 1)'(count) == stored);
      p_valid : assert (job.valid == (visible != '0));
      p_queued : assert (job.queued == 3'(visible));
      // order kept, nothing lost or duplicated
      p_order : assert (!track_take || job.job == track_job);
      p_slot : assert (job.slot == fetched_total);
      // pulses passed through
      p_abort : assert (job.abort == abort);
      p_retire : assert (job.retire == retire);

      // induction strengthening on the pointers and the tracked entry
      i_unfetched : assert (CNT_W'(dut.tail - dut.fetch) == unfetched);
      i_held : assert (CNT_W'(dut.fetch - dut.head) == held);
      i_seen : assert (dut.tail_seen == dut.tail - CNT_W'(pushed_last));
      i_pushed : assert (!pushed_last || unfetched != '0);
      i_room : assert (stored <= (CNT_W + 1)'(JOBQ_DEPTH));
      i_slot : assert (dut.fetch[IDX_W-1:0] == fetched_total);
      i_ahead : assert (track != TRACK_QUEUED || track_ahead < unfetched);
      i_index : assert (track != TRACK_QUEUED ||
                        track_index == dut.fetch[IDX_W-1:0] + track_ahead[IDX_W-1:0]);
      i_entry : assert (track != TRACK_QUEUED || dut.entry[track_index] == track_job);
    end
  end

endmodule
