// Bound assertions of the measurement pairing unit.
module jrb_qec_meas_chk
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned FLIP_SLOTS = FLIPQ_DEPTH,
    parameter  int unsigned OUT_SLOTS  = OUTQ_DEPTH,
    localparam int unsigned FPTR_W     = $clog2(FLIP_SLOTS) + 1,
    localparam int unsigned OPTR_W     = $clog2(OUT_SLOTS) + 1,
    localparam int unsigned DISCARD_W  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // STREAMS
    input logic              s_valid,
    input logic              s_ready,
    input logic              m_valid,
    input logic              m_ready,
    input logic [MEAS_W-1:0] m_data,

    // FLIP SLOTS
    input logic               reserve,
    input logic [QUBIT_W-1:0] reserve_qubit,
    input logic               reserve_basis,
    input logic               room,
    input logic               fill,
    input logic               fill_flip,
    input logic               raw,            // outcome bit on the input stream

    // QUEUES
    input logic [FPTR_W-1:0] res_ptr,
    input logic [FPTR_W-1:0] fill_ptr,
    input logic [FPTR_W-1:0] head_ptr,
    input logic [OPTR_W-1:0] raw_wr_ptr,
    input logic [OPTR_W-1:0] raw_rd_ptr,
    input logic [FPTR_W-1:0] pending,
    input logic [FPTR_W-1:0] flipq_level,
    input logic [OPTR_W-1:0] outq_level,

    // EVENTS
    input logic                 pair,
    input logic                 take,
    input logic                 unpaired,
    input logic                 drop_discard,
    input logic                 discard_owed,
    input logic [DISCARD_W-1:0] discard_left
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [FPTR_W-1:0] flip_count;
  logic [OPTR_W-1:0] raw_count;

  assign flip_count = res_ptr - head_ptr;
  assign raw_count  = raw_wr_ptr - raw_rd_ptr;

  // CORRECTED OUTCOME STREAM
  a_out_hold :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));
  a_out_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_valid);
  a_out_form :
  assert property (m_valid |-> (m_data[MEAS_OUTCOME] == (m_data[MEAS_RAW] ^ m_data[MEAS_FLIP])) &&
      (m_data[MEAS_QUBIT_LSB-1:MEAS_FLIP+1] == '0) &&
      (m_data[MEAS_SEQ_LSB-1:MEAS_QUBIT_LSB+QUBIT_W] == '0));

  // RAW OUTCOME STREAM
  a_in_ready :
  assert property (@(posedge clk) disable iff (1'b0)
      s_ready == (rst_n && !clear && (raw_count != OPTR_W'(OUT_SLOTS))));

  // LEVELS
  a_flip_range :
  assert property (flip_count <= FPTR_W'(FLIP_SLOTS));
  a_raw_range :
  assert property (raw_count <= OPTR_W'(OUT_SLOTS));
  a_levels :
  assert property ((flipq_level == flip_count) && (outq_level == raw_count));
  a_slots_split :
  assert property (flip_count == pending + FPTR_W'(raw_count));
  a_fill_between :
  assert property (FPTR_W'(fill_ptr - head_ptr) <= flip_count);

  // NO OVERFLOW OR UNDERFLOW
  a_room :
  assert property (room == ((FPTR_W + 1)'(flip_count) + (FPTR_W + 1)'(reserve) <
      (FPTR_W + 1)'(FLIP_SLOTS)));
  a_reserve_fits :
  assert property (reserve |-> flip_count < FPTR_W'(FLIP_SLOTS));
  a_fill_reserved :
  assert property (fill |-> fill_ptr != res_ptr);
  a_take_fits :
  assert property (take |-> raw_count < OPTR_W'(OUT_SLOTS));

  // PAIRING
  a_pair_filled :
  assert property (pair |-> (head_ptr != fill_ptr) && (raw_count != '0));
  a_unpaired_rule :
  assert property (unpaired |-> (pending == '0) && !reserve);
  a_discard_first :
  assert property (drop_discard |-> !take && !unpaired);

  // PAIRING ORDER
  // Copies of the slots, flips and outcomes since the last reset or clear. The n-th beat
  // presented after a clear carries slot n, its flip and the n-th outcome kept.
  logic [QUBIT_W-1:0] copy_qubit[FLIP_SLOTS];
  logic copy_basis[FLIP_SLOTS];
  logic copy_flip[FLIP_SLOTS];
  logic copy_raw[OUT_SLOTS];
  logic [FPTR_W-1:0] copy_reserved;
  logic [FPTR_W-1:0] copy_filled;
  logic [OPTR_W-1:0] copy_taken;
  logic [SEQ_W-1:0] beats;
  logic shown;  // the beat on the port was presented in the previous cycle
  logic new_beat;
  logic accept;
  logic [FPTR_W-1:0] owing;  // slots waiting for their outcome
  logic [FPTR_W-1:0] owing_next;
  logic expect_take;
  logic expect_discard;
  logic [DISCARD_W-1:0] owed;
  logic [DISCARD_W:0] owed_sum;

  assign new_beat = m_valid && !shown;
  assign accept = s_valid && s_ready;
  assign owing = copy_reserved - FPTR_W'(copy_taken);
  assign expect_discard = accept && (owed != '0);
  assign expect_take = accept && (owed == '0) && ((owing != '0) || reserve);
  assign owing_next = owing + FPTR_W'(reserve) - FPTR_W'(expect_take);
  assign owed_sum = {1'b0, owed} + (DISCARD_W + 1)'(owing_next);

  always_ff @(posedge clk) begin
    if (!rst_n) shown <= 1'b0;
    else shown <= m_valid && !m_ready;
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      copy_qubit[copy_reserved[FPTR_W-2:0]] <= reserve_qubit;
      copy_basis[copy_reserved[FPTR_W-2:0]] <= reserve_basis;
    end
    if (fill) copy_flip[copy_filled[FPTR_W-2:0]] <= fill_flip;
    if (expect_take) copy_raw[copy_taken[OPTR_W-2:0]] <= raw;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else if (clear) begin
      owed <= owed_sum[DISCARD_W] ? '1 : owed_sum[DISCARD_W-1:0];
    end else begin
      owed <= owed - DISCARD_W'(expect_discard);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      copy_reserved <= '0;
      copy_filled   <= '0;
      copy_taken    <= '0;
      beats         <= '0;
    end else begin
      copy_reserved <= copy_reserved + FPTR_W'(reserve);
      copy_filled   <= copy_filled + FPTR_W'(fill);
      copy_taken    <= copy_taken + OPTR_W'(expect_take);
      beats         <= beats + SEQ_W'(new_beat);
    end
  end

  a_owed_count :
  assert property (discard_left == owed);
  a_take_rule :
  assert property ((take == expect_take) && (drop_discard == expect_discard));
  a_beat_seq :
  assert property (new_beat |-> m_data[MEAS_SEQ_LSB+:SEQ_W] == beats);
  a_beat_order :
  assert property (new_beat |->
      (FPTR_W'(beats) != copy_filled) && (OPTR_W'(beats) != copy_taken) &&
      (m_data[MEAS_QUBIT_LSB+:QUBIT_W] == copy_qubit[beats[FPTR_W-2:0]]) &&
      (m_data[MEAS_BASIS] == copy_basis[beats[FPTR_W-2:0]]) &&
      (m_data[MEAS_FLIP] == copy_flip[beats[FPTR_W-2:0]]) &&
      (m_data[MEAS_RAW] == copy_raw[beats[OPTR_W-2:0]]));

  // COVER
  cp_qec_flipq_full :
  cover property (flip_count == FPTR_W'(FLIP_SLOTS));
  cp_qec_outq_full :
  cover property (raw_count == OPTR_W'(OUT_SLOTS));
  cp_qec_clear_owed :
  cover property (clear && ((pending != '0) || reserve));
  c_pair_on_reserve :
  cover property (take && reserve && (pending == '0));
  c_flip_full :
  cover property (!room);
  c_raw_full :
  cover property (!s_ready && !clear);
  c_discard :
  cover property (drop_discard);

  // DISCARD COUNTER
  // While outcomes are owed to slots dropped by a clear, every outcome taken is discarded.
  a_discard_owed_first :
  assert property (discard_owed |-> !take && !unpaired);
  a_discard_owed :
  assert property (drop_discard |-> discard_owed);

endmodule
