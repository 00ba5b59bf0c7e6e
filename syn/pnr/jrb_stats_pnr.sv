// Statistics unit with its interface ports brought out flat for layout.
module jrb_stats_pnr
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STATES
    input logic          state_valid,
    input logic          state_invalid,
    input tag_t          state_tag,
    input logic [NQ-1:0] state_state,

    // JOB END
    input  logic    jobend_valid,
    input  jobend_t jobend_token,
    output logic    jobend_ready,

    // RECORDS
    output logic               rec_valid,
    output logic [AXIS_DW-1:0] rec_data,
    output logic               rec_last,
    output logic               rec_reserved,
    input  logic               rec_ready,
    output logic               rec_retire,
    output logic               rec_retire_aborted,

    // RESERVATIONS
    output logic       res_release_valid,
    output logic [6:0] res_release_beats,

    // STATUS
    output logic [31:0] status_missed_readouts
);

  jrb_state_if state_bus ();
  jrb_jobend_if jobend_bus ();
  jrb_rec_if rec_bus ();
  jrb_res_if res_bus ();
  jrb_status_if status_bus ();

  // STATES
  assign state_bus.valid = state_valid;
  assign state_bus.invalid = state_invalid;
  assign state_bus.tag = state_tag;
  assign state_bus.state = state_state;

  // JOB END
  assign jobend_bus.valid = jobend_valid;
  assign jobend_bus.token = jobend_token;
  assign jobend_ready = jobend_bus.ready;

  // RECORDS
  assign rec_valid = rec_bus.valid;
  assign rec_data = rec_bus.data;
  assign rec_last = rec_bus.last;
  assign rec_reserved = rec_bus.reserved;
  assign rec_bus.ready = rec_ready;
  assign rec_retire = rec_bus.retire;
  assign rec_retire_aborted = rec_bus.retire_aborted;

  // RESERVATIONS
  assign res_release_valid = res_bus.release_valid;
  assign res_release_beats = res_bus.release_beats;

  // STATUS
  assign status_missed_readouts = status_bus.missed_readouts;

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
