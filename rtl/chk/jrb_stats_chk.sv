// Bound assertions of the statistics unit.
module jrb_stats_chk
  import jrb_pkg::*;
#(
    parameter int unsigned RECQ_DEPTH = 40,
    parameter int unsigned QCOUNT_W = 7,
    parameter int unsigned ENQ_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rec_valid,
    input logic                 rec_ready,
    input logic [  AXIS_DW-1:0] rec_data,
    input logic                 rec_last,
    input logic                 rec_reserved,
    input logic                 rec_retire,
    input logic                 jobend_valid,
    input logic                 jobend_ready,
    input logic                 release_valid,
    input logic [          6:0] release_beats,
    input logic                 count,
    input logic                 count_assign,
    input logic                 tok_pending,
    input logic [JOBSHOT_W-1:0] job_count,
    input logic [JOBSHOT_W-1:0] tok_shots,
    input logic                 assign_close,
    input logic [   BANK_W-1:0] count_bank,
    input logic [    NBANK-1:0] bank_clear,
    input logic [ QCOUNT_W-1:0] recq_count,
    input logic [    ENQ_W-1:0] enq_count
);

  logic handshake;

  assign handshake = rec_valid && rec_ready;

  // RECORD STREAM TRACKING
  logic      [        2:0] beat_pos;  // beat within the current record
  rec_type_e               rec_type;
  logic      [ SHOT_W-1:0] block_shots;
  logic                    job_open;  // records of a job seen, its job-end not yet
  logic      [JOBID_W-1:0] open_id;
  rec_type_e               beat_type;

  assign beat_type = rec_type_e'(rec_data[63:60]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_pos <= '0;
      job_open <= 1'b0;
    end else if (handshake) begin
      beat_pos <= rec_last ? '0 : beat_pos + 1'b1;
      if (beat_pos == '0) begin
        rec_type    <= beat_type;
        block_shots <= rec_data[15:0];
        if (beat_type == REC_JOB_END) begin
          job_open <= 1'b0;
        end else begin
          job_open <= 1'b1;
          open_id  <= rec_data[59:52];
        end
      end
    end
  end

  // HANDSHAKE
  a_reserved_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_reserved |-> rec_ready);

  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_data
  ) && $stable(
      rec_last
  ) && $stable(
      rec_reserved
  ));

  // RECORD FORMAT
  a_rec_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && beat_pos == '0 |->
      beat_type == REC_BLOCK || beat_type == REC_ASSIGN || beat_type == REC_JOB_END);

  a_job_end_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && beat_pos == '0 |-> rec_last == (beat_type == REC_JOB_END));

  a_block_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && beat_pos == 3'd1 && rec_type == REC_BLOCK |-> rec_last);

  a_assign_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && rec_type == REC_ASSIGN && beat_pos != '0 && rec_last |->
      beat_pos == 3'(REC_ASSIGN1_BEATS - 1) || beat_pos == 3'(REC_ASSIGN2_BEATS - 1));

  a_assign_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && rec_type == REC_ASSIGN && beat_pos == 3'(REC_ASSIGN2_BEATS - 1) |-> rec_last);

  a_survived_failed_shots :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && beat_pos == 3'd1 && rec_type == REC_BLOCK |->
      17'(rec_data[63:48]) + 17'(rec_data[47:32]) == 17'(block_shots));

  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && beat_pos == '0 && job_open |-> rec_data[59:52] == open_id);

  a_reserved_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && !rec_reserved |-> beat_type == REC_JOB_END && rec_data[31:0] == '0);

  a_retire :
  assert property (@(posedge clk) disable iff (!rst_n) rec_retire |-> $past(
      handshake && beat_pos == '0 && beat_type == REC_JOB_END
  ));

  // TOKENS AND READOUT ORDER
  // A readout past the shots started of the pending token belongs to the next
  // job, whose token must not be needed before this one is processed.
  a_token_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) jobend_valid |-> jobend_ready);

  a_token_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      count && tok_pending |-> job_count < tok_shots);

  // The result path proof relies on this spacing, which the shortest shot
  // (five cycles from readout to readout) keeps.
  a_readout_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) count |=> !count ##1 !count);

  a_token_count :
  assert property (@(posedge clk) disable iff (!rst_n) tok_pending |-> job_count <= tok_shots);

  // RECORD QUEUE AND BANKS
  a_recq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(recq_count) + 32'(enq_count) <= RECQ_DEPTH);

  a_release_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> release_beats != '0);

  // A bank is busy from its job's close until the job-end record has been
  // loaded. Counting into a busy bank would corrupt records still queued.
  logic [NBANK-1:0] bank_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      for (int b = 0; b < NBANK; b++) begin
        if (bank_clear[b]) bank_busy[b] <= 1'b0;
        else if (assign_close && count_bank == BANK_W'(b)) bank_busy[b] <= 1'b1;
      end
    end
  end

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) count_assign |-> !bank_busy[count_bank]);

  a_bank_close_free :
  assert property (@(posedge clk) disable iff (!rst_n) assign_close |-> !bank_busy[count_bank]);

  // COVERAGE
  c_partial_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      handshake && beat_pos == '0 && beat_type == REC_BLOCK && rec_data[48]);

  c_dropped_job :
  cover property (@(posedge clk) disable iff (!rst_n) handshake && !rec_reserved);

  c_unreserved_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_reserved && !rec_ready);

  c_full_burst :
  cover property (@(posedge clk) disable iff (!rst_n) enq_count == ENQ_W'(NQ));

  c_bank_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) count_assign && bank_busy != '0);

endmodule

bind jrb_stats jrb_stats_chk #(
    .RECQ_DEPTH(RECQ_DEPTH),
    .QCOUNT_W  (RECQ_PTR_W + 1),
    .ENQ_W     (QW + 1)
) u_stats_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rec_valid    (rec.valid),
    .rec_ready    (rec.ready),
    .rec_data     (rec.data),
    .rec_last     (rec.last),
    .rec_reserved (rec.reserved),
    .rec_retire   (rec.retire),
    .jobend_valid (jobend.valid),
    .jobend_ready (jobend.ready),
    .release_valid(res.release_valid),
    .release_beats(res.release_beats),
    .count        (count),
    .count_assign (count_assign),
    .tok_pending  (tok_pending),
    .job_count    (job_count),
    .tok_shots    (tok_shots),
    .assign_close (assign_close),
    .count_bank   (count_bank),
    .bank_clear   (bank_clear),
    .recq_count   (recq_count),
    .enq_count    (enq_count)
);
