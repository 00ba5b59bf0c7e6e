// Discriminator unit with its interface ports brought out flat for layout.
module jrb_disc_pnr
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // INTEGRATED VALUES
    input logic                     iq_valid,
    input logic                     iq_invalid,
    input tag_t                     iq_tag,
    input logic [NQ-1:0][ACC_W-1:0] iq_i,
    input logic [NQ-1:0][ACC_W-1:0] iq_q,

    // STATES
    output logic          state_valid,
    output logic          state_invalid,
    output tag_t          state_tag,
    output logic [NQ-1:0] state_state
);

  jrb_iq_if iq_bus ();
  jrb_state_if state_bus ();

  // INTEGRATED VALUES
  assign iq_bus.valid = iq_valid;
  assign iq_bus.invalid = iq_invalid;
  assign iq_bus.tag = iq_tag;
  assign iq_bus.i = iq_i;
  assign iq_bus.q = iq_q;

  // STATES
  assign state_valid = state_bus.valid;
  assign state_invalid = state_bus.invalid;
  assign state_tag = state_bus.tag;
  assign state_state = state_bus.state;

  jrb_disc u_disc (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .iq   (iq_bus.dst),
      .state(state_bus.src)
  );

endmodule
