QEC_GRAPH_ARGS := rtl/jrb_qec_pkg.sv rtl/jrb_qec_graph_if.sv rtl/jrb_qec_graph_edge.sv \
  rtl/jrb_qec_graph_vertex.sv rtl/jrb_qec_graph.sv rtl/chk/jrb_qec_graph_chk.sv rtl/chk/jrb_qec_graph_bind.sv \
  -f dv/qec_model/qec_model.f dv/qec_graph/tb_qec_graph.sv

QEC_GRAPH_TESTS := qec_graph_d3 qec_graph_d5 qec_graph_d7 qec_graph_worst

TESTS += $(QEC_GRAPH_TESTS)
$(foreach t,$(QEC_GRAPH_TESTS),$(eval $(t)_TOP := tb_qec_graph))
$(foreach t,$(QEC_GRAPH_TESTS),$(eval $(t)_DUT := jrb_qec_graph))
qec_graph_d3_SEED := 31
qec_graph_d5_SEED := 51
qec_graph_d7_SEED := 71
qec_graph_worst_SEED := 55
qec_graph_d3_ARGS = $(QEC_GRAPH_ARGS) -G D=3 +TEST=random
qec_graph_d5_ARGS = $(QEC_GRAPH_ARGS) -G D=5 +TEST=random
qec_graph_d7_ARGS = $(QEC_GRAPH_ARGS) -G D=7 +TEST=random
qec_graph_worst_ARGS = $(QEC_GRAPH_ARGS) -G D=5 +TEST=worst
