// Measure trigger to the demodulator and window end back to the emitter.
interface jrb_meas_if;
  import jrb_pkg::*;

  logic meas;  // pulse: cycle of the MEAS beat handshake
  tag_t tag;
  logic win_end;  // pulse: cycle after the last window beat, or after a forced close
  logic ready;  // a window opened now integrates with its combined weights

  modport emit(output meas, output tag, input win_end, input ready);
  modport demod(input meas, input tag, output win_end, output ready);
endinterface
