// Four-entry job queue with push, fetch and retire pointers.
module jrb_host_jobq
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        push,
    input  job_t                        push_job,
    input  logic                        abort,
    input  logic                        retire,
    output logic [$clog2(JOBQ_DEPTH):0] count,     // pushed and not retired

    jrb_job_if.host job
);

  localparam int unsigned PTR_W = $clog2(JOBQ_DEPTH) + 1;

  job_t             entry                                       [JOBQ_DEPTH];
  logic [PTR_W-1:0] tail;  // next entry to push
  logic [PTR_W-1:0] tail_seen;  // tail as the sequencer sees it
  logic [PTR_W-1:0] head;  // oldest entry, freed at retire
  logic [PTR_W-1:0] fetch;  // next entry for the sequencer
  logic [PTR_W-1:0] fetch_next;
  logic             take;

  assign count      = tail - head;

  // SEQUENCER VIEW
  // The sequencer sees a push one cycle late. An ABORT and PUSH in one CTRL write pulse the
  // abort in the cycle the push lands, so the dropped count sent with the abort excludes it.
  assign job.queued = 3'(tail_seen - fetch);
  assign job.valid  = tail_seen != fetch;
  assign job.job    = entry[fetch[PTR_W-2:0]];
  assign job.slot   = fetch[SLOT_W-1:0];
  assign job.abort  = abort;
  assign job.retire = retire;

  assign take       = job.valid && job.fetch;

  // A retired entry that was never fetched (a dropped job) takes the fetch pointer along.
  always_comb begin
    fetch_next = fetch + PTR_W'(take);
    if (retire && fetch == head) fetch_next = head + 1'b1;
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail      <= '0;
      tail_seen <= '0;
      head      <= '0;
      fetch     <= '0;
    end else begin
      if (push) tail <= tail + 1'b1;
      tail_seen <= tail;
      if (retire) head <= head + 1'b1;
      fetch <= fetch_next;
    end
  end

  // ENTRIES
  always_ff @(posedge clk) begin
    if (push) entry[tail[PTR_W-2:0]] <= push_job;
  end

endmodule
