// Host access to the weight memories while the engine is idle.
interface jrb_wt_if;
  import jrb_pkg::*;

  logic              req;  // pulse
  logic              we;
  logic [    QW-1:0] qubit;
  logic [       7:0] row;
  logic [WROW_W-1:0] wdata;
  logic              rvalid;  // pulse, read data of a read request
  logic [WROW_W-1:0] rdata;

  modport host(
      output req,
      output we,
      output qubit,
      output row,
      output wdata,
      input rvalid,
      input rdata
  );
  modport demod(
      input req,
      input we,
      input qubit,
      input row,
      input wdata,
      output rvalid,
      output rdata
  );
endinterface
