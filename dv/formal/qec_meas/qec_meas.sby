[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang jrb_qec_pkg.sv jrb_qec_flip_if.sv jrb_qec_ctl_if.sv jrb_qec_meas.sv qec_meas_formal.sv --top qec_meas_formal
prep -top qec_meas_formal

[files]
rtl/jrb_qec_pkg.sv
rtl/jrb_qec_flip_if.sv
rtl/jrb_qec_ctl_if.sv
rtl/jrb_qec_meas.sv
dv/formal/qec_meas/qec_meas_formal.sv
