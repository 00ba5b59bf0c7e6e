// Integrated I and Q per tone, demodulator to discriminator.
interface jrb_iq_if;
  import jrb_pkg::*;

  logic                     valid;  // pulse
  logic                     invalid;  // readout marked invalid
  tag_t                     tag;
  logic [NQ-1:0][ACC_W-1:0] i;
  logic [NQ-1:0][ACC_W-1:0] q;

  modport src(output valid, output invalid, output tag, output i, output q);
  modport dst(input valid, input invalid, input tag, input i, input q);
endinterface
