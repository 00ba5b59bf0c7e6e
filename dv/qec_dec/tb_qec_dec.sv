// Window decoder testbench: both types fed from random syndrome streams, rows against the model.
module tb_qec_dec;
  import jrb_qec_pkg::*;
  import jrb_qec_model_dpi::*;

  parameter int unsigned D = 3;

  localparam int unsigned S = qec_stab_count(D);
  localparam int unsigned W = 2 * D;
  localparam int unsigned C = D;
  localparam int unsigned NDATA = D * D;
  localparam int unsigned ROWS_W = $clog2(W + 1);
  localparam int unsigned RECORD_SLOTS = 2;  // records a type the front end holds
  localparam int unsigned QUIET_CYCLES = 8;
  localparam longint WATCHDOG = 4_000_000;
  localparam longint WTIME_MAX = 2 ** WTIME_W - 1;  // window time saturates here

  typedef struct {
    logic [ROUND_W-1:0] round;
    logic               layer;
    logic [S-1:0]       defects;
    logic               first;
    logic               perfect;
    logic               close_prev;
    logic               close;
  } record_t;

  typedef struct {
    logic [ROUND_W-1:0] round;
    logic [NDATA-1:0]   bits;
  } row_t;

  typedef struct {
    int             rows;
    logic           down_edge;
    logic           up_edge;
    logic [W*S-1:0] defects;
  } window_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               clear = 1'b0;
  logic [ROUND_W-1:0] round_next = '0;

  jrb_qec_layer_if #(.S(S)) layer_bus[NTYPE] ();
  jrb_qec_corr_if #(.NDATA(NDATA)) corr_bus[NTYPE] ();
  jrb_qec_dec_stat_if stat_bus[NTYPE] ();

  always #1.5 clk = ~clk;

  // Inputs are driven at the falling edge and handshakes sampled at the rising edge.
  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(3.0 * WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $error("watchdog");
    $finish;
  end

  function automatic void fail(input string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $error("%s", what);
  endfunction

  // DRIVE AND MONITOR SIGNALS
  record_t                          drive_record     [NTYPE];
  logic    [NTYPE-1:0]              drive_valid = '0;
  logic    [NTYPE-1:0]              drive_ready = '0;
  logic    [NTYPE-1:0]              layer_ready;
  logic    [NTYPE-1:0]              corr_valid;
  logic    [NTYPE-1:0][ROUND_W-1:0] corr_round;
  logic    [NTYPE-1:0][  NDATA-1:0] corr_bits;
  logic    [NTYPE-1:0][ROUND_W-1:0] frontier;
  logic    [NTYPE-1:0]              window_done;
  logic    [NTYPE-1:0][WTIME_W-1:0] window_cycles;
  logic    [NTYPE-1:0][        5:0] weight_add;
  logic    [NTYPE-1:0]              busy;
  logic    [NTYPE-1:0]              graph_start;
  logic    [NTYPE-1:0][ ROWS_W-1:0] graph_rows;
  logic    [NTYPE-1:0]              graph_down;
  logic    [NTYPE-1:0]              graph_up;
  logic    [NTYPE-1:0][    W*S-1:0] graph_defects;

  // cases seen, by type
  int                               seen_exception   [NTYPE];
  int                               seen_last        [NTYPE];
  int                               seen_ring_full   [NTYPE];
  int                               seen_corrq_full  [NTYPE];
  int                               seen_close_prev  [NTYPE];
  int                               seen_deferred    [NTYPE];
  int                               seen_clear_busy  [NTYPE];
  int                               clears = 0;
  int                               resets = 0;

  for (genvar t = 0; t < NTYPE; t++) begin : g_type
    jrb_qec_dec #(
        .D   (D),
        .TYPE(t)
    ) u_dec (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .round_next(round_next),
        .layer     (layer_bus[t].dec),
        .corr      (corr_bus[t].dec),
        .stat      (stat_bus[t].dec)
    );

    assign layer_bus[t].valid = drive_valid[t];
    assign layer_bus[t].round = drive_record[t].round;
    assign layer_bus[t].layer = drive_record[t].layer;
    assign layer_bus[t].defects = drive_record[t].defects;
    assign layer_bus[t].first = drive_record[t].first;
    assign layer_bus[t].perfect = drive_record[t].perfect;
    assign layer_bus[t].close_prev = drive_record[t].close_prev;
    assign layer_bus[t].close = drive_record[t].close;
    assign layer_ready[t] = layer_bus[t].ready;

    assign corr_bus[t].ready = drive_ready[t];
    assign corr_valid[t] = corr_bus[t].valid;
    assign corr_round[t] = corr_bus[t].round;
    assign corr_bits[t] = corr_bus[t].bits;
    assign frontier[t] = corr_bus[t].frontier;

    assign window_done[t] = stat_bus[t].window_done;
    assign window_cycles[t] = stat_bus[t].window_cycles;
    assign weight_add[t] = stat_bus[t].weight_add;
    assign busy[t] = stat_bus[t].busy;

    assign graph_start[t] = u_dec.graph_bus.start;
    assign graph_rows[t] = u_dec.graph_bus.rows;
    assign graph_down[t] = u_dec.graph_bus.down_edge;
    assign graph_up[t] = u_dec.graph_bus.up_edge;
    assign graph_defects[t] = u_dec.graph_bus.defects;

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_dec.launch && !u_dec.plan_last && u_dec.ring_mark[W-1]) seen_exception[t]++;
        if (u_dec.launch && u_dec.plan_last) seen_last[t]++;
        if (u_dec.ring_full) seen_ring_full[t]++;
        if (u_dec.corrq_count == CORRQ_DEPTH) seen_corrq_full[t]++;
        if (u_dec.accept && u_dec.layer.close_prev) seen_close_prev[t]++;
        if (u_dec.mark_newest) seen_deferred[t]++;
        if (clear && u_dec.stat.busy) seen_clear_busy[t]++;
      end
    end
  end

  // MODEL
  chandle model;

  record_t records[NTYPE][$];  // accepted beats whose records are not yet taken
  row_t expect_rows[NTYPE][$];
  window_t expect_windows[NTYPE][$];

  // counts since reset, and the model's lead over them after clears in mid-window
  longint rtl_windows[NTYPE];
  longint rtl_weight[NTYPE];
  longint window_lead[NTYPE];
  longint weight_lead[NTYPE];
  longint rows_checked[NTYPE];
  longint windows_checked[NTYPE];
  int window_max[NTYPE];
  longint start_cycle[NTYPE];

  function automatic void model_drain();
    int unsigned round;
    logic [NDATA-1:0] bits;
    int rows;
    int down_edge;
    int up_edge;
    int passes;
    logic [W*S-1:0] defects;
    for (int t = 0; t < NTYPE; t++) begin
      while (qm_dpi_commit_next(
          model, t, round, bits
      )) begin
        expect_rows[t].push_back('{round: round, bits: bits});
      end
      while (qm_dpi_window_next(
          model, t, rows, down_edge, up_edge, defects, passes
      )) begin
        expect_windows[t].push_back('{rows: rows, down_edge: 1'(down_edge), up_edge: 1'(up_edge),
                                    defects: defects});
      end
    end
  endfunction

  // BEAT GENERATOR
  // The generator plays the front end: it takes a beat only while every type
  // has a free record slot, and derives each type's record by the detection-event
  // rule, so the layer defects are the outcomes XOR the previous outcomes.
  logic [1:0] config_random = 2'b01;
  logic stream_open = 1'b0;
  logic [1:0] reference_pending = '0;
  logic [1:0] first_pending = '0;
  logic [NTYPE-1:0][S-1:0] previous = '0;

  int density = 0;  // defect probability in 1/256, 256 for every stabilizer
  int beat_gap_max = 0;
  int ready_mode = 0;  // 0 always, 1 random, 2 long stalls
  int present_pct = 100;

  function automatic logic [S-1:0] draw_defects();
    logic [S-1:0] bits;
    for (int s = 0; s < S; s++) bits[s] = ($urandom_range(255) < density) || (density >= 256);
    return bits;
  endfunction

  function automatic logic [S-1:0] draw_outcomes();
    logic [S-1:0] bits;
    for (int s = 0; s < S; s++) bits[s] = 1'($urandom_range(1));
    return bits;
  endfunction

  task automatic send_beat(input logic first, input logic final_beat, input logic perfect,
                           input logic [1:0] type_valid, input logic at_once = 1'b0);
    record_t record[NTYPE];
    logic [2*S-1:0] outcomes;
    logic close_prev;
    logic in_stream;
    if (!at_once) begin
      @(negedge clk);
      while (!rst_n || clear || records[0].size() >= RECORD_SLOTS
             || records[1].size() >= RECORD_SLOTS)
      @(negedge clk);
    end

    close_prev = first && stream_open;
    if (first) begin
      stream_open = 1'b1;
      previous = '0;
      reference_pending = config_random;
      first_pending = '0;
    end
    in_stream = stream_open;

    for (int t = 0; t < NTYPE; t++) begin
      logic [S-1:0] outcome;
      record[t] = '{
          round: round_next,
          layer: 1'b0,
          defects: '0,
          first: 1'b0,
          perfect: 1'b0,
          close_prev: close_prev,
          close: in_stream && final_beat
      };
      outcome = draw_outcomes();
      if (in_stream && type_valid[t]) begin
        if (reference_pending[t]) begin
          reference_pending[t] = 1'b0;
          first_pending[t] = 1'b1;
        end else begin
          record[t].layer = 1'b1;
          record[t].defects = draw_defects();
          record[t].first = first_pending[t];
          record[t].perfect = perfect && final_beat;
          first_pending[t] = 1'b0;
          outcome = previous[t] ^ record[t].defects;
        end
        previous[t] = outcome;
      end
      outcomes[t*S+:S] = outcome;
    end
    if (in_stream && final_beat) stream_open = 1'b0;

    qm_dpi_syndrome(model, outcomes, int'(first), int'(final_beat), int'(perfect),
                    int'(type_valid[0]), int'(type_valid[1]));
    for (int t = 0; t < NTYPE; t++) records[t].push_back(record[t]);
    round_next = round_next + 1;
    model_drain();
  endtask

  // RECORD DRIVER
  // As the front end does, a record presented in the clear cycle stays until the
  // cycle ends and is then dropped with the rest of the queue.
  logic [NTYPE-1:0] layer_fired = '0;
  logic flushed = 1'b0;  // the monitor has seen a clear cycle end
  int unsigned beats_left;
  logic reset_access = 1'b0;  // records are offered in the first cycle after reset
  int reset_accesses = 0;

  always begin
    @(negedge clk);
    #1;
    flushed <= 1'b0;
    for (int t = 0; t < NTYPE; t++) begin
      if (!rst_n || flushed) begin
        drive_valid[t] <= 1'b0;
      end else if (!drive_valid[t] || layer_fired[t]) begin
        if (records[t].size() != 0 && ($urandom_range(99) < present_pct || reset_access)) begin
          drive_valid[t]  <= 1'b1;
          drive_record[t] <= records[t][0];
        end else begin
          drive_valid[t] <= 1'b0;
        end
      end
    end
  end

  // CORRECTION SINK
  int stall_left[NTYPE];

  always @(negedge clk) begin
    for (int t = 0; t < NTYPE; t++) begin
      case (ready_mode)
        0: drive_ready[t] <= 1'b1;
        1: drive_ready[t] <= 1'($urandom_range(1));
        default: begin
          if (stall_left[t] > 0) begin
            stall_left[t]--;
            drive_ready[t] <= 1'b0;
          end else begin
            drive_ready[t] <= 1'b1;
            if ($urandom_range(99) < 2) stall_left[t] = $urandom_range(400, 20);
          end
        end
      endcase
    end
  end

  // MONITOR
  function automatic void check_row(input int t);
    row_t want;
    if (expect_rows[t].size() == 0) begin
      fail($sformatf("type %0d: row of round %0d with no model row", t, corr_round[t]));
      return;
    end
    want = expect_rows[t].pop_front();
    rows_checked[t]++;
    if (want.round != corr_round[t] || want.bits != corr_bits[t]) begin
      fail($sformatf(
           "type %0d: row round %0d bits %h, model round %0d bits %h",
           t,
           corr_round[t],
           corr_bits[t],
           want.round,
           want.bits
           ));
    end
  endfunction

  function automatic void check_window(input int t);
    window_t want;
    if (expect_windows[t].size() == 0) begin
      fail($sformatf("type %0d: window of %0d rows with no model window", t, graph_rows[t]));
      return;
    end
    want = expect_windows[t].pop_front();
    windows_checked[t]++;
    if (want.rows != int'(graph_rows[t]) || want.down_edge != graph_down[t]
        || want.up_edge != graph_up[t] || want.defects != graph_defects[t]) begin
      fail($sformatf(
           "type %0d: window rows %0d down %0b up %0b defects %h, model %0d %0b %0b %h",
           t,
           graph_rows[t],
           graph_down[t],
           graph_up[t],
           graph_defects[t],
           want.rows,
           want.down_edge,
           want.up_edge,
           want.defects
           ));
    end
  endfunction

  function automatic void flush_queues();
    for (int t = 0; t < NTYPE; t++) begin
      records[t].delete();
      expect_rows[t].delete();
      expect_windows[t].delete();
    end
  endfunction

  always @(posedge clk) begin
    layer_fired <= '0;
    if (rst_n && reset_access) begin
      reset_accesses++;
      if (drive_valid != '1 || layer_ready != '1)
        fail("record refused in the first cycle after reset");
      if (corr_valid != '0 || busy != '0 || frontier != '0) fail("decoder not idle after reset");
    end
    if (rst_n) begin
      for (int t = 0; t < NTYPE; t++) begin
        if (corr_valid[t] && drive_ready[t]) check_row(t);
        if (graph_start[t]) check_window(t);
        if (graph_start[t]) start_cycle[t] = cycle;
        if (window_done[t]) begin
          // the window is chosen in the cycle before the graph starts
          if (longint'(window_cycles[t]) != ((cycle - start_cycle[t] + 1 > WTIME_MAX) ? WTIME_MAX :
                                              cycle - start_cycle[t] + 1)) begin
            fail($sformatf(
                 "type %0d: window time %0d, started %0d cycles ago",
                 t,
                 window_cycles[t],
                 cycle - start_cycle[t]
                 ));
          end
          rtl_windows[t]++;
          if (int'(window_cycles[t]) > window_max[t]) window_max[t] = int'(window_cycles[t]);
        end
        rtl_weight[t] += longint'(weight_add[t]);
        if (drive_valid[t] && layer_ready[t]) begin
          layer_fired[t] <= 1'b1;
          if (!clear) void'(records[t].pop_front());
        end
        if (!clear && round_before(qm_dpi_frontier(model, t), frontier[t])) begin
          fail($sformatf(
               "type %0d: frontier %0d ahead of the model's %0d",
               t,
               frontier[t],
               qm_dpi_frontier(
                   model, t
               )
               ));
        end
      end
      if (clear) begin
        qm_dpi_clear(model);
        flush_queues();
        flushed <= 1'b1;
        for (int t = 0; t < NTYPE; t++) begin
          window_lead[t] = longint'(qm_dpi_windows(model, t)) - rtl_windows[t];
          weight_lead[t] = longint'(qm_dpi_weight(model, t)) - rtl_weight[t];
        end
      end
    end
  end

  // QUIET POINT CHECKS
  task automatic wait_quiet();
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < QUIET_CYCLES) begin
      @(posedge clk);
      waited++;
      if (records[0].size() == 0 && records[1].size() == 0 && busy == '0 && corr_valid == '0
          && drive_valid == '0)
        quiet++;
      else quiet = 0;
      if (waited > 200_000) begin
        fail("decoders did not drain");
        return;
      end
    end
  endtask

  function automatic void check_quiet();
    for (int t = 0; t < NTYPE; t++) begin
      if (expect_rows[t].size() != 0) begin
        fail($sformatf(
             "type %0d: %0d model rows never pushed, first round %0d",
             t,
             expect_rows[t].size(),
             expect_rows[t][0].round
             ));
      end
      if (expect_windows[t].size() != 0) begin
        fail($sformatf("type %0d: %0d model windows never started", t, expect_windows[t].size()));
      end
      if (frontier[t] != qm_dpi_frontier(model, t)) begin
        fail($sformatf(
             "type %0d: frontier %0d, model %0d", t, frontier[t], qm_dpi_frontier(model, t)));
      end
      if (rtl_windows[t] + window_lead[t] != longint'(qm_dpi_windows(model, t))) begin
        fail($sformatf(
             "type %0d: %0d windows, model %0d",
             t,
             rtl_windows[t] + window_lead[t],
             qm_dpi_windows(
                 model, t
             )
             ));
      end
      if (rtl_weight[t] + weight_lead[t] != longint'(qm_dpi_weight(model, t))) begin
        fail($sformatf(
             "type %0d: weight %0d, model %0d",
             t,
             rtl_weight[t] + weight_lead[t],
             qm_dpi_weight(
                 model, t
             )
             ));
      end
    end
  endfunction

  // RESET AND CLEAR
  task automatic apply_reset(input int cycles);
    resets++;
    @(negedge clk);
    rst_n = 1'b0;
    qm_dpi_reset(model);
    flush_queues();
    round_next = '0;
    stream_open = 1'b0;
    config_random = 2'b01;
    qm_dpi_config(model, 1, 0);
    for (int t = 0; t < NTYPE; t++) begin
      rtl_windows[t] = 0;
      rtl_weight[t]  = 0;
      window_lead[t] = 0;
      weight_lead[t] = 0;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    if (beats_left != 0) begin
      reset_access = 1'b1;
      send_beat(1'b1, 1'b0, 1'b0, 2'b11, 1'b1);
      beats_left--;
      @(negedge clk);
      reset_access = 1'b0;
    end
  endtask

  task automatic apply_clear();
    clears++;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    stream_open = 1'b0;
  endtask

  // STREAMS
  int clear_pct10;  // clears a thousand beats
  int reset_pct10;

  task automatic set_config();
    config_random = 2'($urandom_range(3));
    qm_dpi_config(model, int'(config_random[0]), int'(config_random[1]));
  endtask

  function automatic int draw_length();
    case ($urandom_range(
        11
    ))
      0: return 1;
      1: return 2;
      2: return C;
      3: return W - 1;
      4: return W;
      5: return W + 1;
      6: return W + 2;
      7: return W + C;
      8: return W + C + 1;
      9: return 2 * W + 1;
      default: return $urandom_range(6 * W, 1);
    endcase
  endfunction

  function automatic int draw_density();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 4;
      2: return 12;
      3, 4: return 32;
      5: return 96;
      6: return 160;
      default: return 256;
    endcase
  endfunction

  task automatic draw_pacing();
    case ($urandom_range(
        3
    ))
      0: beat_gap_max = 0;
      1: beat_gap_max = 4;
      2: beat_gap_max = 40;
      default: beat_gap_max = 400;
    endcase
    ready_mode  = $urandom_range(2);
    present_pct = ($urandom_range(3) == 0) ? 40 : 100;
  endtask

  task automatic events_between_beats();
    if ($urandom_range(999) < clear_pct10) begin
      if ($urandom_range(1)) begin
        wait_quiet();
        check_quiet();
      end
      apply_clear();
    end
    if ($urandom_range(999) < reset_pct10) begin
      apply_reset($urandom_range(3, 1));
    end
    if (beat_gap_max != 0) repeat ($urandom_range(beat_gap_max)) @(negedge clk);
  endtask

  task automatic run_stream();
    int length;
    int valid_pct[NTYPE];
    logic last_without_layers;
    logic perfect_end;

    length  = draw_length();
    density = draw_density();
    for (int t = 0; t < NTYPE; t++) begin
      case ($urandom_range(
          5
      ))
        0: valid_pct[t] = 0;
        1: valid_pct[t] = 50;
        2: valid_pct[t] = 90;
        default: valid_pct[t] = 100;
      endcase
    end
    last_without_layers = $urandom_range(2) == 0;
    perfect_end = 1'($urandom_range(1));
    if ($urandom_range(3) == 0) set_config();
    if ($urandom_range(7) == 0) draw_pacing();

    for (int i = 0; i < length && beats_left != 0; i++) begin
      logic [1:0] type_valid;
      logic first;
      logic final_beat;
      logic perfect;
      for (int t = 0; t < NTYPE; t++) type_valid[t] = $urandom_range(99) < valid_pct[t];
      first = (i == 0) || ($urandom_range(99) < 2);
      final_beat = i == length - 1;
      perfect = final_beat ? perfect_end : ($urandom_range(99) < 2);
      if (final_beat && last_without_layers) type_valid = '0;
      if (!stream_open && !first) break;
      send_beat(first, final_beat, perfect, type_valid);
      beats_left--;
      events_between_beats();
    end

    // beats with no stream, dropped by the front end
    while ($urandom_range(
        5
    ) == 0 && beats_left != 0) begin
      send_beat(1'b0, 1'($urandom_range(1)), 1'($urandom_range(1)), 2'($urandom_range(3)));
      beats_left--;
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("BEATS=%d", beats_left)) beats_left = 2000;
    if (!$value$plusargs("CLEARS=%d", clear_pct10)) clear_pct10 = 3;
    if (!$value$plusargs("RESETS=%d", reset_pct10)) reset_pct10 = 1;
    for (int t = 0; t < NTYPE; t++) begin
      rtl_windows[t] = 0;
      rtl_weight[t] = 0;
      window_lead[t] = 0;
      weight_lead[t] = 0;
      rows_checked[t] = 0;
      windows_checked[t] = 0;
      window_max[t] = 0;
      stall_left[t] = 0;
    end
    model = qm_dpi_create(int'(D));
    apply_reset(4);

    while (beats_left != 0) run_stream();
    if (stream_open) send_beat(1'b0, 1'b1, 1'b0, 2'b11);
    wait_quiet();
    check_quiet();

    for (int t = 0; t < NTYPE; t++) begin
      $display("type %0d: %0d rows and %0d windows checked, longest window %0d cycles", t,
               rows_checked[t], windows_checked[t], window_max[t]);
      $display(
          "type %0d: %0d last windows, %0d after a deferred mark on layer W-1, %0d deferred marks, %0d records closing the stream before, %0d cycles with the ring full, %0d with the correction queue full, %0d clears while busy",
          t, seen_last[t], seen_exception[t], seen_deferred[t], seen_close_prev[t],
          seen_ring_full[t], seen_corrq_full[t], seen_clear_busy[t]);
      if (rows_checked[t] == 0) fail($sformatf("type %0d: no row checked", t));
    end
    $display("%0d cycles, %0d clears, %0d resets, %0d records taken in the first cycle after reset",
             cycle, clears, resets, reset_accesses);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
