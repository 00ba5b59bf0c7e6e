// One randomizer lane: xoshiro128** with block seeding and rejection sampling.
module jrb_rand_lane
  import jrb_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned CMDQ_DEPTH = 4,
    parameter int unsigned FIFO_DEPTH = 20,
    parameter int unsigned ENTRY_W = 35,
    localparam int unsigned CPTR_W = $clog2(CMDQ_DEPTH) + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  rcmd_t [CMDQ_DEPTH-1:0] cmd_q,
    input  logic  [    CPTR_W-1:0] cmd_wr,
    input  logic  [    CPTR_W-1:0] cmd_rd,
    output logic  [    CPTR_W-1:0] gen_ptr,
    input  logic                   flush,
    input  logic                   keep_valid,
    input  logic  [  SHOTID_W-1:0] keep_id,
    input  logic                   keep_head,   // the oldest command survives the flush
    output logic                   out_valid,
    output logic  [   ENTRY_W-1:0] out_data,
    input  logic                   out_ready
);

  localparam int unsigned CAND = 4;  // most candidates in one word
  localparam int unsigned CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ROOM_W = CNT_W + 2;
  localparam logic [C2_W-1:0] NC2_LIMIT = C2_W'(NC2);

  // COMMAND POINTERS
  logic  [  CPTR_W-1:0] seed_ptr;
  logic  [  CPTR_W-1:0] flush_ptr;
  logic  [  CPTR_W-2:0] gen_sel;
  logic  [  CPTR_W-2:0] seed_sel;
  logic                 gen_avail;
  logic                 gen_used;
  logic                 seed_avail;
  logic                 seed_need;
  logic                 gen_seeded;
  logic                 start_run;
  logic                 skip;
  logic                 gen_keep;
  logic                 seed_keep;

  // SEEDING
  logic                 seed_start;
  logic                 seed_skip;
  logic                 seed_clear;
  logic                 seed_busy;
  logic                 seed_done;
  logic  [  PRNG_W-1:0] seed_state;

  // SHOT IN PROGRESS
  logic                 active;
  logic  [SHOTID_W-1:0] cur_shot;
  mode_e                cur_mode;
  logic                 cur_ilv_en;
  logic  [  CIDX_W-1:0] cur_ilv_idx;
  logic  [   LEN_W-1:0] remaining;
  logic                 cur_kept;
  logic                 drop_cur;
  logic                 priming;  // hold a new shot until its lane fills or runs out
  logic                 hold;
  logic                 head_valid;

  // GENERATOR
  logic  [  PRNG_W-1:0] state;
  logic  [  PRNG_W-1:0] start_state;
  logic  [  PRNG_W-1:0] state_next;
  logic [31:0] s0, s1, s2, s3;
  logic [31:0] n0, n1, n2, n3;
  logic                           step;
  logic                           kill;
  logic [       1:0]              words;
  logic [ROOM_W-1:0]              reserve;
  logic [ CNT_W-1:0]              fifo_count;

  // SCRAMBLER
  logic                           a_valid;
  logic [      31:0]              a_word;
  logic [      31:0]              a_rot;
  logic                           b_valid;
  logic [      31:0]              b_word;

  // ACCEPTANCE
  logic [  CAND-1:0][ CIDX_W-1:0] cand;
  logic [  CAND-1:0]              accept;
  logic [  CAND-1:0][        2:0] pos;
  logic [  CAND-1:0][ CIDX_W-1:0] packed_cand;
  logic [       2:0]              accepted;
  logic [       2:0]              take;
  logic                           short_left;
  logic                           done_now;
  logic [       2:0]              wr_count;
  logic [  CAND-1:0][ENTRY_W-1:0] wr_data;

  function automatic logic lane_used(logic [NQ-1:0] mask, mode_e mode, logic [LEN_W-1:0] length);
    logic mode_ok;
    mode_ok = mode == MODE_RB1 || (mode == MODE_RB2 && LANE < NPAIR);
    return mask[LANE] && mode_ok && length != '0;
  endfunction

  // COMMAND SELECTION
  assign gen_sel = gen_ptr[CPTR_W-2:0];
  assign seed_sel = seed_ptr[CPTR_W-2:0];
  assign gen_avail = gen_ptr != cmd_wr;
  assign gen_used = lane_used(cmd_q[gen_sel].mask, cmd_q[gen_sel].mode, cmd_q[gen_sel].length);
  assign seed_avail = seed_ptr != cmd_wr;
  assign seed_need = seed_avail && cmd_q[seed_sel].new_block && lane_used(
      cmd_q[seed_sel].mask, cmd_q[seed_sel].mode, cmd_q[seed_sel].length
  );
  assign gen_seeded = !cmd_q[gen_sel].new_block || gen_ptr != seed_ptr || seed_done;
  assign start_run = !active && gen_avail && gen_used && gen_seeded && !flush;
  assign skip = !active && gen_avail && !gen_used && !flush;

  assign flush_ptr = cmd_rd + CPTR_W'(keep_head);
  assign gen_keep = gen_ptr == cmd_rd && keep_head;
  assign seed_keep = seed_ptr == cmd_rd && keep_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_ptr  <= '0;
      seed_ptr <= '0;
    end else begin
      if (flush && !gen_keep) gen_ptr <= flush_ptr;
      else if (skip || done_now) gen_ptr <= gen_ptr + CPTR_W'(1);

      if (flush && !seed_keep) seed_ptr <= flush_ptr;
      else if (seed_skip || (start_run && cmd_q[gen_sel].new_block))
        seed_ptr <= seed_ptr + CPTR_W'(1);
    end
  end

  // BLOCK SEEDING
  assign seed_start = !seed_busy && !seed_done && seed_need && !flush;
  assign seed_skip  = !seed_busy && !seed_done && seed_avail && !seed_need && !flush;
  assign seed_clear = (flush && !seed_keep) || (start_run && cmd_q[gen_sel].new_block);

  jrb_rand_seed #(
      .GROUP(LANE)
  ) u_seed (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (seed_start),
      .seed   (cmd_q[seed_sel].seed),
      .len_idx(cmd_q[seed_sel].len_idx),
      .seq_idx(cmd_q[seed_sel].seq_idx),
      .clear  (seed_clear),
      .busy   (seed_busy),
      .done   (seed_done),
      .state  (seed_state)
  );

  // SHOT CONTROL
  assign cur_kept = keep_valid && cur_shot == keep_id;
  assign drop_cur = flush && active && !cur_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start_run) begin
      active <= 1'b1;
    end else if (done_now || drop_cur) begin
      active <= 1'b0;
    end
  end

  // A shot that starts on an empty FIFO would be consumed as fast as it is
  // drawn, so its first indices are held until the lane stalls on room.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priming <= 1'b0;
    end else if (start_run) begin
      priming <= 1'b1;
    end else if (!step || done_now || drop_cur) begin
      priming <= 1'b0;
    end
  end

  assign hold = priming && active && out_data[ENTRY_W-1-:SHOTID_W] == cur_shot;
  assign out_valid = rst_n && head_valid && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_mode <= MODE_RB1;
    end else if (start_run) begin
      cur_mode <= cmd_q[gen_sel].mode;
    end
  end

  always_ff @(posedge clk) begin
    if (start_run) begin
      cur_shot    <= cmd_q[gen_sel].shot_id;
      cur_ilv_en  <= cmd_q[gen_sel].ilv_en;
      cur_ilv_idx <= cmd_q[gen_sel].ilv_idx;
      remaining   <= cmd_q[gen_sel].length;
    end else if (b_valid) begin
      remaining <= remaining - LEN_W'(take);
    end
  end

  // STATE STEP
  assign {s3, s2, s1, s0} = state;
  assign n2 = s2 ^ s0;
  assign n3 = s3 ^ s1;
  assign n1 = s1 ^ n2;
  assign n0 = s0 ^ n3;
  assign state_next = {{n3[20:0], n3[31:21]}, n2 ^ {s1[22:0], 9'd0}, n1, n0};

  // Every word in flight holds room for all of its candidates.
  assign words = 2'(a_valid) + 2'(b_valid) + 2'd1;
  assign reserve = ROOM_W'(fifo_count) + (cur_mode == MODE_RB2 ? ROOM_W'({words, 1'b0}) : ROOM_W'({words, 2'b00}));
  assign step = active && reserve <= ROOM_W'(FIFO_DEPTH);
  assign kill = done_now || drop_cur;

  always_ff @(posedge clk) begin
    if (start_run) begin
      state <= cmd_q[gen_sel].new_block ? seed_state : start_state;
      if (cmd_q[gen_sel].new_block) start_state <= seed_state;
    end else if (step) begin
      state <= state_next;
    end
  end

  // OUTPUT SCRAMBLER
  assign a_rot = {a_word[24:0], a_word[31:25]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      a_valid <= step && !kill;
      b_valid <= a_valid && !kill;
    end
  end

  always_ff @(posedge clk) begin
    a_word <= s1 + {s1[29:0], 2'd0};
    b_word <= a_rot + {a_rot[28:0], 3'd0};
  end

  // CANDIDATES
  always_comb begin
    cand   = '0;
    accept = '0;
    if (cur_mode == MODE_RB2) begin
      cand[0]   = b_word[13:0];
      cand[1]   = b_word[27:14];
      accept[0] = cand[0] < NC2_LIMIT;
      accept[1] = cand[1] < NC2_LIMIT;
    end else begin
      for (int j = 0; j < CAND; j++) begin
        cand[j]   = CIDX_W'(b_word[5*j+:5]);
        accept[j] = !(b_word[5*j+4] && b_word[5*j+3]);
      end
    end
  end

  always_comb begin
    pos = '0;
    for (int j = 1; j < CAND; j++) begin
      pos[j] = pos[j-1] + 3'(accept[j-1]);
    end
    accepted = pos[CAND-1] + 3'(accept[CAND-1]);
  end

  always_comb begin
    packed_cand = '0;
    for (int m = 0; m < CAND; m++) begin
      for (int j = m; j < CAND; j++) begin
        if (accept[j] && pos[j] == 3'(m)) packed_cand[m] = cand[j];
      end
    end
  end

  // SHOT END
  assign short_left = remaining[LEN_W-1:3] == '0;
  assign take = short_left && remaining[2:0] < accepted ? remaining[2:0] : accepted;
  assign done_now = b_valid && short_left && remaining[2:0] <= accepted;
  assign wr_count = b_valid && !(flush && !cur_kept) ? take : 3'd0;

  always_comb begin
    for (int m = 0; m < CAND; m++) begin
      wr_data[m] = {
        cur_shot, cur_mode, packed_cand[m], done_now && take == 3'(m + 1), cur_ilv_en, cur_ilv_idx
      };
    end
  end

  // INDEX FIFO
  jrb_rand_fifo #(
      .DEPTH  (FIFO_DEPTH),
      .WRITES (CAND),
      .ENTRY_W(ENTRY_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_count  (wr_count),
      .wr_data   (wr_data),
      .pop       (out_ready && !hold),
      .head_valid(head_valid),
      .head      (out_data),
      .count     (fifo_count),
      .flush     (flush),
      .keep_valid(keep_valid),
      .keep_id   (keep_id)
  );

endmodule
