// Pairing of flip slots with raw outcomes into corrected outcomes.
module jrb_qec_meas
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D          = 5,
    parameter int unsigned FLIP_SLOTS = FLIPQ_DEPTH,
    parameter int unsigned OUT_SLOTS  = OUTQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // RAW OUTCOMES
    input  logic             s_axis_meas_tvalid,
    output logic             s_axis_meas_tready,
    input  logic [RAW_W-1:0] s_axis_meas_tdata,

    // CORRECTED OUTCOMES
    output logic              m_axis_meas_tvalid,
    input  logic              m_axis_meas_tready,
    output logic [MEAS_W-1:0] m_axis_meas_tdata,

    jrb_qec_flip_if.meas flip,
    jrb_qec_ctl_if.meas  ctl
);

  localparam int unsigned FPTR_W = $clog2(FLIP_SLOTS) + 1;
  localparam int unsigned OPTR_W = $clog2(OUT_SLOTS) + 1;
  localparam int unsigned DISCARD_W = 16;  // outcomes still to drop after clears, saturating

  if (D < D_MIN || D > D_MAX) begin : g_distance_check
    $error("jrb_qec_meas: code distance %0d out of range", D);
  end

  // FLIP QUEUE
  // A slot is filled when it lies between the head and the fill pointer, because the frame
  // unit fills slots strictly in reservation order.
  logic [   QUBIT_W-1:0] slot_qubit                                               [FLIP_SLOTS];
  logic [FLIP_SLOTS-1:0] slot_basis;
  logic [FLIP_SLOTS-1:0] slot_flip;
  logic [    FPTR_W-1:0] res_ptr;
  logic [    FPTR_W-1:0] fill_ptr;
  logic [    FPTR_W-1:0] head_ptr;
  logic [    FPTR_W-1:0] flip_count;
  logic [      FPTR_W:0] flip_claimed;  // slots with this cycle's reservation

  // OUTCOME QUEUE
  logic [ OUT_SLOTS-1:0] raw_bit;
  logic [    OPTR_W-1:0] raw_wr_ptr;
  logic [    OPTR_W-1:0] raw_rd_ptr;
  logic [    OPTR_W-1:0] raw_count;

  // OUTCOME INTAKE
  logic [    FPTR_W-1:0] pending;  // reserved slots whose outcome has not arrived
  logic [    FPTR_W-1:0] pending_next;
  logic [ DISCARD_W-1:0] discard_left;
  logic [   DISCARD_W:0] discard_sum;
  logic                  raw_open;
  logic                  accept;
  logic                  slot_waiting;
  logic                  drop_discard;
  logic                  take;
  logic                  unpaired;
  logic                  unused_raw_bits;

  // PAIRING
  logic [     SEQ_W-1:0] seq;
  logic                  out_valid;
  logic [    MEAS_W-1:0] out_data;
  logic                  pair;
  logic [    MEAS_W-1:0] pair_data;

  // LEVELS AND ROOM
  // Room counts this cycle's reservation, because the frame unit decides a cycle before the
  // slot it asks for is reserved.
  assign flip_count = res_ptr - head_ptr;
  assign raw_count = raw_wr_ptr - raw_rd_ptr;
  assign flip_claimed = {1'b0, flip_count} + (FPTR_W + 1)'(flip.reserve);
  assign flip.room = flip_claimed < (FPTR_W + 1)'(FLIP_SLOTS);
  assign ctl.flipq_level = LEVEL_W'(flip_count);
  assign ctl.outq_level = LEVEL_W'(raw_count);

  // SLOTS
  always_ff @(posedge clk) begin
    if (flip.reserve) begin
      slot_qubit[res_ptr[FPTR_W-2:0]] <= flip.qubit;
      slot_basis[res_ptr[FPTR_W-2:0]] <= flip.basis;
    end
    if (flip.fill) slot_flip[fill_ptr[FPTR_W-2:0]] <= flip.flip;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      res_ptr  <= '0;
      fill_ptr <= '0;
      head_ptr <= '0;
    end else begin
      res_ptr  <= res_ptr + FPTR_W'(flip.reserve);
      fill_ptr <= fill_ptr + FPTR_W'(flip.fill);
      head_ptr <= head_ptr + FPTR_W'(pair);
    end
  end

  // OUTCOME INTAKE
  // Outcomes owed to slots reserved before a clear are dropped first. An outcome meets a
  // waiting slot when one was reserved earlier or is reserved in this very cycle. Only the
  // port is gated by reset, since every register behind it is reset anyway.
  assign raw_open = !ctl.clear && (raw_count != OPTR_W'(OUT_SLOTS));
  assign s_axis_meas_tready = rst_n && raw_open;
  assign accept = s_axis_meas_tvalid && raw_open;
  assign slot_waiting = (pending != '0) || flip.reserve;
  assign drop_discard = accept && (discard_left != '0);
  assign take = accept && (discard_left == '0) && slot_waiting;
  assign unpaired = accept && (discard_left == '0) && !slot_waiting;
  assign pending_next = pending + FPTR_W'(flip.reserve) - FPTR_W'(take);
  assign discard_sum = {1'b0, discard_left} + (DISCARD_W + 1)'(pending_next);

  assign unused_raw_bits = ^s_axis_meas_tdata[RAW_W-1:1];

  always_ff @(posedge clk) begin
    if (take) raw_bit[raw_wr_ptr[OPTR_W-2:0]] <= s_axis_meas_tdata[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      discard_left <= '0;
      raw_wr_ptr <= '0;
      raw_rd_ptr <= '0;
    end else if (ctl.clear) begin
      pending <= '0;
      discard_left <= discard_sum[DISCARD_W] ? '1 : discard_sum[DISCARD_W-1:0];
      raw_wr_ptr <= '0;
      raw_rd_ptr <= '0;
    end else begin
      pending <= pending_next;
      discard_left <= discard_left - DISCARD_W'(drop_discard);
      raw_wr_ptr <= raw_wr_ptr + OPTR_W'(take);
      raw_rd_ptr <= raw_rd_ptr + OPTR_W'(pair);
    end
  end

  // Both cases are counted in the handshake cycle, as the stream errors of the front end are.
  assign ctl.err_unpaired = unpaired;
  assign ctl.discard = drop_discard;

  // PAIRING
  always_comb begin
    logic flip_bit;
    logic raw;
    flip_bit = slot_flip[head_ptr[FPTR_W-2:0]];
    raw = raw_bit[raw_rd_ptr[OPTR_W-2:0]];
    pair_data = '0;
    pair_data[MEAS_OUTCOME] = raw ^ flip_bit;
    pair_data[MEAS_RAW] = raw;
    pair_data[MEAS_BASIS] = slot_basis[head_ptr[FPTR_W-2:0]];
    pair_data[MEAS_FLIP] = flip_bit;
    pair_data[MEAS_QUBIT_LSB+:QUBIT_W] = slot_qubit[head_ptr[FPTR_W-2:0]];
    pair_data[MEAS_SEQ_LSB+:SEQ_W] = seq;
  end

  assign pair = !ctl.clear && (head_ptr != fill_ptr) && (raw_count != '0) &&
      (!out_valid || m_axis_meas_tready);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) seq <= '0;
    else seq <= seq + SEQ_W'(pair);
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else if (pair) begin
      out_valid <= 1'b1;
      out_data  <= pair_data;
    end else if (m_axis_meas_tready) begin
      out_valid <= 1'b0;
    end
  end

  assign m_axis_meas_tvalid = rst_n && out_valid;
  assign m_axis_meas_tdata  = out_data;

endmodule
