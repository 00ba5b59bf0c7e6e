// Shot commands, sequencer to randomizer.
interface jrb_rcmd_if;
  import jrb_pkg::*;

  logic  valid;
  logic  ready;
  rcmd_t cmd;

  modport src(output valid, output cmd, input ready);
  modport dst(input valid, input cmd, output ready);
endinterface
