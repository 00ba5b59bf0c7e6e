// Host port: AXI4-Lite registers, job queue, weight window and result stream.
module jrb_host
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

    jrb_job_if.host    job,
    jrb_res_if.host    res,
    jrb_rec_if.dst     rec,
    jrb_wt_if.host     wt,
    jrb_status_if.host status
);

  logic                        wr_valid;
  logic [         AXIL_AW-3:0] wr_addr;
  logic [         AXIL_DW-1:0] wr_data;
  logic [       AXIL_DW/8-1:0] wr_strb;
  logic                        wr_done;
  logic                        wr_error;
  logic                        rd_valid;
  logic [         AXIL_AW-3:0] rd_addr;
  logic                        rd_done;
  logic [         AXIL_DW-1:0] rd_data;
  logic                        rd_error;
  job_t                        staged;
  logic                        desc_ok;
  logic [$clog2(JOBQ_DEPTH):0] queue_count;
  logic                        push;
  logic                        abort;
  logic                        wt_start;
  logic                        wt_write;
  logic [         AXIL_AW-3:0] wt_addr;
  logic                        wt_active;
  logic                        wt_done;
  logic [         AXIL_DW-1:0] wt_rdata;
  logic [                 5:0] unused_prot;

  assign unused_prot = {s_axil_awprot, s_axil_arprot};

  jrb_host_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  jrb_host_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (wr_valid),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_done        (wr_done),
      .wr_error       (wr_error),
      .rd_valid       (rd_valid),
      .rd_addr        (rd_addr),
      .rd_done        (rd_done),
      .rd_data        (rd_data),
      .rd_error       (rd_error),
      .staged         (staged),
      .desc_ok        (desc_ok),
      .queue_count    (queue_count),
      .engine_busy    (job.busy),
      .engine_aborting(job.aborting),
      .retire         (rec.retire),
      .retire_aborted (rec.retire_aborted),
      .push           (push),
      .abort          (abort),
      .wt_start       (wt_start),
      .wt_write       (wt_write),
      .wt_addr        (wt_addr),
      .wt_active      (wt_active),
      .wt_done        (wt_done),
      .wt_rdata       (wt_rdata),
      .status         (status),
      .cfg            (cfg),
      .irq            (irq)
  );

  jrb_host_desc u_desc (
      .clk    (clk),
      .rst_n  (rst_n),
      .staged (staged),
      .desc_ok(desc_ok)
  );

  jrb_host_jobq u_jobq (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .push_job(staged),
      .abort   (abort),
      .retire  (rec.retire),
      .count   (queue_count),
      .job     (job)
  );

  jrb_host_wt u_wt (
      .clk   (clk),
      .rst_n (rst_n),
      .start (wt_start),
      .write (wt_write),
      .addr  (wt_addr),
      .wdata (wr_data),
      .wstrb (wr_strb),
      .active(wt_active),
      .done  (wt_done),
      .rdata (wt_rdata),
      .wt    (wt)
  );

  jrb_host_resq u_resq (
      .clk              (clk),
      .rst_n            (rst_n),
      .res              (res),
      .rec              (rec),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .m_axis_res_tlast (m_axis_res_tlast)
  );

endmodule
