// Job-end tokens in job order, sequencer to statistics.
interface jrb_jobend_if;
  import jrb_pkg::*;

  logic    valid;
  logic    ready;
  jobend_t token;

  modport src(output valid, output token, input ready);
  modport dst(input valid, input token, output ready);
endinterface
