// Formal harness of the result FIFO and its reservations at the shipped depth of 64 beats.
module resq_formal
  import jrb_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               req,
    input logic [        6:0] req_beats,
    input logic               release_valid,
    input logic [        6:0] release_beats,
    input logic               rec_valid,
    input logic [AXIS_DW-1:0] rec_data,
    input logic               rec_last,
    input logic               rec_reserved,
    input logic               tready,
    input logic               pick            // the write to track
);

  localparam int unsigned CNT_W = RESQ_CNT_W;
  localparam int unsigned PTR_W = $clog2(RESQ_DEPTH);
  localparam int unsigned SUM_W = CNT_W + 2;

  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,
    TRACK_HELD = 2'd1,
    TRACK_SENT = 2'd2
  } track_e;

  logic               tvalid;
  logic [AXIS_DW-1:0] tdata;
  logic               tlast;

  jrb_res_if res ();
  jrb_rec_if rec ();

  jrb_host_resq dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .res              (res),
      .rec              (rec),
      .m_axis_res_tvalid(tvalid),
      .m_axis_res_tready(tready),
      .m_axis_res_tdata (tdata),
      .m_axis_res_tlast (tlast)
  );

  assign res.req           = req;
  assign res.req_beats     = req_beats;
  assign res.release_valid = release_valid;
  assign res.release_beats = release_beats;
  assign rec.valid         = rec_valid;
  assign rec.data          = rec_data;
  assign rec.last          = rec_last;
  assign rec.reserved      = rec_reserved;
  assign rec.retire        = 1'b0;
  assign rec.retire_aborted = 1'b0;

  logic write;
  logic send;
  logic spend;

  assign write = rec.valid && rec.ready;
  assign send  = tvalid && tready;
  assign spend = write && rec.reserved;

  // SHADOW COUNTS
  logic [CNT_W-1:0] owed;  // granted, not yet spent or returned
  logic [CNT_W-1:0] held;  // written, not yet sent
  logic [CNT_W-1:0] open_beats;  // written beats of a record without its last beat
  logic             mid_record;  // a beat without TLAST was sent last cycle

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed       <= '0;
      held       <= '0;
      open_beats <= '0;
      mid_record <= 1'b0;
    end else begin
      owed <= owed + (res.grant ? req_beats : '0) - CNT_W'(spend) -
          (release_valid ? release_beats : '0);
      held <= held + CNT_W'(write) - CNT_W'(send);
      if (write) open_beats <= rec_last ? '0 : open_beats + 1'b1;
      if (send) mid_record <= !tlast;
      else if (tvalid) mid_record <= mid_record;
      else mid_record <= 1'b0;
    end
  end

  // TRACKED BEAT
  track_e             track;
  logic [AXIS_DW-1:0] track_data;
  logic               track_last;
  logic               track_closed;  // the last beat of its record is written
  logic [  CNT_W-1:0] track_ahead;  // beats written before it and not sent
  logic [  PTR_W-1:0] track_index;  // store entry, for the induction only
  logic               track_send;

  assign track_send = send && track == TRACK_HELD && track_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
    end else if (track == TRACK_IDLE && write && pick) begin
      track        <= TRACK_HELD;
      track_data   <= rec_data;
      track_last   <= rec_last;
      track_closed <= rec_last;
      track_ahead  <= held - CNT_W'(send);
      track_index  <= dut.wr_ptr;
    end else if (track == TRACK_HELD) begin
      if (write && rec_last) track_closed <= 1'b1;
      if (send) begin
        if (track_ahead == '0) track <= TRACK_SENT;
        else track_ahead <= track_ahead - 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // The record writer holds a beat until it is taken, spends only beats that
  // were reserved and returns no more than it holds. A beat without a
  // reservation is a whole one-beat record (the job-end record of a dropped
  // job). The emitter asks for no more than the FIFO holds.
  logic out_of_init = 1'b0;
  logic rec_wait;
  logic [AXIS_DW-1:0] rec_wait_data;
  logic rec_wait_last;
  logic rec_wait_reserved;

  always_ff @(posedge clk) begin
    out_of_init       <= 1'b1;
    rec_wait          <= rst_n && rec_valid && !rec.ready;
    rec_wait_data     <= rec_data;
    rec_wait_last     <= rec_last;
    rec_wait_reserved <= rec_reserved;
  end

  always @(posedge clk) begin
    if (!out_of_init) assume (!rst_n);
    if (rst_n) begin
      assume (!rec_wait || rec_valid && rec_data == rec_wait_data && rec_last == rec_wait_last &&
              rec_reserved == rec_wait_reserved);
      assume (SUM_W'(rec_valid && rec_reserved) + (release_valid ? SUM_W'(release_beats) : '0)
              <= SUM_W'(owed));
      assume (!rec_valid || rec_reserved || rec_last);
      assume (!req || req_beats != '0 && req_beats <= 7'(RESQ_DEPTH));
    end
  end

  // PROPERTIES
  logic [SUM_W-1:0] promised;

  assign promised = SUM_W'(dut.occupancy) + SUM_W'(dut.reserved);

  always_comb begin
    if (rst_n) begin
      // the reservations never let the FIFO overflow
      p_reserved_room : assert (!(rec_valid && rec_reserved) || rec.ready);
      p_no_overflow : assert (!write || held < CNT_W'(RESQ_DEPTH));
      p_promised : assert (promised <= SUM_W'(RESQ_DEPTH));
      // every grant is counted until it is spent or returned
      p_reserved : assert (dut.reserved == owed);
      p_grant : assert (!res.grant || req);
      // order kept, nothing lost or duplicated, records whole
      p_order : assert (!track_send || tdata == track_data && tlast == track_last);
      p_whole : assert (!track_send || track_closed);
      p_unbroken : assert (!mid_record || tvalid);
      p_occupancy : assert (dut.occupancy == held);

      // induction strengthening
      i_out : assert (tvalid == dut.out_valid);
      i_ptr : assert (PTR_W'(dut.wr_ptr - dut.rd_ptr) == PTR_W'(held - CNT_W'(dut.out_valid)));
      i_held : assert (held <= CNT_W'(RESQ_DEPTH) && (held != '0 || !dut.out_valid));
      i_beats : assert (SUM_W'(dut.ready_beats) + SUM_W'(dut.open_beats) + SUM_W'(dut.out_valid) ==
                        SUM_W'(held));
      i_open : assert (dut.open_beats == open_beats);
      i_rest : assert (!(dut.out_valid && !tlast) || dut.ready_beats != '0);
      i_ready_end : assert (dut.ready_beats == '0 ||
                            dut.store_last[dut.rd_ptr + PTR_W'(dut.ready_beats - 1'b1)]);
      i_mid : assert (!mid_record || dut.out_valid || dut.ready_beats != '0);
      i_ahead : assert (track != TRACK_HELD || track_ahead < held);
      i_closed : assert (track != TRACK_HELD || track_closed ||
                         SUM_W'(track_ahead) + SUM_W'(open_beats) >= SUM_W'(held));
      i_index : assert (track != TRACK_HELD || track_ahead < CNT_W'(dut.out_valid) ||
                        track_index == dut.rd_ptr + PTR_W'(track_ahead - CNT_W'(dut.out_valid)));
      i_stored : assert (track != TRACK_HELD || track_ahead < CNT_W'(dut.out_valid) ||
                         dut.store_data[track_index] == track_data &&
                         dut.store_last[track_index] == track_last);
      i_output : assert (track != TRACK_HELD || track_ahead != '0 || !dut.out_valid ||
                         tdata == track_data && tlast == track_last);
    end
  end

endmodule
