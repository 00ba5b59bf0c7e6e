rtl/jrb_pkg.sv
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
dv/gatelevel/fakeram_256x128.v
