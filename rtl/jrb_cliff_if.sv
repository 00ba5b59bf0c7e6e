// Cliffords to the emitter, credit-controlled, one channel a group.
interface jrb_cliff_if;
  import jrb_pkg::*;

  logic   [NQ-1:0] valid;  // only with a credit in hand
  cliff_t [NQ-1:0] data;
  logic   [NQ-1:0] credit;  // pulse: one input entry freed

  modport src(output valid, output data, input credit);
  modport dst(input valid, input data, output credit);
endinterface
