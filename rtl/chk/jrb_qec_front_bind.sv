// Binds the checker of the front end.
bind jrb_qec_front jrb_qec_front_chk #(
    .D(D)
) u_front_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_syn_tvalid(s_axis_syn_tvalid),
    .s_axis_syn_tready(s_axis_syn_tready),
    .s_axis_syn_tdata (s_axis_syn_tdata),
    .s_axis_syn_tuser (s_axis_syn_tuser),
    .clear            (ctl.clear),
    .round_accepted   (ctl.round_accepted),
    .round_next       (ctl.round_next),
    .stream_open      (ctl.stream_open),
    .stream_close     (ctl.stream_close),
    .close_round      (ctl.close_round),
    .err_no_stream    (ctl.err_no_stream),
    .err_perfect      (ctl.err_perfect),
    .err_first        (ctl.err_first),
    .rec_valid        ({layer_z.valid, layer_x.valid}),
    .rec_ready        ({layer_z.ready, layer_x.ready}),
    .rec_round        ({layer_z.round, layer_x.round}),
    .rec_layer        ({layer_z.layer, layer_x.layer}),
    .rec_defects      ({layer_z.defects, layer_x.defects}),
    .rec_first        ({layer_z.first, layer_x.first}),
    .rec_perfect      ({layer_z.perfect, layer_x.perfect}),
    .rec_close_prev   ({layer_z.close_prev, layer_x.close_prev}),
    .rec_close        ({layer_z.close, layer_x.close})
);
