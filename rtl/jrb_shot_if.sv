// Shot descriptors, sequencer to emitter, with start reports back.
interface jrb_shot_if;
  import jrb_pkg::*;

  logic                 valid;
  logic                 ready;
  shot_t                shot;
  logic                 started;  // pulse: first beat of a shot presented
  logic  [SHOTID_W-1:0] started_id;
  logic                 idle;  // no shot, readout or reset beat pending

  modport src(output valid, output shot, input ready, input started, input started_id, input idle);
  modport dst(
      input valid,
      input shot,
      output ready,
      output started,
      output started_id,
      output idle
  );
endinterface
