[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_cliff2_tables_pkg.sv jrb_cliff2_pkg.sv jrb_cliff2_to_tab.sv jrb_cliff2_to_idx.sv jrb_cliff2_mul.sv jrb_cliff2_inv.sv jrb_cliff2_lane.sv jrb_emit_inbuf.sv cliff2_credit_formal.sv
prep -top cliff2_credit_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_cliff2_tables_pkg.sv
rtl/jrb_cliff2_pkg.sv
rtl/jrb_cliff2_to_tab.sv
rtl/jrb_cliff2_to_idx.sv
rtl/jrb_cliff2_mul.sv
rtl/jrb_cliff2_inv.sv
rtl/jrb_cliff2_lane.sv
rtl/jrb_emit_inbuf.sv
dv/formal/common/jrb_credit_formal_ports.svh
dv/formal/common/jrb_credit_formal_env.svh
dv/formal/cliff2_credit/cliff2_credit_formal.sv
