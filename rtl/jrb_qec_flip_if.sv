// Flip slots of forwarded measures, from the frame unit to the pairing unit.
interface jrb_qec_flip_if;
  import jrb_qec_pkg::*;

  logic               reserve;  // pulse: a measure enters the op output register
  logic               room;  // a slot can be reserved in this cycle
  logic [QUBIT_W-1:0] qubit;
  logic               basis;  // 0 Z, 1 X
  logic               fill;  // pulse: the frame pointer executes the oldest unfilled measure
  logic               flip;  // its frame bit

  modport frame(output reserve, input room, output qubit, output basis, output fill, output flip);
  modport meas(input reserve, output room, input qubit, input basis, input fill, input flip);
endinterface
