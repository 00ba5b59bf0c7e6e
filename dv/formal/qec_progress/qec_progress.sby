[options]
mode bmc
depth 49

[engines]
smtbmc yices

[script]
read_slang jrb_qec_pkg.sv jrb_qec_graph_if.sv jrb_qec_graph_edge.sv jrb_qec_graph_vertex.sv jrb_qec_graph.sv qec_progress_formal.sv --top qec_progress_formal -G TYPE=1 -G ROWS=3
prep -top qec_progress_formal
memory_map -rom-only

[files]
rtl/jrb_qec_pkg.sv
rtl/jrb_qec_graph_if.sv
rtl/jrb_qec_graph_edge.sv
rtl/jrb_qec_graph_vertex.sv
rtl/jrb_qec_graph.sv
dv/formal/qec_progress/qec_progress_formal.sv
