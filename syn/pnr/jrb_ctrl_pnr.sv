// Sequencer unit with its interface ports brought out flat for layout.
module jrb_ctrl_pnr
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic              job_valid,
    input  job_t              job_job,
    input  logic [SLOT_W-1:0] job_slot,
    input  logic [       2:0] job_queued,
    output logic              job_fetch,
    input  logic              job_abort,
    input  logic              job_retire,
    output logic              job_busy,
    output logic              job_aborting,

    // RANDOM COMMANDS
    output logic  rcmd_valid,
    output rcmd_t rcmd_cmd,
    input  logic  rcmd_ready,

    // SHOTS
    output logic                 shot_valid,
    output shot_t                shot_shot,
    input  logic                 shot_ready,
    input  logic                 shot_started,
    input  logic  [SHOTID_W-1:0] shot_started_id,
    input  logic                 shot_idle,

    // FLUSH
    output logic                flush_abort,
    output logic                flush_flush,
    output logic                flush_keep_valid,
    output logic [SHOTID_W-1:0] flush_keep_id,

    // JOB END
    output logic    jobend_valid,
    output jobend_t jobend_token,
    input  logic    jobend_ready
);

  jrb_job_if job_bus ();
  jrb_rcmd_if rcmd_bus ();
  jrb_shot_if shot_bus ();
  jrb_flush_if flush_bus ();
  jrb_jobend_if jobend_bus ();

  // JOB
  assign job_bus.valid = job_valid;
  assign job_bus.job = job_job;
  assign job_bus.slot = job_slot;
  assign job_bus.queued = job_queued;
  assign job_fetch = job_bus.fetch;
  assign job_bus.abort = job_abort;
  assign job_bus.retire = job_retire;
  assign job_busy = job_bus.busy;
  assign job_aborting = job_bus.aborting;

  // RANDOM COMMANDS
  assign rcmd_valid = rcmd_bus.valid;
  assign rcmd_cmd = rcmd_bus.cmd;
  assign rcmd_bus.ready = rcmd_ready;

  // SHOTS
  assign shot_valid = shot_bus.valid;
  assign shot_shot = shot_bus.shot;
  assign shot_bus.ready = shot_ready;
  assign shot_bus.started = shot_started;
  assign shot_bus.started_id = shot_started_id;
  assign shot_bus.idle = shot_idle;

  // FLUSH
  assign flush_abort = flush_bus.abort;
  assign flush_flush = flush_bus.flush;
  assign flush_keep_valid = flush_bus.keep_valid;
  assign flush_keep_id = flush_bus.keep_id;

  // JOB END
  assign jobend_valid = jobend_bus.valid;
  assign jobend_token = jobend_bus.token;
  assign jobend_bus.ready = jobend_ready;

  jrb_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job_bus.ctrl),
      .rcmd  (rcmd_bus.src),
      .shot  (shot_bus.src),
      .flush (flush_bus.src),
      .jobend(jobend_bus.src)
  );

endmodule
