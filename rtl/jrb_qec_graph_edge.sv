// One edge of the decoding graph, growing by a half-step for each active end.
module jrb_qec_graph_edge (
    input  logic clk,
    input  logic load,
    input  logic grow,
    input  logic end_a_active,
    input  logic end_b_active,
    output logic full
);

  logic half;

  always_ff @(posedge clk) begin
    if (load) begin
      half <= 1'b0;
      full <= 1'b0;
    end else if (grow) begin
      half <= half | end_a_active | end_b_active;
      full <= full | (end_a_active & end_b_active) | (half & (end_a_active | end_b_active));
    end
  end

endmodule
