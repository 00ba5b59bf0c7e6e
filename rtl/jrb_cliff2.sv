// Two-qubit Clifford algebra for the four pairs.
module jrb_cliff2
  import jrb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jrb_flush_if.dst flush,
          jrb_idx_if.dst   idx,
          jrb_cliff_if.src cliff
);

  for (genvar g = 0; g < NQ; g++) begin : g_lane
    if (g < NPAIR) begin : g_pair
      jrb_cliff2_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (idx.valid[g]),
          .in_ready  (idx.ready[g]),
          .in_shot   (idx.data[g].shot_id),
          .in_mode   (idx.data[g].mode),
          .in_idx    (idx.data[g].idx),
          .in_last   (idx.data[g].last),
          .in_ilv_en (idx.data[g].ilv_en),
          .in_ilv_idx(idx.data[g].ilv_idx),
          .flush     (flush.flush),
          .keep_valid(flush.keep_valid),
          .keep_id   (flush.keep_id),
          .out_valid (cliff.valid[g]),
          .out_data  (cliff.data[g]),
          .credit    (cliff.credit[g])
      );
    end else begin : g_idle
      logic unused_lane;

      assign idx.ready[g] = 1'b0;
      assign cliff.valid[g] = 1'b0;
      assign cliff.data[g] = '0;
      assign unused_lane = ^{idx.valid[g], idx.data[g], cliff.credit[g]};
    end
  end

endmodule
