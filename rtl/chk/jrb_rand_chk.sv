// Assertions on one randomizer lane and its index FIFO.
module jrb_rand_chk
  import jrb_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned FIFO_DEPTH = 20,
    parameter int unsigned ENTRY_W = 35,
    parameter int unsigned CPTR_W = 3,
    localparam int unsigned PTR_W = $clog2(FIFO_DEPTH),
    localparam int unsigned CNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                keep_valid,
    input logic  [  SHOTID_W-1:0]              keep_id,
    input logic                                out_valid,
    input logic                                out_ready,
    input logic  [   ENTRY_W-1:0]              out_data,
    input logic  [     CNT_W-1:0]              fifo_count,
    input logic  [           2:0]              wr_count,
    input logic                                a_valid,
    input logic                                b_valid,
    input logic                                active,
    input mode_e                               cur_mode,
    input logic  [     LEN_W-1:0]              remaining,
    input logic                                seed_busy,
    input logic  [           4:0]              seed_step,
    input logic  [           3:0]              seed_rot,
    input logic  [    CPTR_W-1:0]              cmd_wr,
    input logic  [    CPTR_W-1:0]              cmd_rd,
    input logic  [    CPTR_W-1:0]              gen_ptr,
    input logic  [    CPTR_W-1:0]              seed_ptr,
    input logic  [FIFO_DEPTH-1:0]              live,
    input logic  [     PTR_W-1:0]              rptr,
    input logic  [FIFO_DEPTH-1:0][ENTRY_W-1:0] mem,
    input logic  [           3:0][ CIDX_W-1:0] cand,
    input logic  [           3:0][        2:0] cand_pos     // accepted candidates before it
);

  // Entry layout follows the idx interface payload.
  localparam int unsigned SHOT_LSB = ENTRY_W - SHOTID_W;
  localparam int unsigned MODE_LSB = SHOT_LSB - 2;
  localparam int unsigned IDX_LSB = MODE_LSB - CIDX_W;

  logic  [SHOTID_W-1:0] out_shot;
  mode_e                out_mode;
  logic  [  CIDX_W-1:0] out_idx;
  logic  [   CNT_W+2:0] reserved;
  logic  [  CPTR_W-1:0] gen_ahead;
  logic  [  CPTR_W-1:0] seed_ahead;
  logic  [  CPTR_W-1:0] wr_ahead;
  logic                 prefix_ok;

  assign out_shot = out_data[SHOT_LSB+:SHOTID_W];
  assign out_mode = mode_e'(out_data[MODE_LSB+:2]);
  assign out_idx = out_data[IDX_LSB+:CIDX_W];

  assign reserved = (CNT_W + 3)'(fifo_count)
      + (CNT_W + 3)'(cur_mode == MODE_RB2 ? 2 : 4) * (CNT_W + 3)'(32'(a_valid) + 32'(b_valid));
  assign gen_ahead = gen_ptr - cmd_rd;
  assign seed_ahead = seed_ptr - cmd_rd;
  assign wr_ahead = cmd_wr - cmd_rd;

  // Kept FIFO entries must sit directly behind the read pointer.
  always_comb begin
    int kept_total;
    int rel;
    kept_total = 0;
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      if (live[e] && keep_valid && mem[e][SHOT_LSB+:SHOTID_W] == keep_id) kept_total++;
    end
    prefix_ok = 1'b1;
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      rel = (e - int'(rptr) + FIFO_DEPTH) % FIFO_DEPTH;
      if (live[e] && keep_valid && mem[e][SHOT_LSB+:SHOTID_W] == keep_id && rel >= kept_total)
        prefix_ok = 1'b0;
    end
  end

  // HANDSHAKE
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_mode == MODE_RB2 ? out_idx < CIDX_W'(NC2) : out_idx < CIDX_W'(NC1)));

  a_pair_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_mode == MODE_RB1 || (out_mode == MODE_RB2 && LANE < NPAIR));

  // FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= CNT_W'(FIFO_DEPTH));

  a_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= (CNT_W + 3)'(FIFO_DEPTH));

  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(live) == 32'(fifo_count));

  a_write_width :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_count <= (cur_mode == MODE_RB2 ? 3'd2 : 3'd4));

  a_flush_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> prefix_ok);

  // SEEDING
  // The rotation ring must stay in step with the step count: 16, 12, 8, 7.
  a_seed_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_busy |-> seed_rot == 4'(1 << seed_step[1:0]));

  // SHOT PROGRESS
  a_pipe_active :
  assert property (@(posedge clk) disable iff (!rst_n) (a_valid || b_valid) |-> active);

  a_remaining :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> remaining != '0);

  a_gen_order :
  assert property (@(posedge clk) disable iff (!rst_n) gen_ahead <= wr_ahead);

  a_seed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_ahead <= wr_ahead && gen_ahead <= seed_ahead);

  a_shot_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_ready && out_data[IDX_LSB-1] |=> !out_valid || out_shot != $past(
      out_shot
  ) || $past(
      flush
  ) || flush);

  // COVER
  // A candidate counts while fewer accepted ones than the Cliffords still due precede it.
  logic [3:0] draw_24;
  logic [3:0] draw_23;
  logic [1:0] draw_11520;
  logic [1:0] draw_11519;
  logic [3:0] due;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      due[j] = b_valid && (LEN_W'(cand_pos[j]) < remaining);
      draw_24[j] = due[j] && (cur_mode == MODE_RB1) && (cand[j] == CIDX_W'(24));
      draw_23[j] = due[j] && (cur_mode == MODE_RB1) && (cand[j] == CIDX_W'(23));
    end
    for (int j = 0; j < 2; j++) begin
      draw_11520[j] = due[j] && (cur_mode == MODE_RB2) && (cand[j] == CIDX_W'(11520));
      draw_11519[j] = due[j] && (cur_mode == MODE_RB2) && (cand[j] == CIDX_W'(11519));
    end
  end

  // RB1 candidate of 24 (first rejected value) scored before the sequence is complete
  cp_rand_draw_at_24 :
  cover property (@(posedge clk) disable iff (!rst_n) draw_24 != '0);

  // RB1 candidate of 23 (last accepted value) scored before the sequence is complete
  cp_rand_draw_at_23 :
  cover property (@(posedge clk) disable iff (!rst_n) draw_23 != '0);

  // RB2 candidate of 11520 (first rejected value) scored before the sequence is complete
  cp_rand_draw_at_11520 :
  cover property (@(posedge clk) disable iff (!rst_n) draw_11520 != '0);

  // RB2 candidate of 11519 (last accepted value) scored before the sequence is complete
  cp_rand_draw_at_11519 :
  cover property (@(posedge clk) disable iff (!rst_n) draw_11519 != '0);

endmodule

bind jrb_rand_lane jrb_rand_chk #(
    .LANE      (LANE),
    .FIFO_DEPTH(FIFO_DEPTH),
    .ENTRY_W   (ENTRY_W),
    .CPTR_W    (CPTR_W)
) u_rand_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .keep_valid(keep_valid),
    .keep_id   (keep_id),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .fifo_count(fifo_count),
    .wr_count  (wr_count),
    .a_valid   (a_valid),
    .b_valid   (b_valid),
    .active    (active),
    .cur_mode  (cur_mode),
    .remaining (remaining),
    .seed_busy (u_seed.busy),
    .seed_step (u_seed.step),
    .seed_rot  (u_seed.rot_sel),
    .cmd_wr    (cmd_wr),
    .cmd_rd    (cmd_rd),
    .gen_ptr   (gen_ptr),
    .seed_ptr  (seed_ptr),
    .live      (u_fifo.live),
    .rptr      (u_fifo.rptr),
    .mem       (u_fifo.mem),
    .cand      (cand),
    .cand_pos  (pos)
);
