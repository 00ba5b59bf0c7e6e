// One decoding window from the decoder's window control to its graph.
interface jrb_qec_graph_if #(
    parameter int unsigned W = 10,
    parameter int unsigned S = 12,
    parameter int unsigned NDATA = 25,
    localparam int unsigned ROWS_W = $clog2(W + 1)
);
  logic               start;  // pulse, inputs below are valid in this cycle
  logic [ ROWS_W-1:0] rows;  // 1 .. W rows in the window
  logic [    W*S-1:0] defects;  // row r, stabilizer s at r*S + s; rows past rows are zero
  logic               down_edge;  // row 0 has edges down to the boundary
  logic               up_edge;  // the top row has edges up to the boundary
  logic               busy;  // from start to done
  logic               done;  // pulse, corrections valid from now until the next start
  logic [W*NDATA-1:0] corr;  // row r, data qubit q at r*NDATA + q
  logic [      S-1:0] carry;  // stabilizer edges between rows C-1 and C in the correction

  modport dec(
      output start,
      output rows,
      output defects,
      output down_edge,
      output up_edge,
      input busy,
      input done,
      input corr,
      input carry
  );
  modport graph(
      input start,
      input rows,
      input defects,
      input down_edge,
      input up_edge,
      output busy,
      output done,
      output corr,
      output carry
  );
endinterface
