// Status counters and last readout, units to host port.
interface jrb_status_if;
  import jrb_pkg::*;

  logic [  31:0]            late_ops;
  logic [  31:0]            awg_stalls;
  logic [  31:0]            adc_missing;
  logic                     acc_saturated;  // pulse
  logic [  31:0]            missed_readouts;
  logic [NQ-1:0][ACC_W-1:0] last_i;
  logic [NQ-1:0][ACC_W-1:0] last_q;

  modport host(
      input late_ops,
      input awg_stalls,
      input adc_missing,
      input acc_saturated,
      input missed_readouts,
      input last_i,
      input last_q
  );
  modport emit(output late_ops, output awg_stalls);
  modport demod(output adc_missing, output acc_saturated, output last_i, output last_q);
  modport stats(output missed_readouts);
endinterface
