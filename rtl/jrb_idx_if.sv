// Accepted Clifford indices, randomizer to the algebra, one lane a group.
interface jrb_idx_if;
  import jrb_pkg::*;

  typedef struct packed {
    logic [SHOTID_W-1:0] shot_id;
    mode_e               mode;
    logic [CIDX_W-1:0]   idx;
    logic                last;     // final random Clifford of the shot
    logic                ilv_en;
    logic [CIDX_W-1:0]   ilv_idx;
  } ridx_t;

  logic  [NQ-1:0] valid;
  logic  [NQ-1:0] ready;
  ridx_t [NQ-1:0] data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
endinterface
