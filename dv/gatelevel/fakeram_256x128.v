// Simulation model of the ASAP7 fakeram_256x128 macro, one port and no write mask.
`timescale 1ns / 10ps
module fakeram_256x128 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [127:0] wd_in,
    output reg [127:0] rd_out
);

`ifdef JRB_FAKERAM_HOLD
`define JRB_FAKERAM_IDLE rd_out
`else
`define JRB_FAKERAM_IDLE {128{1'bx}}
`endif

  reg [127:0] mem[0:255];
  integer row;

  // The Liberty gives rd_out a clock arc on every rising edge and no hold
  // condition, so the data of a read is kept only to the next edge. After a
  // write or an idle edge the output is unknown, unless JRB_FAKERAM_HOLD
  // models a macro that keeps its last read.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= `JRB_FAKERAM_IDLE;
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      // unknown control: the row written, or all of them, is lost
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) for (row = 0; row < 256; row = row + 1) mem[row] <= {128{1'bx}};
        else mem[addr_in] <= {128{1'bx}};
      end
      rd_out <= {128{1'bx}};
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= `JRB_FAKERAM_IDLE;
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
