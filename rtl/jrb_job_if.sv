// Job queue head, abort and retirement, host port to sequencer.
interface jrb_job_if;
  import jrb_pkg::*;

  logic              valid;  // an unfetched job waits at the fetch pointer
  job_t              job;
  logic [SLOT_W-1:0] slot;  // its queue entry
  logic [       2:0] queued;  // unfetched jobs
  logic              fetch;  // pulse: advance the fetch pointer
  logic              abort;  // pulse: abort written
  logic              retire;  // pulse: oldest entry's job-end record written
  logic              busy;  // sequencer holds a job, a shot or an abort
  logic              aborting;  // dropped jobs wait for their job-end records

  modport host(
      output valid,
      output job,
      output slot,
      output queued,
      input fetch,
      output abort,
      output retire,
      input busy,
      input aborting
  );
  modport ctrl(
      input valid,
      input job,
      input slot,
      input queued,
      output fetch,
      input abort,
      input retire,
      output busy,
      output aborting
  );
endinterface
