// Survival counters, assignment matrices and result records.
module jrb_stats
  import jrb_pkg::*;
#(
    // Every queued record spends reserved beats except the job-end records of
    // dropped jobs, of which at most JOBQ_DEPTH wait. With 64 reserved beats
    // that is at most 32 block records plus four job-end entries. A multiple
    // of NQ.
    parameter int unsigned RECQ_DEPTH = 40
) (
    input logic               clk,
    input logic               rst_n,
          jrb_state_if.dst    state,
          jrb_jobend_if.dst   jobend,
          jrb_rec_if.src      rec,
          jrb_res_if.stats    res,
          jrb_status_if.stats status
);

  localparam int unsigned RECQ_PTR_W = $clog2(RECQ_DEPTH);
  localparam int unsigned LANE_W = $clog2(NQ);
  localparam int unsigned TOKQ_DEPTH = JOBQ_DEPTH;
  localparam int unsigned TOKQ_PTR_W = $clog2(TOKQ_DEPTH) + 1;
  localparam int unsigned NCOL = 8;  // matrix counts held per group row
  localparam int unsigned COL_W = $clog2(NCOL);
  localparam int unsigned MISS8_W = 8;
  localparam int unsigned BEAT_IDX_W = 3;
  localparam int unsigned NCOUNT_BEATS = REC_ASSIGN2_BEATS - 1;

  typedef enum logic [1:0] {
    ENT_BLOCK  = 2'd0,
    ENT_ASSIGN = 2'd1,
    ENT_END    = 2'd2
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e         kind;
    logic                end_after;  // job-end beat follows this record
    logic [JOBID_W-1:0]  job_id;
    logic [QW-1:0]       group;
    logic                aborted;
    logic                pair;
    logic [BANK_W-1:0]   bank;
    logic [SEQ_W-1:0]    seq_idx;
    logic [LENIDX_W-1:0] len_idx;
    logic [LEN_W-1:0]    length;
    logic [SHOT_W-1:0]   survived;
    logic [SHOT_W-1:0]   failed;
    logic [SHOT_W-1:0]   missed;
  } entry_t;

  typedef struct packed {
    logic [JOBID_W-1:0]   job_id;
    mode_e                mode;
    logic [NQ-1:0]        mask;
    job_status_e          status;
    logic [JOBSHOT_W-1:0] shots_started;
  } token_t;

  typedef logic [NCOL-1:0][COUNT_W-1:0] row_t;

  // READOUT INPUT
  logic                         in_valid;
  logic                         in_invalid;
  mode_e                        in_mode;
  logic  [         NQ-1:0]      in_mask;
  logic  [         NQ-1:0][1:0] in_read;  // state bit, or s_first + 2 s_second
  logic  [RES_BEATS_W-1:0]      in_res_beats;
  logic  [    JOBID_W-1:0]      in_job_id;
  logic  [      SEQ_W-1:0]      in_seq_idx;
  logic  [   LENIDX_W-1:0]      in_len_idx;
  logic  [      LEN_W-1:0]      in_length;
  logic                         in_last_blk;
  logic                         in_last_job;

  logic  [         NQ-1:0][1:0] read_code;

  always_comb begin
    for (int g = 0; g < NQ; g++) begin
      logic [QW-1:0] first;
      logic [QW-1:0] second;
      first  = state.tag.qmap[{g[LANE_W-2:0], 1'b0}];
      second = state.tag.qmap[{g[LANE_W-2:0], 1'b1}];
      if (state.tag.mode == MODE_RB2 || state.tag.mode == MODE_ASSIGN2) begin
        read_code[g] = {state.state[second], state.state[first]};
      end else begin
        read_code[g] = {1'b0, state.state[state.tag.qmap[g]]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= state.valid;
  end

  always_ff @(posedge clk) begin
    if (state.valid) begin
      in_invalid   <= state.invalid;
      in_mode      <= state.tag.mode;
      in_mask      <= state.tag.mask;
      in_read      <= read_code;
      in_res_beats <= result_beats(state.tag.mode, state.tag.mask);
      in_job_id    <= state.tag.job_id;
      in_seq_idx   <= state.tag.seq_idx;
      in_len_idx   <= state.tag.len_idx;
      in_length    <= state.tag.length;
      in_last_blk  <= state.tag.last_blk;
      in_last_job  <= state.tag.last_job;
    end
  end

  logic in_assign;
  logic in_pair;
  logic count;
  logic count_rb;
  logic count_assign;

  assign in_assign    = in_mode == MODE_ASSIGN1 || in_mode == MODE_ASSIGN2;
  assign in_pair      = in_mode == MODE_RB2 || in_mode == MODE_ASSIGN2;
  assign count        = in_valid;
  assign count_rb     = count && !in_assign;
  assign count_assign = count && in_assign;

  // JOB-END TOKENS
  // Three pointers: write, processed by the counting side, read by the writer.
  token_t                       token_mem                                     [TOKQ_DEPTH];
  logic        [TOKQ_PTR_W-1:0] tok_wr;
  logic        [TOKQ_PTR_W-1:0] tok_proc;
  logic        [TOKQ_PTR_W-1:0] tok_rd;
  logic                         tok_full;
  logic                         tok_pending;
  logic        [ JOBSHOT_W-1:0] tok_shots;
  mode_e                        tok_mode;
  logic        [        NQ-1:0] tok_mask;
  logic                         tok_aborted;
  logic        [   JOBID_W-1:0] end_job_id;  // token of the next job-end beat
  job_status_e                  end_status;
  logic        [ JOBSHOT_W-1:0] end_shots;
  logic                         tok_pop;

  assign tok_full     = (tok_wr - tok_rd) == TOKQ_PTR_W'(TOKQ_DEPTH);
  assign tok_pending  = tok_proc != tok_wr;
  assign tok_shots    = token_mem[tok_proc[TOKQ_PTR_W-2:0]].shots_started;
  assign tok_mode     = token_mem[tok_proc[TOKQ_PTR_W-2:0]].mode;
  assign tok_mask     = token_mem[tok_proc[TOKQ_PTR_W-2:0]].mask;
  assign tok_aborted  = token_mem[tok_proc[TOKQ_PTR_W-2:0]].status == JOB_ABORTED;
  assign end_job_id   = token_mem[tok_rd[TOKQ_PTR_W-2:0]].job_id;
  assign end_status   = token_mem[tok_rd[TOKQ_PTR_W-2:0]].status;
  assign end_shots    = token_mem[tok_rd[TOKQ_PTR_W-2:0]].shots_started;
  assign jobend.ready = !tok_full;

  always_ff @(posedge clk) begin
    if (jobend.valid && !tok_full) begin
      token_mem[tok_wr[TOKQ_PTR_W-2:0]] <= '{
          job_id: jobend.token.job_id,
          mode: jobend.token.mode,
          mask: jobend.token.mask,
          status: jobend.token.status,
          shots_started: jobend.token.shots_started
      };
    end
  end

  // Readouts counted since the last processed token
  // job_count_next is a register that always holds job_count + 1, to keep the
  // increment off the path from the count to the reservation return.
  logic [JOBSHOT_W-1:0] job_count;
  logic [JOBSHOT_W-1:0] job_count_next;
  logic                 tok_go;
  logic                 tok_match;  // job_count == tok_shots
  logic                 tok_started;  // tok_shots != 0
  logic                 tok_assign;

  assign tok_go     = !count && tok_pending && tok_match;
  assign tok_assign = tok_mode == MODE_ASSIGN1 || tok_mode == MODE_ASSIGN2;

  // TOKEN LOOKAHEAD
  // tok_match and tok_started are registered a cycle early from the next
  // count, pointer and token memory, to keep the 32-bit compares off the
  // record queue write. They only matter while a token is pending, so their
  // value in the first cycle after reset is free.
  logic [TOKQ_PTR_W-2:0] tok_proc_ahead;  // memory index
  logic [ JOBSHOT_W-1:0] job_count_ahead;
  logic [ JOBSHOT_W-1:0] tok_shots_ahead;
  logic                  tok_write;

  assign tok_write       = jobend.valid && !tok_full;
  assign tok_proc_ahead  = tok_proc[TOKQ_PTR_W-2:0] + (TOKQ_PTR_W - 1)'(tok_go);
  assign job_count_ahead = tok_go ? '0 : count ? job_count_next : job_count;

  always_comb begin
    if (tok_write && tok_wr[TOKQ_PTR_W-2:0] == tok_proc_ahead) begin
      tok_shots_ahead = jobend.token.shots_started;
    end else begin
      tok_shots_ahead = token_mem[tok_proc_ahead].shots_started;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_match   <= 1'b0;
      tok_started <= 1'b0;
    end else begin
      tok_match   <= job_count_ahead == tok_shots_ahead;
      tok_started <= tok_shots_ahead != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_wr         <= '0;
      tok_proc       <= '0;
      tok_rd         <= '0;
      job_count      <= '0;
      job_count_next <= JOBSHOT_W'(1);
    end else begin
      if (tok_write) tok_wr <= tok_wr + 1'b1;
      if (tok_go) tok_proc <= tok_proc + 1'b1;
      if (tok_pop) tok_rd <= tok_rd + 1'b1;
      if (tok_go) begin
        job_count      <= '0;
        job_count_next <= JOBSHOT_W'(1);
      end else if (count) begin
        job_count      <= job_count_next;
        job_count_next <= job_count_next + JOBSHOT_W'(1);
      end
    end
  end

  // BLOCK COUNTERS
  logic [NQ-1:0][SHOT_W-1:0] survived;
  logic [NQ-1:0][SHOT_W-1:0] failed;
  logic [NQ-1:0][SHOT_W-1:0] missed;
  logic [NQ-1:0][SHOT_W-1:0] survived_next;
  logic [NQ-1:0][SHOT_W-1:0] failed_next;
  logic [NQ-1:0][SHOT_W-1:0] missed_next;
  logic                      block_open;  // a readout counted since the last block record
  logic                      block_close;
  logic                      partial_close;
  logic                      block_clear;

  always_comb begin
    for (int g = 0; g < NQ; g++) begin
      logic hit;
      hit              = count_rb && in_mask[g];
      survived_next[g] = survived[g] + SHOT_W'(hit && !in_invalid && in_read[g] == 2'd0);
      failed_next[g]   = failed[g] + SHOT_W'(hit && !in_invalid && in_read[g] != 2'd0);
      missed_next[g]   = missed[g] + SHOT_W'(hit && in_invalid);
    end
  end

  assign block_close   = count_rb && in_last_blk;
  assign partial_close = tok_go && tok_started && !tok_assign && block_open;
  assign block_clear   = block_close || partial_close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      survived   <= '0;
      failed     <= '0;
      missed     <= '0;
      block_open <= 1'b0;
    end else if (block_clear) begin
      survived   <= '0;
      failed     <= '0;
      missed     <= '0;
      block_open <= 1'b0;
    end else begin
      survived   <= survived_next;
      failed     <= failed_next;
      missed     <= missed_next;
      block_open <= block_open || count_rb;
    end
  end

  // ASSIGNMENT MATRICES
  // Assignment jobs take the banks in turn, a new one at each assignment
  // close. The sequencer holds at most NBANK assignment jobs that have not
  // retired, so a bank is cleared by the job-end record of its previous job
  // before the next job that takes it counts a readout.
  row_t [ NBANK-1:0][NQ-1:0]              matrix;
  logic [ NBANK-1:0][NQ-1:0][MISS8_W-1:0] matrix_missed;
  logic [ NBANK-1:0]                      bank_clear;
  logic [BANK_W-1:0]                      count_bank;
  logic                                   assign_close;

  assign assign_close = tok_go && tok_started && tok_assign;

  always_ff @(posedge clk) begin
    if (!rst_n) count_bank <= '0;
    else if (assign_close) count_bank <= count_bank + 1'b1;
  end

  logic [NQ-1:0]              row_hit;
  logic [NQ-1:0][  COL_W-1:0] row_col;
  logic [NQ-1:0][COUNT_W-1:0] row_next;

  always_comb begin
    for (int r = 0; r < NQ; r++) begin
      logic [LANE_W-1:0] owner;
      logic [       3:0] position;
      owner = in_pair ? LANE_W'(r >> 1) : LANE_W'(r);
      if (in_pair) position = {in_len_idx[1:0], in_read[owner]};
      else position = {2'b00, in_len_idx[0], in_read[owner][0]};
      row_hit[r]  = count_assign && !in_invalid && in_mask[owner] && (!in_pair || position[3] == r[0]);
      row_col[r] = position[COL_W-1:0];
      row_next[r] = matrix[count_bank][r][row_col[r]] + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matrix        <= '0;
      matrix_missed <= '0;
    end else begin
      for (int b = 0; b < NBANK; b++) begin
        for (int g = 0; g < NQ; g++) begin
          if (bank_clear[b]) begin
            matrix[b][g]        <= '0;
            matrix_missed[b][g] <= '0;
          end else if (count_bank == BANK_W'(b)) begin
            if (row_hit[g]) matrix[b][g][row_col[g]] <= row_next[g];
            if (count_assign && in_invalid && in_mask[g] && matrix_missed[b][g] != '1) begin
              matrix_missed[b][g] <= matrix_missed[b][g] + 1'b1;
            end
          end
        end
      end
    end
  end

  // RESERVATION RETURN
  // A counted shot keeps its reservation while it may still be the last
  // started shot of its job, because that shot pays for the job's last
  // records and its job-end record. It is returned at the next readout of the
  // job, or at once when the job-end token already shows later shots.
  logic                   held;
  logic [RES_BEATS_W-1:0] held_beats;
  logic [RES_BEATS_W-1:0] unused_beats;
  logic                   shot_last;
  logic                   shot_early;
  logic                   release_valid;
  logic [RES_BEATS_W-1:0] release_beats;

  logic [RES_BEATS_W-1:0] held_only;
  logic [RES_BEATS_W-1:0] held_plus_unused;

  assign unused_beats     = count_rb && in_last_blk ? RES_BEATS_W'(1) : in_res_beats;

  // both sums are formed before the late shot_early select
  assign held_only        = held ? held_beats : '0;
  assign held_plus_unused = held_only + unused_beats;
  assign shot_last        = in_last_job || (tok_pending && job_count_next == tok_shots);
  assign shot_early       = !shot_last && tok_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held          <= 1'b0;
      held_beats    <= '0;
      release_valid <= 1'b0;
      release_beats <= '0;
    end else if (count) begin
      release_valid <= held || shot_early;
      release_beats <= shot_early ? held_plus_unused : held_only;
      held          <= !shot_last && !shot_early;
      held_beats    <= unused_beats;
    end else if (held && tok_pending && !tok_match) begin
      // The job's end shows later shots, so the held shot is not its last.
      release_valid <= 1'b1;
      release_beats <= held_beats;
      held          <= 1'b0;
    end else begin
      release_valid <= 1'b0;
      if (tok_go) held <= 1'b0;
    end
  end

  assign res.release_valid = release_valid;
  assign res.release_beats = release_beats;

  // MISSED READOUTS
  logic [31:0] missed_readouts;

  always_ff @(posedge clk) begin
    if (!rst_n) missed_readouts <= '0;
    else if (count && in_invalid) missed_readouts <= missed_readouts + 1'b1;
  end

  assign status.missed_readouts = missed_readouts;

  // RECORD QUEUE WRITE
  // Up to one entry a group is written in one cycle. Lane k holds the entry
  // for queue positions with index k modulo NQ, which works because the
  // depth is a multiple of NQ.
  entry_t                          recq                                       [RECQ_DEPTH];
  logic   [RECQ_PTR_W-1:0]         recq_wr;
  logic   [RECQ_PTR_W-1:0]         recq_rd;
  logic   [  RECQ_PTR_W:0]         recq_count;
  logic   [          QW:0]         enq_count;
  logic   [        NQ-1:0]         enq_mask;
  logic   [        NQ-1:0][QW-1:0] enq_rank;  // enabled groups below this one
  logic   [          QW:0]         enq_groups;
  entry_t                          enq_common;
  entry_t                          enq_lane                                   [        NQ];
  logic                            recq_pop;

  assign enq_mask = tok_go ? tok_mask : in_mask;

  always_comb begin
    enq_groups = '0;
    for (int g = 0; g < NQ; g++) begin
      enq_rank[g] = enq_groups[QW-1:0];
      enq_groups  = enq_groups + (QW + 1)'(enq_mask[g]);
    end
  end

  always_comb begin
    enq_common           = '0;
    enq_common.job_id    = in_job_id;
    enq_common.pair      = tok_go ? tok_mode == MODE_ASSIGN2 : in_pair;
    enq_common.bank      = count_bank;
    enq_common.seq_idx   = in_seq_idx;
    enq_common.len_idx   = in_len_idx;
    enq_common.length    = in_length;
    enq_common.aborted   = tok_go && tok_aborted;
    enq_common.end_after = tok_go;
    enq_count            = '0;
    if (block_close || partial_close) begin
      enq_common.kind = ENT_BLOCK;
      enq_count       = enq_groups;
    end else if (assign_close) begin
      enq_common.kind = ENT_ASSIGN;
      enq_count       = enq_groups;
    end else begin
      enq_common.kind = ENT_END;
      enq_count       = (QW + 1)'(tok_go);
    end
  end

  always_comb begin
    for (int k = 0; k < NQ; k++) begin
      logic [QW-1:0] lane_rank;
      lane_rank   = QW'(k) - recq_wr[QW-1:0];
      enq_lane[k] = enq_common;
      for (int g = 0; g < NQ; g++) begin
        if (enq_mask[g] && enq_rank[g] == lane_rank) begin
          enq_lane[k].group = QW'(g);
          if (enq_common.kind == ENT_ASSIGN) begin
            enq_lane[k].missed = SHOT_W'(matrix_missed[count_bank][g]);
          end else begin
            enq_lane[k].survived = survived_next[g];
            enq_lane[k].failed   = failed_next[g];
            enq_lane[k].missed   = missed_next[g];
          end
        end
      end
      enq_lane[k].end_after = enq_common.end_after && (QW + 1)'(lane_rank) == enq_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < RECQ_DEPTH; e++) begin
      logic [RECQ_PTR_W:0] offset;
      offset = (RECQ_PTR_W + 1)'(e) - (RECQ_PTR_W + 1)'(recq_wr);
      if (recq_wr > RECQ_PTR_W'(e)) offset = offset + (RECQ_PTR_W + 1)'(RECQ_DEPTH);
      if (offset < (RECQ_PTR_W + 1)'(enq_count)) recq[e] <= enq_lane[e%NQ];
    end
  end

  function automatic logic [RECQ_PTR_W-1:0] recq_advance(logic [RECQ_PTR_W-1:0] ptr,
                                                         logic [QW:0] step);
    logic [RECQ_PTR_W:0] sum;
    sum = (RECQ_PTR_W + 1)'(ptr) + (RECQ_PTR_W + 1)'(step);
    if (sum >= (RECQ_PTR_W + 1)'(RECQ_DEPTH)) sum = sum - (RECQ_PTR_W + 1)'(RECQ_DEPTH);
    return sum[RECQ_PTR_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recq_wr    <= '0;
      recq_rd    <= '0;
      recq_count <= '0;
    end else begin
      recq_wr    <= recq_advance(recq_wr, enq_count);
      recq_rd    <= recq_advance(recq_rd, (QW + 1)'(recq_pop));
      recq_count <= recq_count + (RECQ_PTR_W + 1)'(enq_count) - (RECQ_PTR_W + 1)'(recq_pop);
    end
  end

  // RECORD WRITER
  entry_t                            head;
  logic   [          BEAT_IDX_W-1:0] beat_idx;
  logic   [          BEAT_IDX_W-1:0] head_beats;  // record beats before the job-end beat
  logic                              head_end;
  logic                              emit_end;
  logic                              out_valid;
  logic   [             AXIS_DW-1:0] out_data;
  logic                              out_last;
  logic                              out_reserved;
  logic                              out_is_end;
  logic                              out_aborted;
  logic                              write_go;
  logic   [             AXIS_DW-1:0] beat;
  logic   [NCOUNT_BEATS*AXIS_DW-1:0] counts;
  logic   [             AXIS_DW-1:0] count_beat;

  assign head_end = head.end_after || head.kind == ENT_END;
  assign emit_end = beat_idx == head_beats;
  assign write_go = recq_count != '0 && (!out_valid || rec.ready);
  assign recq_pop = write_go && (head_end ? emit_end : beat_idx == head_beats - 1'b1);
  assign tok_pop  = write_go && emit_end;

  // read mux written out, so that no index passes the end of the queue
  always_comb begin
    head = '0;
    for (int e = 0; e < RECQ_DEPTH; e++) begin
      if (recq_rd == RECQ_PTR_W'(e)) head = recq[e];
    end
  end

  always_comb begin
    unique case (head.kind)
      ENT_BLOCK: head_beats = BEAT_IDX_W'(REC_BLOCK_BEATS);
      ENT_ASSIGN:
      head_beats = head.pair ? BEAT_IDX_W'(REC_ASSIGN2_BEATS) : BEAT_IDX_W'(REC_ASSIGN1_BEATS);
      default: head_beats = '0;
    endcase
  end

  // pair rows 2p and 2p+1 hold counts 0..7 and 8..15
  always_comb begin
    if (head.pair) begin
      counts = {
        matrix[head.bank][{head.group[LANE_W-2:0], 1'b1}],
        matrix[head.bank][{head.group[LANE_W-2:0], 1'b0}]
      };
    end else begin
      counts = (NCOUNT_BEATS * AXIS_DW)'(matrix[head.bank][head.group][3:0]);
    end
  end

  always_comb begin
    logic [BEAT_IDX_W-1:0] count_idx;
    count_idx  = beat_idx - 1'b1;
    count_beat = '0;
    for (int i = 0; i < NCOUNT_BEATS; i++) begin
      if (count_idx == BEAT_IDX_W'(i)) count_beat = counts[i*AXIS_DW+:AXIS_DW];
    end
  end

  always_comb begin
    beat = '0;
    if (emit_end) begin
      beat[63:60] = REC_JOB_END;
      beat[59:52] = end_job_id;
      beat[51:48] = end_status;
      beat[31:0]  = end_shots;
    end else if (head.kind == ENT_BLOCK && beat_idx == '0) begin
      beat[63:60] = REC_BLOCK;
      beat[59:52] = head.job_id;
      beat[51:49] = head.group;
      beat[48]    = head.aborted;
      beat[47:40] = head.seq_idx;
      beat[39:36] = head.len_idx;
      beat[28:16] = head.length;
      beat[15:0]  = head.survived + head.failed;
    end else if (head.kind == ENT_BLOCK) begin
      beat[63:48] = head.survived;
      beat[47:32] = head.failed;
      beat[31:16] = head.missed;
    end else if (beat_idx == '0) begin
      beat[63:60] = REC_ASSIGN;
      beat[59:52] = head.job_id;
      beat[51:49] = head.group;
      beat[48]    = head.aborted;
      beat[47:40] = head.missed[MISS8_W-1:0];
    end else begin
      beat = count_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_idx  <= '0;
      out_valid <= 1'b0;
    end else if (write_go) begin
      beat_idx  <= recq_pop ? '0 : beat_idx + 1'b1;
      out_valid <= 1'b1;
    end else if (rec.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_go) begin
      out_data     <= beat;
      out_last     <= emit_end || beat_idx == head_beats - 1'b1;
      out_reserved <= !emit_end || end_shots != '0;
      out_is_end   <= emit_end;
      out_aborted  <= end_status == JOB_ABORTED;
    end
  end

  // matrix bank is free once its job-end beat is loaded
  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      bank_clear[b] = tok_pop && head.kind == ENT_ASSIGN && head.bank == BANK_W'(b);
    end
  end

  // RETIRE
  logic retire;
  logic retire_aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire         <= 1'b0;
      retire_aborted <= 1'b0;
    end else begin
      retire         <= out_valid && rec.ready && out_is_end;
      retire_aborted <= out_valid && rec.ready && out_is_end && out_aborted;
    end
  end

  assign rec.valid          = out_valid;
  assign rec.data           = out_data;
  assign rec.last           = out_last;
  assign rec.reserved       = out_reserved;
  assign rec.retire         = retire;
  assign rec.retire_aborted = retire_aborted;

endmodule
