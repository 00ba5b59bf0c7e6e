// Bound assertions of the measurement pairing unit.
module jrb_qec_meas_chk
  import jrb_qec_pkg::*;
#(
    localparam int unsigned FPTR_W = $clog2(FLIPQ_DEPTH) + 1,
    localparam int unsigned OPTR_W = $clog2(OUTQ_DEPTH) + 1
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
    input logic reserve,
    input logic room,
    input logic fill,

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
    input logic pair,
    input logic take,
    input logic unpaired,
    input logic drop_discard,
    input logic discard_owed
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
      s_ready == (rst_n && !clear && (raw_count != OPTR_W'(OUTQ_DEPTH))));

  // LEVELS
  a_flip_range :
  assert property (flip_count <= FPTR_W'(FLIPQ_DEPTH));
  a_raw_range :
  assert property (raw_count <= OPTR_W'(OUTQ_DEPTH));
  a_levels :
  assert property ((flipq_level == flip_count) && (outq_level == raw_count));
  a_slots_split :
  assert property (flip_count == pending + FPTR_W'(raw_count));
  a_fill_between :
  assert property (FPTR_W'(fill_ptr - head_ptr) <= flip_count);

  // NO OVERFLOW OR UNDERFLOW
  a_room :
  assert property (room == ((FPTR_W + 1)'(flip_count) + (FPTR_W + 1)'(reserve) <
      (FPTR_W + 1)'(FLIPQ_DEPTH)));
  a_reserve_fits :
  assert property (reserve |-> flip_count < FPTR_W'(FLIPQ_DEPTH));
  a_fill_reserved :
  assert property (fill |-> fill_ptr != res_ptr);
  a_take_fits :
  assert property (take |-> raw_count < OPTR_W'(OUTQ_DEPTH));

  // PAIRING
  a_pair_filled :
  assert property (pair |-> (head_ptr != fill_ptr) && (raw_count != '0));
  a_unpaired_rule :
  assert property (unpaired |-> (pending == '0) && !reserve);
  a_discard_first :
  assert property (drop_discard |-> !take && !unpaired);

  // COVER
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
