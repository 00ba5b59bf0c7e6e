// Accepted-index FIFO of one lane, up to four writes and one read a cycle.
module jrb_rand_fifo
  import jrb_pkg::*;
#(
    parameter  int unsigned DEPTH   = 20,
    parameter  int unsigned WRITES  = 4,
    parameter  int unsigned ENTRY_W = 35,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned WCNT_W  = $clog2(WRITES + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [  WCNT_W-1:0]              wr_count,
    input  logic [  WRITES-1:0][ENTRY_W-1:0] wr_data,
    input  logic                             pop,
    output logic                             head_valid,
    output logic [ ENTRY_W-1:0]              head,
    output logic [   CNT_W-1:0]              count,
    input  logic                             flush,
    input  logic                             keep_valid,
    input  logic [SHOTID_W-1:0]              keep_id
);

  localparam int unsigned SUM_W = PTR_W + 2;

  logic [ DEPTH-1:0][ENTRY_W-1:0] mem;
  logic [ DEPTH-1:0]              live;
  logic [ PTR_W-1:0]              rptr;
  logic [ PTR_W-1:0]              rptr_next;
  logic [ PTR_W-1:0]              wptr;
  logic [WRITES-1:0][  PTR_W-1:0] wpos;
  logic [ DEPTH-1:0]              kept;
  logic [ CNT_W-1:0]              kept_count;
  logic                           head_kept;
  logic                           do_pop;

  function automatic logic [PTR_W-1:0] wrap(logic [SUM_W-1:0] value);
    return value >= SUM_W'(DEPTH) ? PTR_W'(value - SUM_W'(DEPTH)) : PTR_W'(value);
  endfunction

  // POINTERS
  assign head_valid = count != '0;
  always_comb begin
    head = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (rptr == PTR_W'(e)) head = mem[e];
    end
  end

  assign do_pop = pop && head_valid;
  assign rptr_next = do_pop ? wrap(SUM_W'(rptr) + SUM_W'(1)) : rptr;
  assign wptr = wrap(SUM_W'(rptr) + SUM_W'(count));

  always_comb begin
    for (int j = 0; j < WRITES; j++) begin
      wpos[j] = wrap(SUM_W'(wptr) + SUM_W'(j));
    end
  end

  // FLUSH KEEP MASK
  always_comb begin
    kept_count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      kept[e] = live[e] && keep_valid && mem[e][ENTRY_W-1-:SHOTID_W] == keep_id;
      kept_count = kept_count + CNT_W'(kept[e]);
    end
  end
  always_comb begin
    head_kept = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (rptr == PTR_W'(e)) head_kept = kept[e];
    end
  end

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rptr  <= '0;
      count <= '0;
      live  <= '0;
    end else begin
      rptr <= rptr_next;
      if (flush) begin
        // Kept entries are the oldest ones, so the kept shot stays a prefix
        // behind the read pointer and the write pointer follows it.
        count <= kept_count - CNT_W'(do_pop && head_kept) + CNT_W'(wr_count);
      end else begin
        count <= count - CNT_W'(do_pop) + CNT_W'(wr_count);
      end
      for (int e = 0; e < DEPTH; e++) begin
        if (flush && !kept[e]) live[e] <= 1'b0;
        if (do_pop && PTR_W'(e) == rptr) live[e] <= 1'b0;
        for (int j = 0; j < WRITES; j++) begin
          if (WCNT_W'(j) < wr_count && wpos[j] == PTR_W'(e)) live[e] <= 1'b1;
        end
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int j = 0; j < WRITES; j++) begin
        if (WCNT_W'(j) < wr_count && wpos[j] == PTR_W'(e)) mem[e] <= wr_data[j];
      end
    end
  end

endmodule
