// Two-stage check of the staged job descriptor, ready before a PUSH can execute.
module jrb_host_desc
  import jrb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  job_t staged,
    output logic desc_ok
);

  localparam int unsigned NPAIRS = NQ * (NQ - 1) / 2;

  // bit of qubit pair (i, j), i < j, in the compare vector
  function automatic int pair_index(int i, int j);
    return i * (2 * NQ - i - 1) / 2 + j - i - 1;
  endfunction

  logic unused_fields;

  assign unused_fields = ^{staged.job_id, staged.reset_en, staged.seed};

  // STAGE 1: FIELD COMPARES
  logic                pair_mode;
  logic                rb_mode;
  logic [      NQ-1:0] mask_q;
  logic                nlen_bad;
  logic [  LENIDX_W:0] nlen_q;
  logic [NLEN_MAX-1:0] len_bad;
  logic                nseq_bad;
  logic                shots_bad;
  logic                ilv_bad;
  logic [  NPAIRS-1:0] same_qubit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_mode  <= 1'b0;
      rb_mode    <= 1'b0;
      mask_q     <= '0;
      nlen_bad   <= 1'b0;
      nlen_q     <= '0;
      len_bad    <= '0;
      nseq_bad   <= 1'b0;
      shots_bad  <= 1'b0;
      ilv_bad    <= 1'b0;
      same_qubit <= '0;
    end else begin
      pair_mode <= staged.mode == MODE_RB2 || staged.mode == MODE_ASSIGN2;
      rb_mode   <= staged.mode == MODE_RB1 || staged.mode == MODE_RB2;
      mask_q    <= staged.mask;
      nlen_bad  <= staged.nlen == '0 || staged.nlen > (LENIDX_W + 1)'(NLEN_MAX);
      nlen_q    <= staged.nlen;
      for (int i = 0; i < NLEN_MAX; i++) begin
        len_bad[i] <= staged.len[i] == '0 || staged.len[i] > LEN_W'(LEN_MAX);
      end
      nseq_bad  <= staged.nseq == '0 || staged.nseq > NSEQ_W'(256);
      shots_bad <= staged.shots == '0;
      ilv_bad   <= staged.ilv_en && ((staged.mode == MODE_RB1 && staged.ilv_idx >= CIDX_W'(NC1))
          || (staged.mode == MODE_RB2 && staged.ilv_idx >= CIDX_W'(NC2)));
      for (int i = 0; i < NQ; i++) begin
        for (int j = i + 1; j < NQ; j++) begin
          same_qubit[pair_index(i, j)] <= staged.qmap[i] == staged.qmap[j];
        end
      end
    end
  end

  // STAGE 2: COMBINE
  logic [      NQ-1:0] qubit_used;
  logic [NLEN_MAX-1:0] len_used;
  logic                duplicate;
  logic                lengths_bad;
  logic                pair_mask_bad;

  always_comb begin
    for (int i = 0; i < NQ; i++) begin
      qubit_used[i] = pair_mode ? mask_q[i/2] : mask_q[i];
    end

    duplicate = 1'b0;
    for (int i = 0; i < NQ; i++) begin
      for (int j = i + 1; j < NQ; j++) begin
        if (qubit_used[i] && qubit_used[j] && same_qubit[pair_index(i, j)]) duplicate = 1'b1;
      end
    end

    for (int i = 0; i < NLEN_MAX; i++) begin
      len_used[i] = (LENIDX_W + 1)'(i) < nlen_q;
    end
    lengths_bad   = rb_mode && (nlen_bad || |(len_used & len_bad));
    pair_mask_bad = pair_mode && |mask_q[NQ-1:NPAIR];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_ok <= 1'b0;
    end else begin
      desc_ok <= !(mask_q == '0 || pair_mask_bad || lengths_bad || nseq_bad ||
                   shots_bad || ilv_bad || duplicate);
    end
  end

endmodule
