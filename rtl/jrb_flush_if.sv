// Abort and flush, sequencer to every unit that holds unstarted shots.
interface jrb_flush_if;
  import jrb_pkg::*;

  logic                abort;  // pulse: abort reached the sequencer, start no new shot
  logic                flush;  // pulse: drop every shot except the kept one
  logic                keep_valid;  // a started shot survives the flush
  logic [SHOTID_W-1:0] keep_id;

  modport src(output abort, output flush, output keep_valid, output keep_id);
  modport dst(input abort, input flush, input keep_valid, input keep_id);
endinterface
