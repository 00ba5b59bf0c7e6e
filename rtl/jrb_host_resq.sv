// Result FIFO with beat reservations and an AXI4-Stream master that sends whole records.
module jrb_host_resq
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    jrb_res_if.host res,
    jrb_rec_if.dst  rec,

    output logic               m_axis_res_tvalid,
    input  logic               m_axis_res_tready,
    output logic [AXIS_DW-1:0] m_axis_res_tdata,
    output logic               m_axis_res_tlast
);

  localparam int unsigned PTR_W = $clog2(RESQ_DEPTH);

  logic [AXIS_DW-1:0] store_data[RESQ_DEPTH];  // apart from TLAST, within the 4,096-bit limit
  logic [RESQ_DEPTH-1:0] store_last;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [RESQ_CNT_W-1:0] occupancy;  // stored beats plus the output register
  logic [RESQ_CNT_W-1:0] reserved;
  logic [RESQ_CNT_W-1:0] free;
  logic [RESQ_CNT_W-1:0] free_after;
  logic [RESQ_CNT_W-1:0] ready_beats;  // stored beats of records whose last beat is in
  logic [RESQ_CNT_W-1:0] open_beats;  // stored beats of the record being written
  logic out_valid;
  logic write;
  logic spend;
  logic unreserved;
  logic send;
  logic load;
  logic [RESQ_CNT_W-1:0] grant_beats;
  logic [RESQ_CNT_W-1:0] release_beats;

  assign free       = RESQ_CNT_W'(RESQ_DEPTH) - occupancy - reserved;

  // WRITE SIDE
  // A reserved beat always finds room. An unreserved beat (end record of a dropped job) may
  // only use space that no shot has been promised.
  assign rec.ready  = rec.reserved ? occupancy != RESQ_CNT_W'(RESQ_DEPTH) : free != '0;
  assign write      = rec.valid && rec.ready;
  assign spend      = write && rec.reserved;
  assign unreserved = write && !rec.reserved;

  always_ff @(posedge clk) begin
    if (write) begin
      store_data[wr_ptr] <= rec.data;
      store_last[wr_ptr] <= rec.last;
    end
  end

  // RESERVATIONS
  // The grant is given in the cycle of the request, so a request withdrawn at abort never
  // leaves a reservation behind. It must leave room for an unreserved beat of the same cycle.
  assign free_after    = free - RESQ_CNT_W'(unreserved);
  assign res.grant     = res.req && free_after >= res.req_beats;
  assign grant_beats   = res.grant ? res.req_beats : '0;
  assign release_beats = res.release_valid ? res.release_beats : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) reserved <= '0;
    else reserved <= reserved + grant_beats - RESQ_CNT_W'(spend) - release_beats;
  end

  // READ SIDE
  assign send = out_valid && m_axis_res_tready;
  assign load = ready_beats != '0 && (!out_valid || m_axis_res_tready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      occupancy   <= '0;
      ready_beats <= '0;
      open_beats  <= '0;
      out_valid   <= 1'b0;
    end else begin
      if (write) wr_ptr <= wr_ptr + 1'b1;
      if (load) rd_ptr <= rd_ptr + 1'b1;
      occupancy <= occupancy + RESQ_CNT_W'(write) - RESQ_CNT_W'(send);

      if (write && rec.last) begin
        ready_beats <= ready_beats + open_beats + 1'b1 - RESQ_CNT_W'(load);
        open_beats  <= '0;
      end else begin
        ready_beats <= ready_beats - RESQ_CNT_W'(load);
        if (write) open_beats <= open_beats + 1'b1;
      end

      if (load) out_valid <= 1'b1;
      else if (send) out_valid <= 1'b0;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (load) m_axis_res_tdata <= store_data[rd_ptr];
  end

  // TLAST is reset so that it is known before the first beat, as the other controls are.
  always_ff @(posedge clk) begin
    if (!rst_n) m_axis_res_tlast <= 1'b0;
    else if (load) m_axis_res_tlast <= store_last[rd_ptr];
  end

  assign m_axis_res_tvalid = rst_n && out_valid;

endmodule
