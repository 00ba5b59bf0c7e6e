// Job queue head and abort, host port to sequencer.
interface jrb_job_if;
  import jrb_pkg::*;

  logic                valid;  // an unfetched job waits at the fetch pointer
  job_t                job;
  logic [SLOT_W-1:0]   slot;  // its queue entry
  logic                fetch;  // pulse: advance the fetch pointer
  logic                abort;  // pulse: abort written
  logic                busy;  // sequencer holds a job or an abort is unwinding

  modport host(output valid, output job, output slot, input fetch, output abort, input busy);
  modport ctrl(input valid, input job, input slot, output fetch, input abort, output busy);
endinterface
