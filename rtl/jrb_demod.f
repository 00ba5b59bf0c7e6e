rtl/jrb_pkg.sv
rtl/jrb_meas_if.sv
rtl/jrb_flush_if.sv
rtl/jrb_iq_if.sv
rtl/jrb_wt_if.sv
rtl/jrb_status_if.sv
rtl/jrb_ram_sp.sv
rtl/jrb_demod_phasor.sv
rtl/jrb_demod_mix.sv
rtl/jrb_demod_lanesum.sv
rtl/jrb_demod_acc.sv
rtl/jrb_demod_prefetch.sv
rtl/jrb_demod_window.sv
rtl/jrb_demod.sv
