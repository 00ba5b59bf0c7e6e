[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang jrb_qec_pkg.sv jrb_qec_dec_corrq.sv qec_corrq_formal.sv --top qec_corrq_formal
prep -top qec_corrq_formal

[files]
rtl/jrb_qec_pkg.sv
rtl/jrb_qec_dec_corrq.sv
dv/formal/qec_corrq/qec_corrq_formal.sv
