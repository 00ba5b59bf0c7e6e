[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang jrb_qec_pkg.sv jrb_qec_frame_opq.sv qec_opq_formal.sv --top qec_opq_formal
prep -top qec_opq_formal
memory_map -rom-only

[files]
rtl/jrb_qec_pkg.sv
rtl/jrb_qec_frame_opq.sv
dv/formal/qec_opq/qec_opq_formal.sv
