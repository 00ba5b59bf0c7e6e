// Holdoff timer between the end of one shot and the start of the next.
module jrb_emit_holdoff
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [   REP_W-1:0] rep_delay,
    input logic [SETTLE_W-1:0] settle,

    input  logic end_rep,     // pulse: end event timed by REP_DELAY
    input  logic end_settle,  // pulse: end event timed by SETTLE
    output logic elapsed      // a first beat loaded now is presented late enough
);

  // The count runs three ahead of the cycles since the event. This covers the registered
  // compare, the registered start request and the output register.
  localparam logic [REP_W-1:0] RESET_COUNT = REP_W'(3);
  localparam logic [REP_W-1:0] EVENT_COUNT = REP_W'(4);

  logic [REP_W-1:0] count;
  logic             use_settle;
  logic [REP_W-1:0] delay;

  assign delay = use_settle ? REP_W'(settle) : rep_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= RESET_COUNT;
      use_settle <= 1'b0;
      elapsed <= 1'b0;
    end else if (end_rep || end_settle) begin
      count <= EVENT_COUNT;
      use_settle <= !end_rep;
      elapsed <= 1'b0;
    end else begin
      if (count != '1) count <= count + REP_W'(1);
      elapsed <= count >= delay;
    end
  end

endmodule
