[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_emit_opq.sv emit_opq_formal.sv
prep -top emit_opq_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_emit_opq.sv
dv/formal/emit_opq/emit_opq_formal.sv
