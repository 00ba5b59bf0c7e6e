// One-port RAM with one cycle of read latency, mapped to a macro for layout.
module jrb_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef JRB_RAM_MACRO
  // ASAP7 fakeram, 256 x 128, no write mask
  logic             read_1;
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] held_rdata;

  fakeram_256x128 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (macro_rdata)
  );

  // The macro promises its read data only until the next clock edge, while
  // readers keep using a row over several idle cycles. Hold the last read here
  // so that rdata changes only after a read, as it does without the macro.
  always_ff @(posedge clk) begin
    read_1 <= en && !we;
    if (read_1) held_rdata <= macro_rdata;
  end

  assign rdata = read_1 ? macro_rdata : held_rdata;
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end
`endif

endmodule
