// Binds the checker of the decoding graph.
bind jrb_qec_graph jrb_qec_graph_chk #(
    .D   (D),
    .TYPE(TYPE)
) u_graph_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .start        (graph.start),
    .rows         (graph.rows),
    .defects      (graph.defects),
    .down_edge    (graph.down_edge),
    .up_edge      (graph.up_edge),
    .busy         (graph.busy),
    .done         (graph.done),
    .corr         (graph.corr),
    .carry        (graph.carry),
    .load         (load_q),
    .vertex_key   (vertex_key),
    .vertex_parent(vertex_parent),
    .vertex_parity(vertex_parity),
    .vertex_active(vertex_active),
    .data_full    (data_full),
    .up_full      (up_full),
    .down_full    (down_full)
);
