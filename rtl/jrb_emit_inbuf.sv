// Clifford input buffer of one emitter channel, with credit return and flush.
module jrb_emit_inbuf
  import jrb_pkg::*;
#(
    parameter  int unsigned DEPTH = EMIT_IN_DEPTH,  // a power of two
    localparam int unsigned PW    = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // CLIFFORDS
    input  logic   in_valid,
    input  cliff_t in_data,
    output logic   credit,

    // HEAD
    output logic   head_valid,
    output cliff_t head,
    input  logic   pop,

    // FLUSH
    input logic                flush,
    input logic                keep,    // the running shot keeps its entries
    input logic [SHOTID_W-1:0] keep_id
);

  cliff_t        mem                                                            [DEPTH];
  logic   [PW:0] count;
  logic   [PW:0] wr_ptr;
  logic   [PW:0] rd_ptr;
  logic   [PW:0] keep_count;
  logic          keep_incoming;
  logic   [PW:0] flushed;  // entries dropped by the flush of the previous cycle
  logic   [PW:0] owed;

  assign count = wr_ptr - rd_ptr;
  assign head_valid = count != '0;
  assign head = mem[rd_ptr[PW-1:0]];

  // FLUSH
  // Entries of the kept shot come first in the buffer, so keeping a leading run is enough.
  always_comb begin
    logic run;
    run = keep;
    keep_count = '0;
    for (int k = 0; k < DEPTH; k++) begin
      run = run && ((PW + 1)'(k) < count) && (mem[PW'(rd_ptr+(PW+1)'(k))].shot_id == keep_id);
      if (run) keep_count = (PW + 1)'(k + 1);
    end
  end

  assign keep_incoming = in_valid && keep && (in_data.shot_id == keep_id) && (keep_count == count);

  // CREDITS
  // Every entry that leaves, popped or flushed, returns one credit a cycle. The count of
  // flushed entries is registered first, because the keep search and the credit adder do
  // not fit one cycle. Nothing is popped in a flush cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) flushed <= '0;
    else if (flush)
      flushed <= (PW + 1)'(count - keep_count) + (PW + 1)'(in_valid && !keep_incoming);
    else flushed <= '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      owed   <= '0;
    end else begin
      if (flush) begin
        wr_ptr <= rd_ptr + keep_count + (PW + 1)'(keep_incoming);
      end else begin
        wr_ptr <= wr_ptr + (PW + 1)'(in_valid);
        rd_ptr <= rd_ptr + (PW + 1)'(pop);
      end
      owed <= owed + flushed + (PW + 1)'(pop && !flush) - (PW + 1)'(owed != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (!flush) mem[wr_ptr[PW-1:0]] <= in_data;
      else if (keep_incoming) mem[PW'(rd_ptr+keep_count)] <= in_data;
    end
  end

  assign credit = owed != '0;

endmodule
