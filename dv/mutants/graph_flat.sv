// Flat-port wrapper of the decoding graph for the equivalence proof of a mutant.
module graph_flat #(
    parameter int unsigned D = 5,
    parameter int unsigned TYPE = 0,
    localparam int unsigned S = (D * D - 1) / 2,
    localparam int unsigned W = 2 * D
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     start,
    input  logic [$clog2(W + 1)-1:0] rows,
    input  logic [          W*S-1:0] defects,
    input  logic                     down_edge,
    input  logic                     up_edge,
    output logic                     busy,
    output logic                     done,
    output logic [        W*D*D-1:0] corr,
    output logic [            S-1:0] carry
);

  jrb_qec_graph_if #(
      .W    (W),
      .S    (S),
      .NDATA(D * D)
  ) graph_bus ();

  assign graph_bus.start     = start;
  assign graph_bus.rows      = rows;
  assign graph_bus.defects   = defects;
  assign graph_bus.down_edge = down_edge;
  assign graph_bus.up_edge   = up_edge;
  assign busy                = graph_bus.busy;
  assign done                = graph_bus.done;
  assign corr                = graph_bus.corr;
  assign carry               = graph_bus.carry;

  jrb_qec_graph #(
      .D   (D),
      .TYPE(TYPE)
  ) u_graph (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .graph(graph_bus.graph)
  );

endmodule
