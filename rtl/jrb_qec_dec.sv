// Sliding-window decoder of one stabilizer type.
module jrb_qec_dec
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D    = 5,
    parameter int unsigned TYPE = TYPE_X
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic                   [ROUND_W-1:0] round_next,
          jrb_qec_layer_if.dec                  layer,
          jrb_qec_corr_if.dec                   corr,
          jrb_qec_dec_stat_if.dec               stat
);

  localparam int unsigned S = qec_stab_count(D);
  localparam int unsigned W = 2 * D;
  localparam int unsigned C = D;
  localparam int unsigned NDATA = D * D;
  localparam int unsigned RING = W + C;
  localparam int unsigned HEADS = 3;  // ring entries a row in the commit pipeline can name
  localparam int unsigned COUNT_W = $clog2(RING + 1);
  localparam int unsigned ROWS_W = $clog2(W + 1);
  localparam int unsigned QCOUNT_W = $clog2(CORRQ_DEPTH + 1);
  localparam int unsigned TREE = 2 ** $clog2(NDATA);  // leaves of the weight adder tree

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DECODE,
    ST_COMMIT
  } state_e;

  jrb_qec_graph_if #(
      .W    (W),
      .S    (S),
      .NDATA(NDATA)
  ) graph_bus ();

  // RING
  logic                            accept;
  logic                            mark_newest;
  logic                            pop;
  logic [COUNT_W-1:0]              ring_count;
  logic                            ring_full;
  logic [      W-1:0][      S-1:0] ring_defects;
  logic [      W-1:0]              ring_mark;
  logic [      W-1:0]              ring_deferred;
  logic [      W-1:0]              ring_perfect;
  logic                            ring_first;
  logic [  HEADS-1:0][ROUND_W-1:0] ring_round;
  logic [ROUND_W-1:0]              after_last_q;  // round after the last record applied

  assign layer.ready = !ring_full;
  assign accept = layer.valid && !ring_full;
  assign mark_newest = accept && (layer.close_prev || (layer.close && !layer.layer));

  jrb_qec_dec_ring #(
      .S    (S),
      .W    (W),
      .DEPTH(RING),
      .HEADS(HEADS)
  ) u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .append        (accept && layer.layer),
      .append_defects(layer.defects),
      .append_round  (layer.round),
      .append_first  (layer.first),
      .append_perfect(layer.perfect),
      .append_mark   (layer.close),
      .mark_newest   (mark_newest),
      .pop           (pop),
      .count         (ring_count),
      .full          (ring_full),
      .defects       (ring_defects),
      .mark          (ring_mark),
      .deferred      (ring_deferred),
      .perfect       (ring_perfect),
      .first         (ring_first),
      .round         (ring_round)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) after_last_q <= '0;
    else if (clear) after_last_q <= round_next;
    else if (accept) after_last_q <= layer.round + ROUND_W'(1);
  end

  // WINDOW CHOICE
  // A deferred mark on layer W-1 arrived after the window on layers 0 to W-1
  // had started, so that layer is decoded in a normal window first.
  logic [     W-1:0] candidate;
  logic [     W-1:0] plan_mask;  // rows in the window
  logic [     W-1:0] plan_top;  // one-hot top row of a last window
  logic              plan_last;
  logic              plan_go;
  logic              plan_up;
  logic [ROWS_W-1:0] plan_rows;

  always_comb begin
    logic marked_below;
    candidate = ring_mark;
    candidate[W-1] = ring_mark[W-1] && !ring_deferred[W-1];
    marked_below = 1'b0;
    for (int unsigned r = 0; r < W; r++) begin
      plan_mask[r] = !marked_below;
      marked_below = marked_below || candidate[r];
    end
    plan_top  = candidate & plan_mask;
    plan_last = |candidate;
    plan_rows = ROWS_W'(W);
    for (int unsigned r = 0; r < W; r++) if (plan_top[r]) plan_rows = ROWS_W'(r + 1);
    plan_go = plan_last || (ring_count >= COUNT_W'(W));
    plan_up = plan_last ? !(|(plan_top & ring_perfect)) : !ring_perfect[W-1];
  end

  // WINDOW CONTROL
  state_e                    state_q;
  logic                      start_q;
  logic   [      ROWS_W-1:0] rows_q;
  logic   [           W-1:0] mask_q;
  logic                      last_q;
  logic                      down_q;
  logic                      up_q;
  logic   [           S-1:0] carry_q;
  logic   [      ROWS_W-1:0] commit_rows_q;
  logic   [      ROWS_W-1:0] issued_q;
  logic   [     WTIME_W-1:0] timer_q;
  logic                      launch;
  logic                      issue;
  logic   [             1:0] in_flight;
  logic   [    QCOUNT_W-1:0] corrq_count;

  // commit pipeline: row select, then weight
  logic                      select_valid_q;
  logic                      select_last_q;
  logic   [     ROUND_W-1:0] select_round_q;
  logic   [       NDATA-1:0] select_bits_q;
  logic                      push_valid_q;
  logic                      push_last_q;
  logic   [     ROUND_W-1:0] push_round_q;
  logic   [       NDATA-1:0] push_bits_q;
  logic   [WEIGHT_ADD_W-1:0] push_weight_q;

  assign launch = (state_q == ST_IDLE) && plan_go && !graph_bus.busy && !clear;
  assign in_flight = 2'(select_valid_q) + 2'(push_valid_q);
  assign issue = (state_q == ST_COMMIT) && (issued_q != commit_rows_q)
      && (QCOUNT_W'(corrq_count) + QCOUNT_W'(in_flight) < QCOUNT_W'(CORRQ_DEPTH));
  assign pop = push_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q       <= ST_IDLE;
      start_q       <= 1'b0;
      rows_q        <= '0;
      mask_q        <= '0;
      last_q        <= 1'b0;
      down_q        <= 1'b0;
      up_q          <= 1'b0;
      carry_q       <= '0;
      commit_rows_q <= '0;
      issued_q      <= '0;
    end else begin
      start_q <= launch;
      case (state_q)
        ST_IDLE: begin
          if (launch) begin
            state_q <= ST_DECODE;
            rows_q  <= plan_rows;
            mask_q  <= plan_mask;
            last_q  <= plan_last;
            down_q  <= ring_first;
            up_q    <= plan_up;
          end
        end
        ST_DECODE: begin
          if (graph_bus.done && !start_q) begin
            state_q       <= ST_COMMIT;
            commit_rows_q <= last_q ? rows_q : ROWS_W'(C);
            carry_q       <= last_q ? '0 : graph_bus.carry;
            issued_q      <= '0;
          end
        end
        ST_COMMIT: begin
          if (issue) issued_q <= issued_q + ROWS_W'(1);
          if (push_valid_q && push_last_q) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // window time, from the cycle the window is chosen
  always_ff @(posedge clk) begin
    if (!rst_n || clear) timer_q <= '0;
    else if (launch) timer_q <= WTIME_W'(1);
    else if (timer_q != '1) timer_q <= timer_q + WTIME_W'(1);
  end

  // GRAPH LOAD
  always_comb begin
    graph_bus.start     = start_q;
    graph_bus.rows      = rows_q;
    graph_bus.down_edge = down_q;
    graph_bus.up_edge   = up_q;
    for (int unsigned r = 0; r < W; r++) begin
      graph_bus.defects[r*S+:S] = mask_q[r] ? ring_defects[r] : '0;
    end
    graph_bus.defects[S-1:0] = ring_defects[0] ^ carry_q;
  end

  jrb_qec_graph #(
      .D   (D),
      .TYPE(TYPE)
  ) u_graph (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .graph(graph_bus.graph)
  );

  // COMMIT
  // Adds the row's bits in a balanced tree, six adder levels deep at D = 7.
  function automatic logic [WEIGHT_ADD_W-1:0] row_weight(input logic [NDATA-1:0] bits);
    logic [TREE-1:0][WEIGHT_ADD_W:0] level;
    for (int unsigned q = 0; q < TREE; q++)
    level[q] = (q < NDATA) ? (WEIGHT_ADD_W + 1)'(bits[q]) : '0;
    for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
      for (int unsigned q = 0; q < width; q++) level[q] = level[2*q] + level[2*q+1];
    end
    return level[0][WEIGHT_ADD_W-1:0];
  endfunction

  // row select
  // The row's ring entry is behind the rows still in the pipeline, which leave
  // the ring only as they are pushed.
  logic [ROUND_W-1:0] issue_round;
  logic [  NDATA-1:0] issue_bits;

  always_comb begin
    issue_round = '0;
    issue_bits  = '0;
    for (int unsigned h = 0; h < HEADS; h++) begin
      if (in_flight == 2'(h)) issue_round = ring_round[h];
    end
    for (int unsigned r = 0; r < W; r++) begin
      if (issued_q == ROWS_W'(r)) issue_bits = graph_bus.corr[r*NDATA+:NDATA];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      select_valid_q <= 1'b0;
      select_last_q  <= 1'b0;
      select_round_q <= '0;
      select_bits_q  <= '0;
      push_valid_q   <= 1'b0;
      push_last_q    <= 1'b0;
      push_round_q   <= '0;
      push_bits_q    <= '0;
      push_weight_q  <= '0;
    end else begin
      select_valid_q <= issue;
      if (issue) begin
        select_last_q  <= (issued_q + ROWS_W'(1)) == commit_rows_q;
        select_round_q <= issue_round;
        select_bits_q  <= issue_bits;
      end
      push_valid_q <= select_valid_q;
      if (select_valid_q) begin
        push_last_q   <= select_last_q;
        push_round_q  <= select_round_q;
        push_bits_q   <= select_bits_q;
        push_weight_q <= row_weight(select_bits_q);
      end
    end
  end

  jrb_qec_dec_corrq #(
      .NDATA(NDATA),
      .DEPTH(CORRQ_DEPTH)
  ) u_corrq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push_valid_q),
      .push_round(push_round_q),
      .push_bits (push_bits_q),
      .valid     (corr.valid),
      .ready     (corr.ready),
      .round     (corr.round),
      .bits      (corr.bits),
      .count     (corrq_count)
  );

  // FRONTIER
  // A layer leaves the ring in the cycle its row enters the queue, so the
  // frontier never passes a row that is not yet queued.
  logic [ROUND_W-1:0] frontier;

  assign frontier = (ring_count != '0) ? ring_round[0] : after_last_q;
  assign corr.frontier = frontier;

  // STATISTICS
  assign stat.window_done = push_valid_q && push_last_q;
  assign stat.window_cycles = timer_q;
  assign stat.weight_add = push_valid_q ? push_weight_q : '0;
  assign stat.busy = state_q != ST_IDLE;
  assign stat.frontier = frontier;

endmodule
