[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_cliff1_tables_pkg.sv jrb_cliff1_group.sv jrb_emit_inbuf.sv cliff1_credit_formal.sv
prep -top cliff1_credit_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_cliff1_tables_pkg.sv
rtl/jrb_cliff1_group.sv
rtl/jrb_emit_inbuf.sv
dv/formal/common/jrb_credit_formal_ports.svh
dv/formal/common/jrb_credit_formal_env.svh
dv/formal/cliff1_credit/cliff1_credit_formal.sv
