[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang jrb_pkg.sv jrb_emit_timeline.sv emit_cz_formal.sv
prep -top emit_cz_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_emit_timeline.sv
dv/formal/common/jrb_timeline_formal_ports.svh
dv/formal/common/jrb_timeline_formal_env.svh
dv/formal/emit_cz/emit_cz_formal.sv
