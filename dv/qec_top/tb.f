-f rtl/jrb_qec.f
-f dv/qec_model/qec_model.f
+incdir+dv/qec_top
dv/qec_top/jrb_qec_tb_pkg.sv
dv/qec_top/jrb_qec_tb_axil.sv
dv/qec_top/jrb_qec_tb_source.sv
dv/qec_top/jrb_qec_tb_sink.sv
dv/qec_top/jrb_qec_tb_axis_chk.sv
dv/qec_top/jrb_qec_tb_sb.sv
dv/qec_top/jrb_qec_tb_cover.sv
dv/qec_top/tb_qec.sv
