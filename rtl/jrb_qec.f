rtl/jrb_qec_pkg.sv
rtl/jrb_qec_layer_if.sv
rtl/jrb_qec_corr_if.sv
rtl/jrb_qec_graph_if.sv
rtl/jrb_qec_flip_if.sv
rtl/jrb_qec_ctl_if.sv
rtl/jrb_qec_dec_stat_if.sv
rtl/jrb_qec_host_count.sv
rtl/jrb_qec_host.sv
rtl/jrb_qec_front.sv
rtl/jrb_qec_graph_edge.sv
rtl/jrb_qec_graph_vertex.sv
rtl/jrb_qec_graph.sv
rtl/jrb_qec_dec_ring.sv
rtl/jrb_qec_dec_corrq.sv
rtl/jrb_qec_dec.sv
rtl/jrb_qec_frame_opq.sv
rtl/jrb_qec_frame.sv
rtl/jrb_qec_meas.sv
rtl/jrb_qec.sv
