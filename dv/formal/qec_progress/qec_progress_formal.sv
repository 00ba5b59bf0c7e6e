// Formal harness of the window time of one decoding graph at D = 3, from any state at a start.
module qec_progress_formal
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned D      = 3,
    parameter  int unsigned TYPE   = TYPE_Z,
    parameter  int unsigned ROWS   = 2 * D,            // rows of the longest window proved
    localparam int unsigned S      = (D * D - 1) / 2,
    localparam int unsigned W      = 2 * D,
    localparam int unsigned NDATA  = D * D,
    localparam int unsigned ROWS_W = $clog2(W + 1),
    localparam int unsigned TIME_W = 8
) (
    input logic              clk,
    input logic [ROWS_W-1:0] rows,
    input logic [   W*S-1:0] defects,
    input logic              down_edge,
    input logic              up_edge
);

  jrb_qec_graph_if #(
      .W    (W),
      .S    (S),
      .NDATA(NDATA)
  ) graph_bus ();

  jrb_qec_graph #(
      .D   (D),
      .TYPE(TYPE)
  ) dut (
      .clk  (clk),
      .rst_n(1'b1),
      .clear(1'b0),
      .graph(graph_bus.graph)
  );

  // ONE WINDOW FROM ANY STATE
  // The window starts in the first cycle, with the pass control idle as after reset, a clear
  // or a done, and every vertex, edge and row flag at any value.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign graph_bus.start = first;
  assign graph_bus.rows = rows;
  assign graph_bus.defects = defects;
  assign graph_bus.down_edge = down_edge;
  assign graph_bus.up_edge = up_edge;

  always_comb begin
    if (first) begin
      assume (!dut.busy_q && !dut.load_q && !dut.hold_q && !dut.grow_q && !dut.done_q);
      assume ((rows != '0) && (rows <= ROWS_W'(ROWS)));
      assume ((defects >> (int'(rows) * S)) == '0);
    end
  end

  // WINDOW TIME
  // Cycles from the start, and the specification's bound for the window's rows.
  logic [TIME_W-1:0] cycles;
  logic [ROWS_W-1:0] window_rows;
  logic [TIME_W-1:0] bound;

  always_ff @(posedge clk) begin
    if (first) begin
      cycles      <= TIME_W'(1);
      window_rows <= rows;
    end else if (cycles != '1) begin
      cycles <= cycles + 1'b1;
    end
  end

  assign bound = TIME_W'(4 + (D - 1) * (3 * int'(window_rows) * S / 2 + 3));

  always_comb begin
    if (!first) begin
      p_done_in_time : assert (!graph_bus.busy || (cycles <= bound));
      p_done_once : assert (!graph_bus.done || graph_bus.busy);
    end
  end

endmodule
