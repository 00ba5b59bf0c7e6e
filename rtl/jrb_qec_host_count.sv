// Saturating event counter of the register unit.
module jrb_qec_host_count
  import jrb_qec_pkg::*;
#(
    parameter int unsigned ADD_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             zero,   // CTRL.COUNTERS, wins over an increment
    input  logic [ADD_W-1:0] add,
    output logic [CNT_W-1:0] count
);

  if (ADD_W == 1) begin : g_step
    // A one-bit event only enables the register, so that a late pulse from a
    // port handshake does not ride the carry chain.
    always_ff @(posedge clk) begin
      if (!rst_n || zero) count <= '0;
      else if (add[0] && count != '1) count <= count + 1'b1;
    end
  end else begin : g_sum
    logic [CNT_W:0] sum;

    assign sum = {1'b0, count} + (CNT_W + 1)'(add);

    always_ff @(posedge clk) begin
      if (!rst_n || zero) count <= '0;
      else if (sum[CNT_W]) count <= '1;
      else count <= sum[CNT_W-1:0];
    end
  end

endmodule
