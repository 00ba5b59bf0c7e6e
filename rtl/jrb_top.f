rtl/jrb_pkg.sv
rtl/jrb_cliff1_tables_pkg.sv
rtl/jrb_cliff2_tables_pkg.sv
rtl/jrb_cliff2_pkg.sv
rtl/jrb_job_if.sv
rtl/jrb_rcmd_if.sv
rtl/jrb_flush_if.sv
rtl/jrb_idx_if.sv
rtl/jrb_cliff_if.sv
rtl/jrb_shot_if.sv
rtl/jrb_res_if.sv
rtl/jrb_rec_if.sv
rtl/jrb_jobend_if.sv
rtl/jrb_meas_if.sv
rtl/jrb_iq_if.sv
rtl/jrb_state_if.sv
rtl/jrb_wt_if.sv
rtl/jrb_status_if.sv
rtl/jrb_ram_sp.sv
rtl/jrb_host_axil.sv
rtl/jrb_host_regs.sv
rtl/jrb_host_desc.sv
rtl/jrb_host_jobq.sv
rtl/jrb_host_wt.sv
rtl/jrb_host_resq.sv
rtl/jrb_host.sv
rtl/jrb_ctrl.sv
rtl/jrb_rand_seed.sv
rtl/jrb_rand_fifo.sv
rtl/jrb_rand_lane.sv
rtl/jrb_rand.sv
rtl/jrb_cliff1_group.sv
rtl/jrb_cliff1.sv
rtl/jrb_cliff2_to_tab.sv
rtl/jrb_cliff2_to_idx.sv
rtl/jrb_cliff2_mul.sv
rtl/jrb_cliff2_inv.sv
rtl/jrb_cliff2_lane.sv
rtl/jrb_cliff2.sv
rtl/jrb_emit_inbuf.sv
rtl/jrb_emit_fold.sv
rtl/jrb_emit_expand.sv
rtl/jrb_emit_pair_lane.sv
rtl/jrb_emit_pair.sv
rtl/jrb_emit_opq.sv
rtl/jrb_emit_holdoff.sv
rtl/jrb_emit_timeline.sv
rtl/jrb_emit.sv
rtl/jrb_demod_phasor.sv
rtl/jrb_demod_mix.sv
rtl/jrb_demod_lanesum.sv
rtl/jrb_demod_prefetch.sv
rtl/jrb_demod_acc.sv
rtl/jrb_demod_window.sv
rtl/jrb_demod.sv
rtl/jrb_disc.sv
rtl/jrb_stats.sv
rtl/jrb_top.sv
