-f rtl/jrb_top.f
rtl/chk/jrb_cliff1_chk.sv
rtl/chk/jrb_cliff2_chk.sv
rtl/chk/jrb_ctrl_chk.sv
rtl/chk/jrb_demod_chk.sv
rtl/chk/jrb_disc_chk.sv
rtl/chk/jrb_emit_chk.sv
rtl/chk/jrb_host_chk.sv
rtl/chk/jrb_rand_chk.sv
rtl/chk/jrb_stats_chk.sv
+incdir+dv/top
-f dv/model/model.f
dv/top/jrb_tb_pkg.sv
dv/plant/jrb_plant.sv
dv/top/jrb_tb_axil.sv
dv/top/jrb_tb_res_mon.sv
dv/top/jrb_tb_awg_mon.sv
dv/top/jrb_tb_sb.sv
dv/top/jrb_tb_ident.sv
dv/top/jrb_tb_cover.sv
dv/top/tb.sv
dv/plant/jrb_plant.c
dv/top/jrb_tb_regs.c
