// Result FIFO reservations: emitter reserves, statistics releases.
interface jrb_res_if;
  import jrb_pkg::*;

  logic       req;  // held until grant
  logic [6:0] req_beats;
  logic       grant;  // pulse: reserved
  logic       release_valid;  // pulse: unused reservation returned
  logic [6:0] release_beats;

  modport host(input req, input req_beats, output grant, input release_valid, input release_beats);
  modport emit(output req, output req_beats, input grant);
  modport stats(output release_valid, output release_beats);
endinterface
