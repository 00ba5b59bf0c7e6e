// Randomized-benchmarking engine with flat AXI ports.
module jrb_top
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // RESULTS
    output logic               m_axis_res_tvalid,
    input  logic               m_axis_res_tready,
    output logic [AXIS_DW-1:0] m_axis_res_tdata,
    output logic               m_axis_res_tlast,

    // AWG
    output logic               m_axis_awg_tvalid,
    input  logic               m_axis_awg_tready,
    output logic [AXIS_DW-1:0] m_axis_awg_tdata,
    output logic               m_axis_awg_tuser,
    output logic               m_axis_awg_tlast,

    // ADC
    input logic                      adc_valid,
    input logic [NLANE*SAMPLE_W-1:0] adc_data,

    output logic irq
);

  cfg_t cfg;

  jrb_job_if job_bus ();
  jrb_rcmd_if rcmd_bus ();
  jrb_flush_if flush_bus ();
  jrb_idx_if idx_bus ();
  jrb_idx_if idx1_bus ();
  jrb_idx_if idx2_bus ();
  jrb_cliff_if cliff_bus ();
  jrb_cliff_if cliff2_bus ();
  jrb_shot_if shot_bus ();
  jrb_res_if res_bus ();
  jrb_rec_if rec_bus ();
  jrb_jobend_if jobend_bus ();
  jrb_meas_if meas_bus ();
  jrb_iq_if iq_bus ();
  jrb_state_if state_bus ();
  jrb_wt_if wt_bus ();
  jrb_status_if status_bus ();

  jrb_host u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .m_axis_res_tlast (m_axis_res_tlast),
      .irq              (irq),
      .cfg              (cfg),
      .job              (job_bus.host),
      .res              (res_bus.host),
      .rec              (rec_bus.dst),
      .wt               (wt_bus.host),
      .status           (status_bus.host)
  );

  jrb_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job_bus.ctrl),
      .rcmd  (rcmd_bus.src),
      .shot  (shot_bus.src),
      .flush (flush_bus.src),
      .jobend(jobend_bus.src)
  );

  jrb_rand u_rand (
      .clk  (clk),
      .rst_n(rst_n),
      .rcmd (rcmd_bus.dst),
      .flush(flush_bus.dst),
      .idx  (idx_bus.src)
  );

  // INDEX SPLIT
  // Each algebra sees only the indices of its own mode, and the lane's ready comes from the
  // algebra that the index belongs to.
  for (genvar g = 0; g < NQ; g++) begin : g_idx
    logic pair_index;

    assign pair_index = idx_bus.data[g].mode == MODE_RB2;
    assign idx1_bus.valid[g] = idx_bus.valid[g] && !pair_index;
    assign idx1_bus.data[g] = idx_bus.data[g];
    assign idx2_bus.valid[g] = idx_bus.valid[g] && pair_index;
    assign idx2_bus.data[g] = idx_bus.data[g];
    assign idx_bus.ready[g] = pair_index ? idx2_bus.ready[g] : idx1_bus.ready[g];
  end

  jrb_cliff1 u_cliff1 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush_bus.dst),
      .idx  (idx1_bus.dst),
      .cliff(cliff_bus.src)
  );

  jrb_cliff2 u_cliff2 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush_bus.dst),
      .idx  (idx2_bus.dst),
      .cliff(cliff2_bus.src)
  );

  jrb_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .shot             (shot_bus.dst),
      .cliff            (cliff_bus.dst),
      .cliff_pair       (cliff2_bus.dst),
      .flush            (flush_bus.dst),
      .res              (res_bus.emit),
      .meas             (meas_bus.emit),
      .state            (state_bus.dst),
      .status           (status_bus.emit),
      .m_axis_awg_tvalid(m_axis_awg_tvalid),
      .m_axis_awg_tready(m_axis_awg_tready),
      .m_axis_awg_tdata (m_axis_awg_tdata),
      .m_axis_awg_tuser (m_axis_awg_tuser),
      .m_axis_awg_tlast (m_axis_awg_tlast)
  );

  jrb_demod u_demod (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc_valid(adc_valid),
      .adc_data (adc_data),
      .meas     (meas_bus.demod),
      .flush    (flush_bus.dst),
      .iq       (iq_bus.src),
      .wt       (wt_bus.demod),
      .status   (status_bus.demod)
  );

  jrb_disc u_disc (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .iq   (iq_bus.dst),
      .state(state_bus.src)
  );

  jrb_stats u_stats (
      .clk   (clk),
      .rst_n (rst_n),
      .state (state_bus.dst),
      .jobend(jobend_bus.dst),
      .rec   (rec_bus.src),
      .res   (res_bus.stats),
      .status(status_bus.stats)
  );

endmodule
