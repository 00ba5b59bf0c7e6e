// Host unit with its interface ports brought out flat for layout.
module jrb_host_pnr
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

    output logic irq,
    output cfg_t cfg,

    // JOB
    output logic              job_valid,
    output job_t              job_job,
    output logic [SLOT_W-1:0] job_slot,
    output logic [       2:0] job_queued,
    input  logic              job_fetch,
    output logic              job_abort,
    output logic              job_retire,
    input  logic              job_busy,
    input  logic              job_aborting,

    // RESERVATIONS
    input  logic       res_req,
    input  logic [6:0] res_req_beats,
    output logic       res_grant,
    input  logic       res_release_valid,
    input  logic [6:0] res_release_beats,

    // RECORDS
    input  logic               rec_valid,
    input  logic [AXIS_DW-1:0] rec_data,
    input  logic               rec_last,
    input  logic               rec_reserved,
    output logic               rec_ready,
    input  logic               rec_retire,
    input  logic               rec_retire_aborted,

    // WEIGHTS
    output logic              wt_req,
    output logic              wt_we,
    output logic [    QW-1:0] wt_qubit,
    output logic [       7:0] wt_row,
    output logic [WROW_W-1:0] wt_wdata,
    input  logic              wt_rvalid,
    input  logic [WROW_W-1:0] wt_rdata,

    // STATUS
    input logic [  31:0]            status_late_ops,
    input logic [  31:0]            status_awg_stalls,
    input logic [  31:0]            status_adc_missing,
    input logic                     status_acc_saturated,
    input logic [  31:0]            status_missed_readouts,
    input logic [NQ-1:0][ACC_W-1:0] status_last_i,
    input logic [NQ-1:0][ACC_W-1:0] status_last_q
);

  jrb_job_if job_bus ();
  jrb_res_if res_bus ();
  jrb_rec_if rec_bus ();
  jrb_wt_if wt_bus ();
  jrb_status_if status_bus ();

  // JOB
  assign job_valid = job_bus.valid;
  assign job_job = job_bus.job;
  assign job_slot = job_bus.slot;
  assign job_queued = job_bus.queued;
  assign job_bus.fetch = job_fetch;
  assign job_abort = job_bus.abort;
  assign job_retire = job_bus.retire;
  assign job_bus.busy = job_busy;
  assign job_bus.aborting = job_aborting;

  // RESERVATIONS
  assign res_bus.req = res_req;
  assign res_bus.req_beats = res_req_beats;
  assign res_grant = res_bus.grant;
  assign res_bus.release_valid = res_release_valid;
  assign res_bus.release_beats = res_release_beats;

  // RECORDS
  assign rec_bus.valid = rec_valid;
  assign rec_bus.data = rec_data;
  assign rec_bus.last = rec_last;
  assign rec_bus.reserved = rec_reserved;
  assign rec_ready = rec_bus.ready;
  assign rec_bus.retire = rec_retire;
  assign rec_bus.retire_aborted = rec_retire_aborted;

  // WEIGHTS
  assign wt_req = wt_bus.req;
  assign wt_we = wt_bus.we;
  assign wt_qubit = wt_bus.qubit;
  assign wt_row = wt_bus.row;
  assign wt_wdata = wt_bus.wdata;
  assign wt_bus.rvalid = wt_rvalid;
  assign wt_bus.rdata = wt_rdata;

  // STATUS
  assign status_bus.late_ops = status_late_ops;
  assign status_bus.awg_stalls = status_awg_stalls;
  assign status_bus.adc_missing = status_adc_missing;
  assign status_bus.acc_saturated = status_acc_saturated;
  assign status_bus.missed_readouts = status_missed_readouts;
  assign status_bus.last_i = status_last_i;
  assign status_bus.last_q = status_last_q;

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

endmodule
