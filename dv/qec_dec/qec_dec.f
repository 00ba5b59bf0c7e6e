rtl/jrb_qec_pkg.sv
rtl/jrb_qec_layer_if.sv
rtl/jrb_qec_corr_if.sv
rtl/jrb_qec_graph_if.sv
rtl/jrb_qec_dec_stat_if.sv
rtl/jrb_qec_graph_edge.sv
rtl/jrb_qec_graph_vertex.sv
rtl/jrb_qec_graph.sv
rtl/jrb_qec_dec_ring.sv
rtl/jrb_qec_dec_corrq.sv
rtl/jrb_qec_dec.sv
rtl/chk/jrb_qec_dec_chk.sv
rtl/chk/jrb_qec_dec_bind.sv
dv/qec_dec/tb_qec_dec.sv
