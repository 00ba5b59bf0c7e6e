[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang jrb_qec_pkg.sv jrb_qec_corr_if.sv jrb_qec_flip_if.sv jrb_qec_ctl_if.sv jrb_qec_frame_opq.sv jrb_qec_frame.sv qec_frame_formal.sv --top qec_frame_formal
prep -top qec_frame_formal
memory_map -rom-only

[files]
rtl/jrb_qec_pkg.sv
rtl/jrb_qec_corr_if.sv
rtl/jrb_qec_flip_if.sv
rtl/jrb_qec_ctl_if.sv
rtl/jrb_qec_frame_opq.sv
rtl/jrb_qec_frame.sv
dv/formal/qec_frame/qec_frame_formal.sv
