// Emitter unit with its interface ports brought out flat for layout.
module jrb_emit_pnr
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // SHOTS
    input  logic                 shot_valid,
    input  shot_t                shot_shot,
    output logic                 shot_ready,
    output logic                 shot_started,
    output logic  [SHOTID_W-1:0] shot_started_id,
    output logic                 shot_idle,

    // SINGLE-QUBIT CLIFFORDS
    input  logic   [NQ-1:0] cliff_valid,
    input  cliff_t [NQ-1:0] cliff_data,
    output logic   [NQ-1:0] cliff_credit,

    // TWO-QUBIT CLIFFORDS
    input  logic   [NQ-1:0] cliff_pair_valid,
    input  cliff_t [NQ-1:0] cliff_pair_data,
    output logic   [NQ-1:0] cliff_pair_credit,

    // FLUSH
    input logic                flush_abort,
    input logic                flush_flush,
    input logic                flush_keep_valid,
    input logic [SHOTID_W-1:0] flush_keep_id,

    // RESERVATIONS
    output logic       res_req,
    output logic [6:0] res_req_beats,
    input  logic       res_grant,

    // READOUT
    output logic meas_meas,
    output tag_t meas_tag,
    input  logic meas_win_end,
    input  logic meas_ready,

    // STATES
    input logic          state_valid,
    input logic          state_invalid,
    input tag_t          state_tag,
    input logic [NQ-1:0] state_state,

    // STATUS
    output logic [31:0] status_late_ops,
    output logic [31:0] status_awg_stalls,

    // AWG
    output logic               m_axis_awg_tvalid,
    input  logic               m_axis_awg_tready,
    output logic [AXIS_DW-1:0] m_axis_awg_tdata,
    output logic               m_axis_awg_tuser,
    output logic               m_axis_awg_tlast
);

  jrb_shot_if shot_bus ();
  jrb_cliff_if cliff_bus ();
  jrb_cliff_if cliff_pair_bus ();
  jrb_flush_if flush_bus ();
  jrb_res_if res_bus ();
  jrb_meas_if meas_bus ();
  jrb_state_if state_bus ();
  jrb_status_if status_bus ();

  // SHOTS
  assign shot_bus.valid = shot_valid;
  assign shot_bus.shot = shot_shot;
  assign shot_ready = shot_bus.ready;
  assign shot_started = shot_bus.started;
  assign shot_started_id = shot_bus.started_id;
  assign shot_idle = shot_bus.idle;

  // CLIFFORDS
  assign cliff_bus.valid = cliff_valid;
  assign cliff_bus.data = cliff_data;
  assign cliff_credit = cliff_bus.credit;
  assign cliff_pair_bus.valid = cliff_pair_valid;
  assign cliff_pair_bus.data = cliff_pair_data;
  assign cliff_pair_credit = cliff_pair_bus.credit;

  // FLUSH
  assign flush_bus.abort = flush_abort;
  assign flush_bus.flush = flush_flush;
  assign flush_bus.keep_valid = flush_keep_valid;
  assign flush_bus.keep_id = flush_keep_id;

  // RESERVATIONS
  assign res_req = res_bus.req;
  assign res_req_beats = res_bus.req_beats;
  assign res_bus.grant = res_grant;

  // READOUT
  assign meas_meas = meas_bus.meas;
  assign meas_tag = meas_bus.tag;
  assign meas_bus.win_end = meas_win_end;
  assign meas_bus.ready = meas_ready;

  // STATES
  assign state_bus.valid = state_valid;
  assign state_bus.invalid = state_invalid;
  assign state_bus.tag = state_tag;
  assign state_bus.state = state_state;

  // STATUS
  assign status_late_ops = status_bus.late_ops;
  assign status_awg_stalls = status_bus.awg_stalls;

  jrb_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .shot             (shot_bus.dst),
      .cliff            (cliff_bus.dst),
      .cliff_pair       (cliff_pair_bus.dst),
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

endmodule
