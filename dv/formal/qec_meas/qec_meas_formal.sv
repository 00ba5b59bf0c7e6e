// Formal harness of the pairing unit at four flip slots and four outcome entries.
module qec_meas_formal
  import jrb_qec_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    localparam int unsigned CNT_W = $clog2(SLOTS) + 1,  // pointer width of the queues
    localparam int unsigned DISCARD_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               reserve,
    input logic [QUBIT_W-1:0] reserve_qubit,
    input logic               reserve_basis,
    input logic               fill,
    input logic               fill_flip,
    input logic               s_valid,
    input logic [  RAW_W-1:0] s_data,
    input logic               m_ready,
    input logic               pick            // the reservation to track
);

  logic              s_ready;
  logic              m_valid;
  logic [MEAS_W-1:0] m_data;

  jrb_qec_flip_if flip ();
  jrb_qec_ctl_if ctl ();

  assign flip.reserve = reserve;
  assign flip.qubit = reserve_qubit;
  assign flip.basis = reserve_basis;
  assign flip.fill = fill;
  assign flip.flip = fill_flip;
  assign ctl.clear = clear;

  jrb_qec_meas #(
      .D         (3),
      .FLIP_SLOTS(SLOTS),
      .OUT_SLOTS (SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_meas_tvalid(s_valid),
      .s_axis_meas_tready(s_ready),
      .s_axis_meas_tdata (s_data),
      .m_axis_meas_tvalid(m_valid),
      .m_axis_meas_tready(m_ready),
      .m_axis_meas_tdata (m_data),
      .flip              (flip.meas),
      .ctl               (ctl.meas)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // REFERENCE COUNTS
  // Every count runs from the end of the last reset or clear. A beat first presented in the
  // clear cycle was paired before it.
  logic                 accept;
  logic                 shown_q;  // the beat on the port was presented in the previous cycle
  logic                 new_beat;
  logic                 live;  // a cycle after reset that is not the clear cycle
  logic [    CNT_W-1:0] reserved;  // slots reserved
  logic [    CNT_W-1:0] filled;  // slots filled
  logic [    CNT_W-1:0] taken;  // outcomes kept for a slot
  logic [    CNT_W-1:0] beats;  // beats presented before this cycle
  logic [    CNT_W-1:0] paired;  // beats presented up to this cycle, so pairs made before it
  logic [    CNT_W-1:0] pending;  // slots whose outcome has not arrived
  logic [    CNT_W-1:0] slots_held;  // slots not yet paired
  logic [    CNT_W-1:0] outcomes_held;  // outcomes not yet paired
  logic [    SEQ_W-1:0] seq;  // beats presented before this cycle, at the sequence width
  logic [DISCARD_W-1:0] owed;  // outcomes to drop
  logic                 ref_discard;
  logic                 ref_take;
  logic                 ref_unpaired;
  logic [  DISCARD_W:0] owed_sum;
  logic [    CNT_W-1:0] pending_next;

  assign live = rst_n && !clear;
  assign accept = s_valid && s_ready;
  assign new_beat = m_valid && !shown_q;
  assign paired = beats + CNT_W'(new_beat);
  assign slots_held = reserved - paired;
  assign outcomes_held = taken - paired;
  assign pending = reserved - taken;
  assign ref_discard = accept && (owed != '0);
  assign ref_take = accept && (owed == '0) && ((pending != '0) || reserve);
  assign ref_unpaired = accept && (owed == '0) && (pending == '0) && !reserve;
  assign pending_next = pending + CNT_W'(reserve) - CNT_W'(ref_take);
  assign owed_sum = {1'b0, owed} + (DISCARD_W + 1)'(pending_next);

  always_ff @(posedge clk) begin
    if (!rst_n) shown_q <= 1'b0;
    else shown_q <= m_valid && !m_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      filled <= '0;
      taken <= '0;
      beats <= '0;
      seq <= '0;
      owed <= '0;
    end else if (clear) begin
      reserved <= '0;
      filled <= '0;
      taken <= '0;
      beats <= '0;
      seq <= '0;
      owed <= owed_sum[DISCARD_W] ? '1 : owed_sum[DISCARD_W-1:0];
    end else begin
      reserved <= reserved + CNT_W'(reserve);
      filled <= filled + CNT_W'(fill);
      taken <= taken + CNT_W'(ref_take);
      beats <= beats + CNT_W'(new_beat);
      seq <= seq + SEQ_W'(new_beat);
      owed <= owed - DISCARD_W'(ref_discard);
    end
  end

  // ENVIRONMENT
  // The frame unit reserves a slot a cycle after it saw room outside the clear cycle, and fills
  // slots in reservation order, each after its reservation.
  logic room_q;

  always_ff @(posedge clk) begin
    if (!rst_n) room_q <= 1'b0;
    else room_q <= flip.room && !clear;
  end

  always_comb begin
    if (rst_n) begin
      if (reserve) assume (room_q);
      if (fill && !clear) assume (filled != reserved);
    end
  end

  // TRACKED SLOT
  // One reservation, chosen by the solver, is recorded with its place among the slots of its
  // clear interval. Its outcome is the one taken when every earlier slot has had its own, its
  // flip comes with the fill when every earlier slot is filled, and its beat is the next one
  // presented when every earlier slot has had its beat.
  typedef enum logic [1:0] {
    TRACK_IDLE  = 2'd0,
    TRACK_HELD  = 2'd1,
    TRACK_SHOWN = 2'd2
  } track_e;

  track_e               track;
  logic   [QUBIT_W-1:0] track_qubit;
  logic                 track_basis;
  logic   [  CNT_W-1:0] track_index;
  logic   [  SEQ_W-1:0] track_seq;
  logic                 track_has_flip;
  logic                 track_flip;
  logic                 track_has_raw;
  logic                 track_raw;
  logic                 track_beat;
  logic                 track_fill;
  logic                 track_take;

  assign track_beat = (track == TRACK_HELD) && new_beat && (beats == track_index);
  assign track_fill = (track == TRACK_HELD) && fill && live && !track_has_flip &&
      (filled == track_index);
  assign track_take = (track == TRACK_HELD) && ref_take && live && !track_has_raw &&
      (taken == track_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
    end else if (clear) begin
      track <= TRACK_IDLE;
    end else if (track == TRACK_IDLE) begin
      if (reserve && pick) begin
        track          <= TRACK_HELD;
        track_qubit    <= reserve_qubit;
        track_basis    <= reserve_basis;
        track_index    <= reserved;
        track_seq      <= seq + SEQ_W'(new_beat) + SEQ_W'(slots_held);
        track_has_flip <= 1'b0;
        track_has_raw  <= ref_take && (taken == reserved);
        track_raw      <= s_data[0];
      end
    end else if (track == TRACK_HELD) begin
      if (track_beat) track <= TRACK_SHOWN;
      if (track_fill) begin
        track_has_flip <= 1'b1;
        track_flip     <= fill_flip;
      end
      if (track_take) begin
        track_has_raw <= 1'b1;
        track_raw     <= s_data[0];
      end
    end
  end

  // QUEUE ENTRIES OF THE TRACKED SLOT
  logic               track_open;
  logic [  CNT_W-1:0] track_ahead;  // slots between the head and the tracked slot
  logic [  CNT_W-1:0] track_slot;
  logic [  CNT_W-1:0] track_entry;
  logic [QUBIT_W-1:0] slot_qubit;
  logic               slot_basis;
  logic               slot_flip;
  logic               slot_raw;

  assign track_open  = (track == TRACK_HELD) && !track_beat;
  assign track_ahead = track_index - paired;
  assign track_slot  = CNT_W'(dut.head_ptr) + track_ahead;
  assign track_entry = CNT_W'(dut.raw_rd_ptr) + track_ahead;

  always_comb begin
    slot_qubit = dut.slot_qubit[track_slot[$clog2(SLOTS)-1:0]];
    slot_basis = dut.slot_basis[track_slot[$clog2(SLOTS)-1:0]];
    slot_flip  = dut.slot_flip[track_slot[$clog2(SLOTS)-1:0]];
    slot_raw   = dut.raw_bit[track_entry[$clog2(SLOTS)-1:0]];
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // outcome intake, discards first after a clear
      p_discard : assert (ctl.discard == ref_discard);
      p_unpaired : assert (ctl.err_unpaired == ref_unpaired);
      p_ready : assert (s_ready == (!clear && (outcomes_held != CNT_W'(SLOTS))));

      // queue levels, so nothing lost or duplicated
      p_flip_level : assert (ctl.flipq_level == LEVEL_W'(slots_held));
      p_outcome_level : assert (ctl.outq_level == LEVEL_W'(outcomes_held));
      p_room : assert (flip.room == ((slots_held + CNT_W'(reserve)) < CNT_W'(SLOTS)));

      // beats in reservation order, each with its own slot, flip and outcome
      p_beat_slot :
      assert (!new_beat || ((beats != reserved) && (beats != filled) && (beats != taken)));
      p_beat_seq : assert (!new_beat || (m_data[MEAS_SEQ_LSB+:SEQ_W] == seq));
      p_track_beat :
      assert (!track_beat || (track_has_flip && track_has_raw
          && (m_data[MEAS_QUBIT_LSB+:QUBIT_W] == track_qubit)
          && (m_data[MEAS_BASIS] == track_basis) && (m_data[MEAS_FLIP] == track_flip)
          && (m_data[MEAS_RAW] == track_raw) && (m_data[MEAS_OUTCOME] == (track_raw ^ track_flip))
          && (m_data[MEAS_SEQ_LSB+:SEQ_W] == track_seq)));

      // induction strengthening on the pointers and counters
      i_reserved : assert (CNT_W'(dut.res_ptr) == reserved);
      i_filled : assert (CNT_W'(dut.fill_ptr) == filled);
      i_taken : assert (CNT_W'(dut.raw_wr_ptr) == taken);
      i_head : assert ((CNT_W'(dut.head_ptr) == paired) && (CNT_W'(dut.raw_rd_ptr) == paired));
      i_seq : assert (dut.seq == seq + SEQ_W'(new_beat));
      i_pending : assert (CNT_W'(dut.pending) == pending);
      i_owed : assert (dut.discard_left == owed);
      i_order :
      assert (((filled - paired) <= slots_held) && (outcomes_held <= slots_held)
          && (slots_held <= CNT_W'(SLOTS)));
      i_shown : assert (!shown_q || dut.out_valid);
    end

    // induction strengthening on the tracked slot
    if (rst_n && track_open) begin
      i_track_held : assert (track_ahead < slots_held);
      i_track_seq : assert (track_seq == seq + SEQ_W'(new_beat) + SEQ_W'(track_ahead));
      i_track_has_flip : assert (track_has_flip == (track_ahead < (filled - paired)));
      i_track_has_raw : assert (track_has_raw == (track_ahead < outcomes_held));
      i_track_qubit : assert (slot_qubit == track_qubit);
      i_track_basis : assert (slot_basis == track_basis);
      i_track_flip : assert (!track_has_flip || (slot_flip == track_flip));
      i_track_raw : assert (!track_has_raw || (slot_raw == track_raw));
    end
  end

endmodule
