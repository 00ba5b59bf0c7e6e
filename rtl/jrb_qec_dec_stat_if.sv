// Window events of one decoder, to the register unit.
interface jrb_qec_dec_stat_if;
  import jrb_qec_pkg::*;

  logic                    window_done;  // pulse: the last row of a window was pushed
  logic [     WTIME_W-1:0] window_cycles;  // its time, valid with window_done
  logic [WEIGHT_ADD_W-1:0] weight_add;  // data corrections in a row pushed now
  logic                    busy;  // a window is loaded or decoding or committing
  logic [     ROUND_W-1:0] frontier;

  modport dec(
      output window_done,
      output window_cycles,
      output weight_add,
      output busy,
      output frontier
  );
  modport host(
      input window_done,
      input window_cycles,
      input weight_add,
      input busy,
      input frontier
  );
endinterface
