// Assertions on the window decoder's handshakes, queues, commit order and frontier.
module jrb_qec_dec_chk
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned D        = 5,
    localparam int unsigned S        = (D * D - 1) / 2,
    localparam int unsigned W        = 2 * D,
    localparam int unsigned NDATA    = D * D,
    localparam int unsigned RING     = W + D,                   // W + C layers, C = D
    localparam int unsigned COUNT_W  = $clog2(RING + 1),
    localparam int unsigned ROWS_W   = $clog2(W + 1),
    localparam int unsigned QCOUNT_W = $clog2(CORRQ_DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [ROUND_W-1:0] round_next,

    // LAYER RECORDS
    input logic               layer_valid,
    input logic               layer_ready,
    input logic [ROUND_W-1:0] layer_round,
    input logic               layer_layer,
    input logic [      S-1:0] layer_defects,
    input logic               layer_first,
    input logic               layer_perfect,
    input logic               layer_close_prev,
    input logic               layer_close,

    // CORRECTION ROWS
    input logic               corr_valid,
    input logic               corr_ready,
    input logic [ROUND_W-1:0] corr_round,
    input logic [  NDATA-1:0] corr_bits,
    input logic [ROUND_W-1:0] frontier,

    // GRAPH
    input logic              graph_start,
    input logic              graph_busy,
    input logic              graph_done,
    input logic [ROWS_W-1:0] graph_rows,

    // INTERNAL STATE
    input logic [ COUNT_W-1:0] ring_count,
    input logic [QCOUNT_W-1:0] corrq_count,
    input logic                push,
    input logic [ ROUND_W-1:0] push_round,
    input logic [   NDATA-1:0] push_bits,
    input logic                window_done,
    input logic                launch,
    input logic                launch_last,
    input logic [  ROWS_W-1:0] launch_rows,
    input logic                deferred_top,  // layer W-1 holds a deferred end mark
    input logic [       S-1:0] carry,         // flips into the next window's row 0
    input logic                idle,
    input logic                decoding,
    input logic                committing,
    input logic                busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // last round pushed since reset or clear
  logic               pushed_q;
  logic [ROUND_W-1:0] pushed_round_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pushed_q       <= 1'b0;
      pushed_round_q <= '0;
    end else if (push) begin
      pushed_q       <= 1'b1;
      pushed_round_q <= push_round;
    end
  end

  // rows pushed and not yet taken, oldest at rows_taken
  localparam int unsigned PTR_W = $clog2(CORRQ_DEPTH) + 1;

  logic [ROUND_W-1:0] queued_round[CORRQ_DEPTH];
  logic [  NDATA-1:0] queued_bits [CORRQ_DEPTH];
  logic [  PTR_W-1:0] rows_pushed;
  logic [  PTR_W-1:0] rows_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rows_pushed <= '0;
      rows_taken  <= '0;
    end else begin
      if (push) begin
        queued_round[rows_pushed[PTR_W-2:0]] <= push_round;
        queued_bits[rows_pushed[PTR_W-2:0]]  <= push_bits;
      end
      rows_pushed <= rows_pushed + PTR_W'(push);
      rows_taken  <= rows_taken + PTR_W'(corr_valid && corr_ready);
    end
  end

  // LAYER HANDSHAKE
  a_layer_hold :
  assert property (layer_valid && !layer_ready && !clear |=> layer_valid && $stable(
      {
        layer_round,
        layer_layer,
        layer_defects,
        layer_first,
        layer_perfect,
        layer_close_prev,
        layer_close
      }
  ));
  a_layer_ready_full :
  assert property (layer_ready == (ring_count != COUNT_W'(RING)));

  // CORRECTION HANDSHAKE
  a_corr_hold :
  assert property (corr_valid && !corr_ready && !clear |=> corr_valid && $stable(
      {corr_round, corr_bits}
  ));
  a_corr_count :
  assert property (corr_valid == (corrq_count != '0));

  // OCCUPANCY
  a_ring_bound :
  assert property (int'(ring_count) <= int'(RING));
  a_corrq_bound :
  assert property (corrq_count <= QCOUNT_W'(CORRQ_DEPTH));
  a_corrq_level :
  assert property (PTR_W'(corrq_count) == PTR_W'(rows_pushed - rows_taken));
  a_corrq_order :
  assert property (corr_valid |-> corr_round == queued_round[rows_taken[PTR_W-2:0]] &&
      corr_bits == queued_bits[rows_taken[PTR_W-2:0]]);
  a_push_room :
  assert property (push |-> (corrq_count < QCOUNT_W'(CORRQ_DEPTH)) || (corr_valid && corr_ready));

  // COMMIT ORDER
  a_push_order :
  assert property (push && pushed_q |-> round_before(pushed_round_q, push_round));
  a_push_from_ring :
  assert property (push |-> ring_count != '0);
  a_window_done_push :
  assert property (window_done |-> push);

  // FRONTIER
  a_frontier_forward :
  assert property ($past(rst_n) && !$past(clear) |-> !round_before(frontier, $past(frontier)));
  a_frontier_clear :
  assert property (clear |=> frontier == $past(round_next));
  a_frontier_bound :
  assert property (!round_before(round_next, frontier));
  a_pushed_before_frontier :
  assert property (push && !clear |=> round_before($past(push_round), frontier));
  a_queued_before_frontier :
  assert property (corr_valid |-> round_before(corr_round, frontier));

  // GRAPH
  a_start_idle :
  assert property (graph_start |-> !graph_busy);
  a_start_rows :
  assert property (graph_start |-> (graph_rows != '0) && (graph_rows <= ROWS_W'(W)));
  a_launch_rows :
  assert property (launch && !launch_last |-> ring_count >= COUNT_W'(W));
  a_busy_window :
  assert property (graph_start || graph_done || push |-> busy);

  // COVER
  c_ring_full :
  cover property (ring_count == COUNT_W'(RING));
  cp_qec_corrq_full :
  cover property (corrq_count == QCOUNT_W'(CORRQ_DEPTH));
  c_last_window :
  cover property (launch && launch_last);
  c_normal_window :
  cover property (launch && !launch_last);
  cp_qec_deferred_mark :
  cover property (launch && !launch_last && deferred_top);
  cp_qec_carry_nonzero :
  cover property (graph_start && (carry != '0));
  cp_qec_clear_dec_idle :
  cover property (clear && idle);
  cp_qec_clear_dec_decode :
  cover property (clear && decoding);
  cp_qec_clear_dec_commit :
  cover property (clear && committing);

  // last windows of each row count, up to W = 2D
  logic [W:1] last_rows;

  always_comb begin
    last_rows = '0;
    for (int unsigned n = 1; n <= W; n++)
    last_rows[n] = launch && launch_last && (launch_rows == ROWS_W'(n));
  end

  cp_qec_last_rows_1 :
  cover property (last_rows[1]);
  cp_qec_last_rows_2 :
  cover property (last_rows[2]);
  cp_qec_last_rows_3 :
  cover property (last_rows[3]);
  cp_qec_last_rows_4 :
  cover property (last_rows[4]);
  cp_qec_last_rows_5 :
  cover property (last_rows[5]);
  cp_qec_last_rows_6 :
  cover property (last_rows[6]);
  if (W >= 7) begin : g_last_rows_7
    cp_qec_last_rows_7 :
    cover property (last_rows[7]);
  end
  if (W >= 8) begin : g_last_rows_8
    cp_qec_last_rows_8 :
    cover property (last_rows[8]);
  end
  if (W >= 9) begin : g_last_rows_9
    cp_qec_last_rows_9 :
    cover property (last_rows[9]);
  end
  if (W >= 10) begin : g_last_rows_10
    cp_qec_last_rows_10 :
    cover property (last_rows[10]);
  end
  if (W >= 11) begin : g_last_rows_11
    cp_qec_last_rows_11 :
    cover property (last_rows[11]);
  end
  if (W >= 12) begin : g_last_rows_12
    cp_qec_last_rows_12 :
    cover property (last_rows[12]);
  end
  if (W >= 13) begin : g_last_rows_13
    cp_qec_last_rows_13 :
    cover property (last_rows[13]);
  end
  if (W >= 14) begin : g_last_rows_14
    cp_qec_last_rows_14 :
    cover property (last_rows[14]);
  end
  c_close_prev :
  cover property (layer_valid && layer_ready && layer_close_prev);
  c_close_no_layer :
  cover property (layer_valid && layer_ready && layer_close && !layer_layer);
  c_clear_busy :
  cover property (clear && busy);

endmodule
