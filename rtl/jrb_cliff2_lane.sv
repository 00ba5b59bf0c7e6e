// Two-qubit running product and recovery of one pair.
module jrb_cliff2_lane
  import jrb_pkg::*;
  import jrb_cliff2_pkg::*;
#(
    parameter int unsigned DEPTH = EMIT_IN_DEPTH  // credits, one per emitter buffer entry
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic   [SHOTID_W-1:0] in_shot,
    input  mode_e                 in_mode,
    input  logic   [    C2_W-1:0] in_idx,
    input  logic                  in_last,
    input  logic                  in_ilv_en,
    input  logic   [    C2_W-1:0] in_ilv_idx,
    input  logic                  flush,
    input  logic                  keep_valid,
    input  logic   [SHOTID_W-1:0] keep_id,
    output logic                  out_valid,
    output cliff_t                out_data,
    input  logic                  credit
);

  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned FRONT = TO_TAB_LATENCY + MUL_LATENCY + 1;  // stages ahead of the loop
  localparam int unsigned HEAD = FRONT - 1;
  localparam int unsigned FOLD = TO_TAB_LATENCY - 1;  // stage that feeds the fold

  typedef struct packed {
    logic                rec;   // recovery token, no Clifford
    logic [SHOTID_W-1:0] shot;
    logic [C2_W-1:0]     idx;
    logic                ilv;
  } item_t;

  // ISSUE
  logic                 issue_cliff;
  logic                 issue_rec;
  logic                 rec_due;  // the recovery of a finished sequence waits for a front slot
  logic  [SHOTID_W-1:0] rec_shot;

  // FRONT, stalls as a block
  logic  [   FRONT-1:0] front_valid;
  item_t [   FRONT-1:0] front_item;
  logic                 front_move;
  tab_t                 cliff_tab;
  tab_t                 gate_tab;
  tab_t                 gate_eff;
  tab_t                 folded;
  conj_t                head_conj;

  // CREDITS
  logic  [CREDIT_W-1:0] credits;
  logic  [  CREDIT_W:0] credits_avail;
  logic  [         1:0] refund;

  // LOOP
  logic                 take;
  logic                 take_cliff;
  logic                 take_rec;
  tab_t                 product;
  logic  [SHOTID_W-1:0] product_shot;

  // RECOVERY TAIL
  logic                 t1_valid;
  logic  [SHOTID_W-1:0] t1_shot;
  logic                 t1_drop;
  logic                 t2_valid;
  logic  [SHOTID_W-1:0] t2_shot;
  logic                 t2_drop;
  tab_t                 rec_tab;
  logic  [    C2_W-1:0] rec_idx;

  // OUTPUT REGISTER
  logic                 out_loaded;
  logic  [SHOTID_W-1:0] out_shot;
  logic  [    C2_W-1:0] out_cidx;
  logic                 out_ilv;
  logic                 out_last;

  // The recovery tail below has one inverse stage and two index stages.
  if (INV_LATENCY != 1 || TO_IDX_LATENCY != 2) begin : g_tail_check
    $error("recovery tail does not match the inverse and index latencies");
  end

  // LOOP ENTRY
  // A Clifford waits while a recovery is in the tail, so that it cannot overtake it.
  assign credits_avail = {1'b0, credits} + (CREDIT_W + 1)'(credit);
  assign take = front_valid[HEAD] && !flush && credits_avail != '0
      && (front_item[HEAD].rec || !(t1_valid || t2_valid));
  assign take_cliff = take && !front_item[HEAD].rec;
  assign take_rec = take && front_item[HEAD].rec;
  assign front_move = !flush && (!front_valid[HEAD] || take);

  // ISSUE
  assign in_ready = rst_n && front_move && !rec_due && in_mode == MODE_RB2;
  assign issue_cliff = in_valid && in_ready;
  assign issue_rec = front_move && rec_due;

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

  // FRONT CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_valid <= '0;
    end else if (flush) begin
      for (int k = 0; k < FRONT; k++) begin
        front_valid[k] <= front_valid[k] && shot_kept(keep_valid, keep_id, front_item[k].shot);
      end
    end else if (front_move) begin
      front_valid <= {front_valid[FRONT-2:0], issue_cliff || issue_rec};
    end
  end

  always_ff @(posedge clk) begin
    if (front_move) begin
      front_item[0].rec  <= issue_rec;
      front_item[0].shot <= issue_rec ? rec_shot : in_shot;
      front_item[0].idx  <= in_idx;
      front_item[0].ilv  <= in_ilv_en;
      for (int k = 1; k < FRONT; k++) front_item[k] <= front_item[k-1];
    end
  end

  // INDEX TO TABLEAU
  jrb_cliff2_to_tab u_cliff_tab (
      .clk(clk),
      .en (front_move),
      .idx(in_idx),
      .tab(cliff_tab)
  );

  jrb_cliff2_to_tab u_gate_tab (
      .clk(clk),
      .en (front_move),
      .idx(in_ilv_idx),
      .tab(gate_tab)
  );

  // FOLD, F = G C
  assign gate_eff = front_item[FOLD].ilv ? gate_tab : TAB_IDENTITY;

  jrb_cliff2_mul u_fold (
      .clk(clk),
      .en (front_move),
      .a  (gate_eff),
      .b  (cliff_tab),
      .ab (folded)
  );

  // IMAGE TABLE OF F
  always_ff @(posedge clk) begin
    if (front_move) head_conj <= conj_table(folded);
  end

  // CREDITS
  assign t1_drop = flush && !shot_kept(keep_valid, keep_id, t1_shot);
  assign t2_drop = flush && !shot_kept(keep_valid, keep_id, t2_shot);
  assign refund  = 2'(t1_valid && t1_drop) + 2'(t2_valid && t2_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(DEPTH);
    end else begin
      credits <= CREDIT_W'(credits_avail - (CREDIT_W + 1)'(take) + (CREDIT_W + 1)'(refund));
    end
  end

  // RUNNING PRODUCT, R = F R
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product      <= TAB_IDENTITY;
      product_shot <= '0;
    end else if (take_cliff) begin
      product      <= compose_table(head_conj, product);
      product_shot <= front_item[HEAD].shot;
    end else if (take_rec || (flush && !shot_kept(keep_valid, keep_id, product_shot))) begin
      product <= TAB_IDENTITY;
    end
  end

  // RECOVERY TAIL
  jrb_cliff2_inv u_inv (
      .clk(clk),
      .en (take_rec),
      .tab(product),
      .inv(rec_tab)
  );

  jrb_cliff2_to_idx u_rec_idx (
      .clk(clk),
      .en (t1_valid || t2_valid),
      .tab(rec_tab),
      .idx(rec_idx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
    end else begin
      t1_valid <= take_rec;
      t2_valid <= t1_valid && !t1_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (take_rec) t1_shot <= front_item[HEAD].shot;
    if (t1_valid) t2_shot <= t1_shot;
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_loaded <= 1'b0;
    end else begin
      out_loaded <= take_cliff || (t2_valid && !t2_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (take_cliff) begin
      out_shot <= front_item[HEAD].shot;
      out_cidx <= front_item[HEAD].idx;
      out_ilv  <= front_item[HEAD].ilv;
      out_last <= 1'b0;
    end else if (t2_valid) begin
      out_shot <= t2_shot;
      out_ilv  <= 1'b0;
      out_last <= 1'b1;
    end
  end

  assign out_valid = rst_n && out_loaded;
  assign out_data.shot_id = out_shot;
  assign out_data.idx = out_last ? rec_idx : out_cidx;
  assign out_data.ilv = out_ilv;
  assign out_data.last = out_last;

endmodule
