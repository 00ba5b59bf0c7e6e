// Demodulator unit with its interface ports brought out flat for layout.
module jrb_demod_pnr
  import jrb_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input cfg_t                      cfg,
    input logic                      adc_valid,
    input logic [NLANE*SAMPLE_W-1:0] adc_data,

    // READOUT
    input  logic meas_meas,
    input  tag_t meas_tag,
    output logic meas_win_end,
    output logic meas_ready,

    // FLUSH
    input logic                flush_abort,
    input logic                flush_flush,
    input logic                flush_keep_valid,
    input logic [SHOTID_W-1:0] flush_keep_id,

    // INTEGRATED VALUES
    output logic                     iq_valid,
    output logic                     iq_invalid,
    output tag_t                     iq_tag,
    output logic [NQ-1:0][ACC_W-1:0] iq_i,
    output logic [NQ-1:0][ACC_W-1:0] iq_q,

    // WEIGHTS
    input  logic              wt_req,
    input  logic              wt_we,
    input  logic [    QW-1:0] wt_qubit,
    input  logic [       7:0] wt_row,
    input  logic [WROW_W-1:0] wt_wdata,
    output logic              wt_rvalid,
    output logic [WROW_W-1:0] wt_rdata,

    // STATUS
    output logic [  31:0]            status_adc_missing,
    output logic                     status_acc_saturated,
    output logic [NQ-1:0][ACC_W-1:0] status_last_i,
    output logic [NQ-1:0][ACC_W-1:0] status_last_q
);

  jrb_meas_if meas_bus ();
  jrb_flush_if flush_bus ();
  jrb_iq_if iq_bus ();
  jrb_wt_if wt_bus ();
  jrb_status_if status_bus ();

  // READOUT
  assign meas_bus.meas = meas_meas;
  assign meas_bus.tag = meas_tag;
  assign meas_win_end = meas_bus.win_end;
  assign meas_ready = meas_bus.ready;

  // FLUSH
  assign flush_bus.abort = flush_abort;
  assign flush_bus.flush = flush_flush;
  assign flush_bus.keep_valid = flush_keep_valid;
  assign flush_bus.keep_id = flush_keep_id;

  // INTEGRATED VALUES
  assign iq_valid = iq_bus.valid;
  assign iq_invalid = iq_bus.invalid;
  assign iq_tag = iq_bus.tag;
  assign iq_i = iq_bus.i;
  assign iq_q = iq_bus.q;

  // WEIGHTS
  assign wt_bus.req = wt_req;
  assign wt_bus.we = wt_we;
  assign wt_bus.qubit = wt_qubit;
  assign wt_bus.row = wt_row;
  assign wt_bus.wdata = wt_wdata;
  assign wt_rvalid = wt_bus.rvalid;
  assign wt_rdata = wt_bus.rdata;

  // STATUS
  assign status_adc_missing = status_bus.adc_missing;
  assign status_acc_saturated = status_bus.acc_saturated;
  assign status_last_i = status_bus.last_i;
  assign status_last_q = status_bus.last_q;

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

endmodule
