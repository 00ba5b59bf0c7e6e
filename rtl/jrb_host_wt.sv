// Weight window access: word reads and read-modify-write of a 128-bit row.
module jrb_host_wt
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 start,   // pulse, only while idle
    input  logic                 write,
    input  logic [  AXIL_AW-3:0] addr,    // word address
    input  logic [  AXIL_DW-1:0] wdata,
    input  logic [AXIL_DW/8-1:0] wstrb,
    output logic                 active,
    output logic                 done,    // pulse: read word valid or row write issued
    output logic [  AXIL_DW-1:0] rdata,

    jrb_wt_if.host wt
);

  localparam int unsigned WORDS = WROW_W / AXIL_DW;
  localparam int unsigned BYTES = AXIL_DW / 8;

  typedef enum logic [1:0] {
    WT_IDLE,
    WT_READ,
    WT_WRITE
  } wt_state_e;

  wt_state_e                                  state;
  logic                                       is_write;
  logic      [$clog2(WORDS)-1:0]              word;
  logic      [      AXIL_DW-1:0]              new_word;
  logic      [        BYTES-1:0]              new_strb;
  logic      [        WORDS-1:0][AXIL_DW-1:0] row_words;
  logic      [        WORDS-1:0][AXIL_DW-1:0] merged;

  logic                                       unused_window;

  assign unused_window = addr[AXIL_AW-3];
  assign active        = state != WT_IDLE;
  assign row_words     = wt.rdata;

  // ROW MERGE
  always_comb begin
    merged = row_words;
    for (int b = 0; b < BYTES; b++) begin
      if (new_strb[b]) merged[word][8*b+:8] = new_word[8*b+:8];
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= WT_IDLE;
      wt.req <= 1'b0;
      wt.we  <= 1'b0;
      done   <= 1'b0;
    end else begin
      wt.req <= 1'b0;
      done   <= 1'b0;
      unique case (state)
        WT_IDLE: begin
          if (start) begin
            wt.req <= 1'b1;
            wt.we  <= 1'b0;
            state  <= WT_READ;
          end
        end
        WT_READ: begin
          if (wt.rvalid) begin
            if (is_write) begin
              wt.req <= 1'b1;
              wt.we  <= 1'b1;
              state  <= WT_WRITE;
            end else begin
              done  <= 1'b1;
              state <= WT_IDLE;
            end
          end
        end
        WT_WRITE: begin
          done  <= 1'b1;
          state <= WT_IDLE;
        end
        default: state <= WT_IDLE;
      endcase
    end
  end

  // REQUEST FIELDS AND READ DATA
  // Word address bits 12:10 give the tone, 9:2 the row and 1:0 the word in the row.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      is_write <= 1'b0;
      wt.qubit <= '0;
      wt.row   <= '0;
      word     <= '0;
    end else if (state == WT_IDLE && start) begin
      is_write <= write;
      wt.qubit <= addr[12:10];
      wt.row   <= addr[9:2];
      word     <= addr[1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (state == WT_IDLE && start) begin
      new_word <= wdata;
      new_strb <= wstrb;
    end
    if (state == WT_READ && wt.rvalid) begin
      rdata    <= row_words[word];
      wt.wdata <= merged;
    end
  end

endmodule
