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
