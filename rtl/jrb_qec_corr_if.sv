// Committed correction rows and the frontier of one decoder, to the frame unit.
interface jrb_qec_corr_if #(
    parameter int unsigned NDATA = 25
);
  import jrb_qec_pkg::*;

  logic               valid;
  logic               ready;
  logic [ROUND_W-1:0] round;  // round of the committed row
  logic [  NDATA-1:0] bits;  // data qubit q flipped in that round
  logic [ROUND_W-1:0] frontier;  // every layer of an earlier round is committed and pushed

  modport dec(output valid, input ready, output round, output bits, output frontier);
  modport frame(input valid, output ready, input round, input bits, input frontier);
endinterface
