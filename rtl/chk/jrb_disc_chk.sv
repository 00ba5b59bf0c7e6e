// Bound assertions of the discriminator.
module jrb_disc_chk
  import jrb_pkg::*;
#(
    parameter int unsigned LATENCY = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input cfg_t                     cfg,
    input logic                     iq_valid,
    input logic                     iq_invalid,
    input tag_t                     iq_tag,
    input logic [NQ-1:0][ACC_W-1:0] iq_i,
    input logic [NQ-1:0][ACC_W-1:0] iq_q,
    input logic                     state_valid,
    input logic                     state_invalid,
    input tag_t                     state_tag,
    input logic [NQ-1:0]            state_state
);

  // REFERENCE STATE
  // Full-width products of the projection, compared at once.
  logic [NQ-1:0] expected;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      longint projection;
      longint level;
      projection = longint'($signed(cfg.coef_i[q])) * (longint'($signed(iq_i[q])) >>> 16) +
          longint'($signed(cfg.coef_q[q])) * (longint'($signed(iq_q[q])) >>> 16);
      level = longint'($signed(cfg.thresh[q])) * 512;
      expected[q] = projection >= level;
    end
  end

  logic [LATENCY-1:0][NQ-1:0] expected_pipe;

  always_ff @(posedge clk) begin
    expected_pipe <= {expected_pipe[LATENCY-2:0], expected};
  end

  // LATENCY AND PASS-THROUGH
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) iq_valid |-> ##LATENCY state_valid);

  a_no_spurious_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid |-> $past(iq_valid, LATENCY));

  a_tag_passed :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid |-> state_tag == $past(
      iq_tag, LATENCY
  ) && state_invalid == $past(
      iq_invalid, LATENCY
  ));

  a_state_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid |-> state_state == expected_pipe[LATENCY-1]);

endmodule

bind jrb_disc jrb_disc_chk #(
    .LATENCY(DISC_LATENCY)
) u_disc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .iq_valid     (iq.valid),
    .iq_invalid   (iq.invalid),
    .iq_tag       (iq.tag),
    .iq_i         (iq.i),
    .iq_q         (iq.q),
    .state_valid  (state.valid),
    .state_invalid(state.invalid),
    .state_tag    (state.tag),
    .state_state  (state.state)
);
