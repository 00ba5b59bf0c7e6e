// Assertions on the syndrome stream, the round counter and the records to both decoders.
module jrb_qec_front_chk
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned D = 5,
    localparam int unsigned S = (D * D - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // SYNDROME STREAM
    input logic                  s_axis_syn_tvalid,
    input logic                  s_axis_syn_tready,
    input logic [       2*S-1:0] s_axis_syn_tdata,
    input logic [SYN_USER_W-1:0] s_axis_syn_tuser,

    // CONTROL
    input logic               clear,
    input logic               round_accepted,
    input logic [ROUND_W-1:0] round_next,
    input logic               stream_open,
    input logic               stream_close,
    input logic [ROUND_W-1:0] close_round,
    input logic               err_no_stream,
    input logic               err_perfect,
    input logic               err_first,

    // RECORDS, X THEN Z
    input logic [NTYPE-1:0]              rec_valid,
    input logic [NTYPE-1:0]              rec_ready,
    input logic [NTYPE-1:0][ROUND_W-1:0] rec_round,
    input logic [NTYPE-1:0]              rec_layer,
    input logic [NTYPE-1:0][      S-1:0] rec_defects,
    input logic [NTYPE-1:0]              rec_first,
    input logic [NTYPE-1:0]              rec_perfect,
    input logic [NTYPE-1:0]              rec_close_prev,
    input logic [NTYPE-1:0]              rec_close
);

  logic accept;
  logic beat_first;
  logic beat_final;

  assign accept     = s_axis_syn_tvalid && s_axis_syn_tready;
  assign beat_first = s_axis_syn_tuser[SYN_FIRST];
  assign beat_final = s_axis_syn_tuser[SYN_FINAL];

  // SYNDROME STREAM
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_syn_tready);
  a_no_ready_in_clear :
  assert property (@(posedge clk) clear |-> !s_axis_syn_tready);
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_syn_tready == (!clear && rec_ready == '1));
  a_syn_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_syn_tvalid && !s_axis_syn_tready |=> s_axis_syn_tvalid && $stable(
      s_axis_syn_tdata
  ) && $stable(
      s_axis_syn_tuser
  ));

  // ROUND COUNTER
  a_round_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) round_accepted == accept);
  a_round_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> round_next == $past(
      round_next
  ) + 1'b1);
  a_round_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> $stable(round_next));

  // CLEAR
  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !clear);
  a_clear_closes_stream :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !stream_open);

  // STREAM ERRORS
  a_no_stream_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_no_stream == (accept && !beat_first && !stream_open));
  a_perfect_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_perfect == (accept && s_axis_syn_tuser[SYN_PERFECT] && !beat_final));
  a_first_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_first == (accept && beat_first && stream_open));
  a_stream_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (beat_first || stream_open) |=> stream_open == !$past(
      beat_final
  ));
  a_close_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) stream_close |-> $past(accept));
  a_close_round :
  assert property (@(posedge clk) disable iff (!rst_n) stream_close |-> close_round == $past(
      round_next
  ) + ROUND_W'($past(
      beat_final
  )));

  // ONE RECORD A BEAT TO EACH DECODER
  // A reference copy of the record each decoder is owed: set by the beat,
  // cleared by the decoder's handshake, dropped at the end of a clear.
  logic [  NTYPE-1:0] owed;
  logic [ROUND_W-1:0] owed_round[NTYPE];

  for (genvar t = 0; t < NTYPE; t++) begin : g_type
    logic take;

    assign take = rec_valid[t] && rec_ready[t];

    always_ff @(posedge clk) begin
      if (!rst_n || clear) owed[t] <= 1'b0;
      else if (accept) owed[t] <= 1'b1;
      else if (take) owed[t] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (accept) owed_round[t] <= round_next;
    end

    a_record_owed :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid[t] == owed[t]);
    a_record_round :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid[t] |-> rec_round[t] == owed_round[t]);
    a_record_not_lost :
    assert property (@(posedge clk) disable iff (!rst_n) accept && rec_valid[t] |-> rec_ready[t]);
    a_record_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[t] && !rec_ready[t] && !clear |=> rec_valid[t] && $stable(
        rec_round[t]
    ) && $stable(
        rec_layer[t]
    ) && $stable(
        rec_defects[t]
    ) && $stable(
        {rec_first[t], rec_perfect[t], rec_close_prev[t], rec_close[t]}
    ));
    a_record_marks_need_layer :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[t] && !rec_layer[t] |-> !rec_first[t] && !rec_perfect[t] && rec_defects[t] == '0);
    a_record_first_random :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[t] && rec_first[t] |-> rec_layer[t] && !rec_close_prev[t]);
    a_record_perfect_final :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid[t] && rec_perfect[t] |-> rec_close[t]);
  end

  a_records_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid == '1 |-> rec_round[TYPE_X] == rec_round[TYPE_Z] &&
      rec_close[TYPE_X] == rec_close[TYPE_Z] && rec_close_prev[TYPE_X] == rec_close_prev[TYPE_Z]);

  // COVER
  cp_record_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_syn_tvalid && rec_valid[TYPE_X] && !rec_ready[TYPE_X]);
  cp_first_inside_stream :
  cover property (@(posedge clk) disable iff (!rst_n) accept && beat_first && stream_open);
  cp_random_first_layer :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid[TYPE_Z] && rec_first[TYPE_Z]);
  cp_beat_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear && s_axis_syn_tvalid);

endmodule
