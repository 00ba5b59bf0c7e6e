// Configuration, clear, events and levels between the register unit and the datapath.
interface jrb_qec_ctl_if;
  import jrb_qec_pkg::*;

  // host to units
  logic                     clear;  // pulse: the clear cycle
  logic [        NTYPE-1:0] random_first;  // first round of the type is random

  // front end
  logic                     round_accepted;  // pulse: a syndrome beat was accepted
  logic [      ROUND_W-1:0] round_next;  // round number of the next beat
  logic                     stream_open;
  logic                     stream_close;  // pulse: a stream ended, by FINAL or by FIRST inside it
  logic [      ROUND_W-1:0] close_round;  // its closing round plus one, valid with stream_close
  logic [        NTYPE-1:0] stall;  // beat waiting while the type's ring is full
  logic [DEFECTS_ADD_W-1:0] defects_add_x;  // detection events in a layer written now
  logic [DEFECTS_ADD_W-1:0] defects_add_z;
  logic                     err_no_stream;
  logic                     err_perfect;
  logic                     err_first;

  // frame unit
  logic                     err_bad_op;
  logic                     err_late;
  logic                     err_stamp;
  logic [      LEVEL_W-1:0] opq_level;
  logic [           NQ-1:0] frame_x;
  logic [           NQ-1:0] frame_z;

  // pairing unit
  logic                     err_unpaired;
  logic                     discard;  // pulse: an outcome dropped by the discard counter
  logic [      LEVEL_W-1:0] flipq_level;
  logic [      LEVEL_W-1:0] outq_level;

  modport host(
      output clear,
      output random_first,
      input round_accepted,
      input round_next,
      input stream_open,
      input stream_close,
      input close_round,
      input stall,
      input defects_add_x,
      input defects_add_z,
      input err_no_stream,
      input err_perfect,
      input err_first,
      input err_bad_op,
      input err_late,
      input err_stamp,
      input opq_level,
      input frame_x,
      input frame_z,
      input err_unpaired,
      input discard,
      input flipq_level,
      input outq_level
  );
  modport front(
      input clear,
      input random_first,
      output round_accepted,
      output round_next,
      output stream_open,
      output stream_close,
      output close_round,
      output stall,
      output defects_add_x,
      output defects_add_z,
      output err_no_stream,
      output err_perfect,
      output err_first
  );
  modport frame(
      input clear,
      input round_next,
      output err_bad_op,
      output err_late,
      output err_stamp,
      output opq_level,
      output frame_x,
      output frame_z
  );
  modport meas(
      input clear,
      output err_unpaired,
      output discard,
      output flipq_level,
      output outq_level
  );
endinterface
