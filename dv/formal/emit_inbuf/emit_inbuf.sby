[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_emit_inbuf.sv emit_inbuf_formal.sv
prep -top emit_inbuf_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_emit_inbuf.sv
dv/formal/emit_inbuf/emit_inbuf_formal.sv
