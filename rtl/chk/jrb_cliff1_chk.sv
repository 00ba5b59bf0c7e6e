// Assertions on the single-qubit algebra: input mode, credits and sequence order.
module jrb_cliff1_chk
  import jrb_pkg::*;
#(
    parameter int unsigned ENTRY_W = SHOTID_W + 2 + 2 * CIDX_W + 2  // idx interface payload
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           flush,
    input logic   [NQ-1:0]                                idx_valid,
    input logic   [NQ-1:0]                                idx_ready,
    input logic   [NQ-1:0][                  ENTRY_W-1:0] idx_data,
    input logic   [NQ-1:0]                                out_valid,
    input cliff_t [NQ-1:0]                                out_data,
    input logic   [NQ-1:0]                                credit,
    input logic   [NQ-1:0][$clog2(EMIT_IN_DEPTH + 1)-1:0] credits,
    input logic   [NQ-1:0]                                s1_valid,
    input logic   [NQ-1:0]                                s2_valid,
    input logic   [NQ-1:0]                                rec_due
);

  localparam int unsigned SHOT_LSB = ENTRY_W - SHOTID_W;
  localparam int unsigned MODE_LSB = SHOT_LSB - 2;
  localparam int unsigned IDX_LSB = MODE_LSB - CIDX_W;
  localparam int unsigned LAST_BIT = IDX_LSB - 1;
  localparam int unsigned ILV_EN_BIT = LAST_BIT - 1;

  logic [NQ-1:0][3:0] outstanding;  // items sent and not yet credited back

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int g = 0; g < NQ; g++) begin
        outstanding[g] <= outstanding[g] + 4'(out_valid[g]) - 4'(credit[g]);
      end
    end
  end

  for (genvar g = 0; g < NQ; g++) begin : g_group
    mode_e              in_mode;
    logic  [CIDX_W-1:0] in_idx;
    logic               in_ilv_en;
    logic  [CIDX_W-1:0] in_ilv_idx;

    assign in_mode = mode_e'(idx_data[g][MODE_LSB+:2]);
    assign in_idx = idx_data[g][IDX_LSB+:CIDX_W];
    assign in_ilv_en = idx_data[g][ILV_EN_BIT];
    assign in_ilv_idx = idx_data[g][CIDX_W-1:0];

    // INPUT
    a_single_qubit_only :
    assert property (@(posedge clk) disable iff (!rst_n) idx_valid[g] |-> in_mode == MODE_RB1);

    a_index_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      idx_valid[g] |-> in_idx < CIDX_W'(NC1) && (!in_ilv_en || in_ilv_idx < CIDX_W'(NC1)));

    a_no_take_on_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush |-> !idx_ready[g]);

    a_recovery_first :
    assert property (@(posedge clk) disable iff (!rst_n) rec_due[g] |-> !idx_ready[g]);

    // CREDITS
    a_credit_held :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[g] <= 4'(EMIT_IN_DEPTH));

    a_credits_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credits[g] <= $bits(
        credits[g]
    )'(EMIT_IN_DEPTH));

    a_send_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[g] |-> outstanding[g] < 4'(EMIT_IN_DEPTH));

    a_credit_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
      credit[g] |-> outstanding[g] != '0 || out_valid[g]);

    a_credit_balance :
    assert property (@(posedge clk) disable iff (!rst_n)
      4'(credits[g]) + 4'(s1_valid[g]) + 4'(s2_valid[g]) + 4'(out_valid[g]) + outstanding[g] == 4'(EMIT_IN_DEPTH));

    // SEQUENCES
    logic                open;  // a sequence has started and its recovery is due
    logic [SHOTID_W-1:0] open_shot;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        open <= 1'b0;
      end else if (out_valid[g]) begin
        open      <= !out_data[g].last;
        open_shot <= out_data[g].shot_id;
      end
    end

    a_shot_continues :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[g] && open && !flush |-> out_data[g].shot_id == open_shot);

    a_recovery_plain :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[g] && out_data[g].last |-> !out_data[g].ilv);
  end

endmodule

bind jrb_cliff1 jrb_cliff1_chk u_cliff1_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush.flush),
    .idx_valid(idx.valid),
    .idx_ready(idx.ready),
    .idx_data(idx.data),
    .out_valid(cliff.valid),
    .out_data(cliff.data),
    .credit(cliff.credit),
    .credits({
      g_group[7].u_group.credits,
      g_group[6].u_group.credits,
      g_group[5].u_group.credits,
      g_group[4].u_group.credits,
      g_group[3].u_group.credits,
      g_group[2].u_group.credits,
      g_group[1].u_group.credits,
      g_group[0].u_group.credits
    }),
    .s1_valid({
      g_group[7].u_group.s1_valid,
      g_group[6].u_group.s1_valid,
      g_group[5].u_group.s1_valid,
      g_group[4].u_group.s1_valid,
      g_group[3].u_group.s1_valid,
      g_group[2].u_group.s1_valid,
      g_group[1].u_group.s1_valid,
      g_group[0].u_group.s1_valid
    }),
    .s2_valid({
      g_group[7].u_group.s2_valid,
      g_group[6].u_group.s2_valid,
      g_group[5].u_group.s2_valid,
      g_group[4].u_group.s2_valid,
      g_group[3].u_group.s2_valid,
      g_group[2].u_group.s2_valid,
      g_group[1].u_group.s2_valid,
      g_group[0].u_group.s2_valid
    }),
    .rec_due({
      g_group[7].u_group.rec_due,
      g_group[6].u_group.rec_due,
      g_group[5].u_group.rec_due,
      g_group[4].u_group.rec_due,
      g_group[3].u_group.rec_due,
      g_group[2].u_group.rec_due,
      g_group[1].u_group.rec_due,
      g_group[0].u_group.rec_due
    })
);
