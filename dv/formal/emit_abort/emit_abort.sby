[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_cliff1_tables_pkg.sv jrb_cliff2_tables_pkg.sv jrb_shot_if.sv jrb_cliff_if.sv jrb_flush_if.sv jrb_res_if.sv jrb_meas_if.sv jrb_state_if.sv jrb_status_if.sv jrb_emit_inbuf.sv jrb_emit_fold.sv jrb_emit_expand.sv jrb_emit_pair_lane.sv jrb_emit_pair.sv jrb_emit_opq.sv jrb_emit_holdoff.sv jrb_emit_timeline.sv jrb_emit.sv emit_abort_formal.sv
prep -top emit_abort_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_cliff1_tables_pkg.sv
rtl/jrb_cliff2_tables_pkg.sv
rtl/jrb_shot_if.sv
rtl/jrb_cliff_if.sv
rtl/jrb_flush_if.sv
rtl/jrb_res_if.sv
rtl/jrb_meas_if.sv
rtl/jrb_state_if.sv
rtl/jrb_status_if.sv
rtl/jrb_emit_inbuf.sv
rtl/jrb_emit_fold.sv
rtl/jrb_emit_expand.sv
rtl/jrb_emit_pair_lane.sv
rtl/jrb_emit_pair.sv
rtl/jrb_emit_opq.sv
rtl/jrb_emit_holdoff.sv
rtl/jrb_emit_timeline.sv
rtl/jrb_emit.sv
dv/formal/common/jrb_emit_formal_ports.svh
dv/formal/common/jrb_emit_formal_env.svh
dv/formal/emit_abort/emit_abort_formal.sv
