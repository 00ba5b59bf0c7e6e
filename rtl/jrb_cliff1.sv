// Single-qubit Clifford algebra for eight groups.
module jrb_cliff1
  import jrb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jrb_flush_if.dst flush,
          jrb_idx_if.dst   idx,
          jrb_cliff_if.src cliff
);

  for (genvar g = 0; g < NQ; g++) begin : g_group
    jrb_cliff1_group u_group (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (idx.valid[g]),
        .in_ready  (idx.ready[g]),
        .in_shot   (idx.data[g].shot_id),
        .in_idx    (idx.data[g].idx[C1_W-1:0]),
        .in_last   (idx.data[g].last),
        .in_ilv_en (idx.data[g].ilv_en),
        .in_ilv_idx(idx.data[g].ilv_idx[C1_W-1:0]),
        .flush     (flush.flush),
        .keep_valid(flush.keep_valid),
        .keep_id   (flush.keep_id),
        .out_valid (cliff.valid[g]),
        .out_data  (cliff.data[g]),
        .credit    (cliff.credit[g])
    );
  end

endmodule
