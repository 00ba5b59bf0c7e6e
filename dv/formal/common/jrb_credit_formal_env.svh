  // CLIFFORD BUFFER
  cliff_t buffer_data;
  logic   head_valid;
  cliff_t head;

  // The index plays no part in credits, so it is cut here to keep the algebra's index logic out.
  always_comb begin
    buffer_data = cliff_data;
    buffer_data.idx = '0;
  end

  jrb_emit_inbuf #(
      .DEPTH(DEPTH)
  ) u_inbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cliff_valid),
      .in_data   (buffer_data),
      .credit    (credit),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop),
      .flush     (flush),
      .keep      (lane_keep),
      .keep_id   (lane_keep_id)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // ENVIRONMENT
  // The expander pops only a present head and never in a flush cycle.
  always_comb begin
    if (rst_n && pop) assume (head_valid && !flush);
  end
