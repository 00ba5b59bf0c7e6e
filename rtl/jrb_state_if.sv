// Discriminated states per physical qubit, to emitter and statistics.
interface jrb_state_if;
  import jrb_pkg::*;

  logic          valid;  // pulse
  logic          invalid;
  tag_t          tag;
  logic [NQ-1:0] state;  // 1: excited

  modport src(output valid, output invalid, output tag, output state);
  modport dst(input valid, input invalid, input tag, input state);
endinterface
