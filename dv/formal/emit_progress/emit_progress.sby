[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang jrb_pkg.sv jrb_emit_timeline.sv emit_progress_formal.sv
prep -top emit_progress_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_emit_timeline.sv
dv/formal/common/jrb_timeline_formal_ports.svh
dv/formal/common/jrb_timeline_formal_env.svh
dv/formal/emit_progress/emit_progress_formal.sv
