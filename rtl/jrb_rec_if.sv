// Result record beats and job retirement, statistics to host port.
interface jrb_rec_if;
  import jrb_pkg::*;

  logic               valid;
  logic               ready;
  logic [AXIS_DW-1:0] data;
  logic               last;
  logic               reserved;  // beat spends a reservation
  logic               retire;  // pulse: oldest job's end record written
  logic               retire_aborted;  // with retire: the job ended aborted

  modport src(
      output valid,
      output data,
      output last,
      output reserved,
      input ready,
      output retire,
      output retire_aborted
  );
  modport dst(
      input valid,
      input data,
      input last,
      input reserved,
      output ready,
      input retire,
      input retire_aborted
  );
endinterface
