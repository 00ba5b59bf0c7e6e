// Registered two-qubit tableau product A B, B applied first.
module jrb_cliff2_mul
  import jrb_cliff2_pkg::*;
(
    input  logic clk,
    input  logic en,
    input  tab_t a,
    input  tab_t b,
    output tab_t ab
);

  always_ff @(posedge clk) begin
    if (en) ab <= compose(a, b);
  end

endmodule
