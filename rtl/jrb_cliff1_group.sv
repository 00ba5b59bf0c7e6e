// Single-qubit running product and recovery of one group.
module jrb_cliff1_group
  import jrb_pkg::*;
  import jrb_cliff1_tables_pkg::*;
#(
    parameter int unsigned DEPTH = EMIT_IN_DEPTH  // credits, one per emitter buffer entry
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic   [SHOTID_W-1:0] in_shot,
    input  logic   [    C1_W-1:0] in_idx,
    input  logic                  in_last,
    input  logic                  in_ilv_en,
    input  logic   [    C1_W-1:0] in_ilv_idx,
    input  logic                  flush,
    input  logic                  keep_valid,
    input  logic   [SHOTID_W-1:0] keep_id,
    output logic                  out_valid,
    output cliff_t                out_data,
    input  logic                  credit
);

  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned CODES = 2 ** C1_W;

  typedef logic [CODES-1:0][CODES-1:0][C1_W-1:0] mul_table_t;
  typedef logic [CODES-1:0][C1_W-1:0] inv_table_t;

  // Pad the tables to every 5-bit code so that no lookup reads past their end.
  function automatic mul_table_t pad_mul();
    mul_table_t table_out;
    for (int a = 0; a < CODES; a++) begin
      for (int b = 0; b < CODES; b++) begin
        table_out[a][b] = a < NC1 && b < NC1 ? C1_MUL[a][b] : '0;
      end
    end
    return table_out;
  endfunction

  function automatic inv_table_t pad_inv();
    inv_table_t table_out;
    for (int a = 0; a < CODES; a++) table_out[a] = a < NC1 ? C1_INV[a] : '0;
    return table_out;
  endfunction

  localparam mul_table_t MUL = pad_mul();
  localparam inv_table_t INV = pad_inv();

  // ISSUE
  logic [CREDIT_W-1:0] credits;
  logic [  CREDIT_W:0] credits_avail;
  logic [         1:0] refund;
  logic                can_issue;
  logic                issue_cliff;
  logic                issue_rec;
  logic                rec_due;  // the recovery of a finished sequence waits for its credit
  logic [SHOTID_W-1:0] rec_shot;

  // FEED-FORWARD STAGE
  logic                s1_valid;
  logic                s1_rec;
  logic [SHOTID_W-1:0] s1_shot;
  logic [    C1_W-1:0] s1_cliff;
  logic                s1_ilv;
  logic [    C1_W-1:0] s1_ilv_idx;
  logic                s1_drop;

  // PRODUCT STAGE
  logic                s2_valid;
  logic                s2_rec;
  logic [SHOTID_W-1:0] s2_shot;
  logic [    C1_W-1:0] s2_cliff;
  logic [    C1_W-1:0] s2_folded;
  logic                s2_ilv;
  logic                s2_drop;
  logic                s2_go;

  // RUNNING PRODUCT
  logic [    C1_W-1:0] product;
  logic [SHOTID_W-1:0] product_shot;

  // OUTPUT REGISTER
  logic                out_loaded;

  // CREDITS
  assign credits_avail = {1'b0, credits} + (CREDIT_W + 1)'(credit);
  assign can_issue = credits_avail != '0 && !flush;
  assign in_ready = rst_n && can_issue && !rec_due;
  assign issue_cliff = in_valid && in_ready;
  assign issue_rec = can_issue && rec_due;

  assign s1_drop = flush && !shot_kept(keep_valid, keep_id, s1_shot);
  assign s2_drop = flush && !shot_kept(keep_valid, keep_id, s2_shot);
  assign refund = 2'(s1_valid && s1_drop) + 2'(s2_valid && s2_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(DEPTH);
    end else begin
      credits <= CREDIT_W'(credits_avail - (CREDIT_W + 1)'(issue_cliff || issue_rec)
                           + (CREDIT_W + 1)'(refund));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_due <= 1'b0;
    end else if (issue_cliff && in_last) begin
      rec_due <= 1'b1;
    end else if (issue_rec || (flush && !shot_kept(keep_valid, keep_id, rec_shot))) begin
      rec_due <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_cliff) rec_shot <= in_shot;
  end

  // STAGE 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue_cliff || issue_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_cliff || issue_rec) begin
      s1_rec     <= issue_rec;
      s1_shot    <= issue_rec ? rec_shot : in_shot;
      s1_cliff   <= in_idx;
      s1_ilv     <= in_ilv_en;
      s1_ilv_idx <= in_ilv_idx;
    end
  end

  // STAGE 2: F = G C
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !s1_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_rec    <= s1_rec;
      s2_shot   <= s1_shot;
      s2_cliff  <= s1_cliff;
      s2_folded <= s1_ilv ? MUL[s1_ilv_idx][s1_cliff] : s1_cliff;
      s2_ilv    <= s1_ilv;
    end
  end

  // STAGE 3: R = F R, the only loop
  assign s2_go = s2_valid && !s2_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product <= '0;
    end else if (s2_go) begin
      product <= s2_rec ? '0 : MUL[s2_folded][product];
    end else if (flush && !shot_kept(keep_valid, keep_id, product_shot)) begin
      product <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_go) product_shot <= s2_shot;
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_loaded <= 1'b0;
    end else begin
      out_loaded <= s2_go;
    end
  end

  assign out_valid = rst_n && out_loaded;

  always_ff @(posedge clk) begin
    if (s2_go) begin
      out_data.shot_id <= s2_shot;
      out_data.idx     <= CIDX_W'(s2_rec ? INV[product] : s2_cliff);
      out_data.ilv     <= s2_ilv && !s2_rec;
      out_data.last    <= s2_rec;
    end
  end

endmodule
