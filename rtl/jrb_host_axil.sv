// AXI4-Lite slave channels: one write and one read held at a time.
module jrb_host_axil
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // WRITE REQUEST
    output logic                 wr_valid,
    output logic [  AXIL_AW-3:0] wr_addr,   // word address
    output logic [  AXIL_DW-1:0] wr_data,
    output logic [AXIL_DW/8-1:0] wr_strb,
    input  logic                 wr_done,
    input  logic                 wr_error,

    // READ REQUEST
    output logic               rd_valid,
    output logic [AXIL_AW-3:0] rd_addr,   // word address
    input  logic               rd_done,
    input  logic [AXIL_DW-1:0] rd_data,
    input  logic               rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_held;
  logic w_held;
  logic ar_held;
  logic bvalid_q;
  logic rvalid_q;
  logic [3:0] unused_byte_addr;

  // Byte offsets within a word are ignored.
  assign unused_byte_addr = {s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // READY AND VALID
  // Gated by rst_n so that no transfer is offered while the flops still hold pre-reset state.
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready = rst_n && !w_held;
  assign s_axil_arready = rst_n && !ar_held;
  assign s_axil_bvalid = rst_n && bvalid_q;
  assign s_axil_rvalid = rst_n && rvalid_q;

  assign wr_valid = aw_held && w_held && !bvalid_q;
  assign rd_valid = ar_held && !rvalid_q;

  // WRITE CHANNELS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held      <= 1'b0;
      w_held       <= 1'b0;
      bvalid_q     <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;

      if (wr_done) begin
        bvalid_q     <= 1'b1;
        s_axil_bresp <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready && bvalid_q) begin
        bvalid_q <= 1'b0;
        aw_held  <= 1'b0;
        w_held   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) wr_addr <= s_axil_awaddr[AXIL_AW-1:2];
    if (s_axil_wvalid && s_axil_wready) begin
      wr_data <= s_axil_wdata;
      wr_strb <= s_axil_wstrb;
    end
  end

  // READ CHANNELS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held      <= 1'b0;
      rvalid_q     <= 1'b0;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_held <= 1'b1;

      if (rd_done) begin
        rvalid_q     <= 1'b1;
        s_axil_rresp <= rd_error ? RESP_SLVERR : RESP_OKAY;
        s_axil_rdata <= rd_error ? '0 : rd_data;
      end else if (s_axil_rready && rvalid_q) begin
        rvalid_q <= 1'b0;
        ar_held  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) rd_addr <= s_axil_araddr[AXIL_AW-1:2];
  end

endmodule
