// Randomizer: eight PRNG lanes drawing Clifford indices shot by shot.
module jrb_rand
  import jrb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jrb_rcmd_if.dst  rcmd,
          jrb_flush_if.dst flush,
          jrb_idx_if.src   idx
);

  localparam int unsigned CMDQ_DEPTH = 4;
  localparam int unsigned CPTR_W = $clog2(CMDQ_DEPTH) + 1;
  localparam int unsigned FIFO_DEPTH = 20;
  localparam int unsigned ENTRY_W = SHOTID_W + $bits(mode_e) + 2 * CIDX_W + 2;

  rcmd_t [CMDQ_DEPTH-1:0]              cmd_q;
  logic  [    CPTR_W-1:0]              cmd_wr;
  logic  [    CPTR_W-1:0]              cmd_rd;
  logic  [        NQ-1:0][ CPTR_W-1:0] gen_ptr;
  logic  [        NQ-1:0]              lane_past;
  logic  [        NQ-1:0][ENTRY_W-1:0] lane_data;
  logic                                cmd_full;
  logic                                cmd_empty;
  logic                                push;
  logic                                free;
  logic                                keep_head;

  // COMMAND QUEUE
  assign cmd_empty = cmd_wr == cmd_rd;
  assign cmd_full = cmd_wr == {~cmd_rd[CPTR_W-1], cmd_rd[CPTR_W-2:0]};
  assign rcmd.ready = rst_n && !cmd_full && !flush.flush;
  assign push = rcmd.valid && rcmd.ready;

  always_comb begin
    for (int g = 0; g < NQ; g++) lane_past[g] = gen_ptr[g] != cmd_rd;
  end
  assign free = !cmd_empty && &lane_past;
  assign keep_head = !cmd_empty && flush.keep_valid
      && cmd_q[cmd_rd[CPTR_W-2:0]].shot_id == flush.keep_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_wr <= '0;
      cmd_rd <= '0;
    end else if (flush.flush) begin
      // Only the oldest command can belong to the running shot.
      cmd_rd <= cmd_rd + CPTR_W'(free && keep_head);
      cmd_wr <= cmd_rd + CPTR_W'(keep_head);
    end else begin
      cmd_rd <= cmd_rd + CPTR_W'(free);
      cmd_wr <= cmd_wr + CPTR_W'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (push) cmd_q[cmd_wr[CPTR_W-2:0]] <= rcmd.cmd;
  end

  // LANES
  for (genvar g = 0; g < NQ; g++) begin : g_lane
    jrb_rand_lane #(
        .LANE      (g),
        .CMDQ_DEPTH(CMDQ_DEPTH),
        .FIFO_DEPTH(FIFO_DEPTH),
        .ENTRY_W   (ENTRY_W)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .cmd_q     (cmd_q),
        .cmd_wr    (cmd_wr),
        .cmd_rd    (cmd_rd),
        .gen_ptr   (gen_ptr[g]),
        .flush     (flush.flush),
        .keep_valid(flush.keep_valid),
        .keep_id   (flush.keep_id),
        .keep_head (keep_head),
        .out_valid (idx.valid[g]),
        .out_data  (lane_data[g]),
        .out_ready (idx.ready[g])
    );

    assign idx.data[g] = lane_data[g];
  end

endmodule
