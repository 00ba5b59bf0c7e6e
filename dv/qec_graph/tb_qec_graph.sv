// Decoding graph testbench: windows of both types against the reference model, with window times.
module tb_qec_graph #(
    parameter int unsigned D = 5
);
  import jrb_qec_pkg::*;
  import jrb_qec_model_dpi::*;

  localparam int unsigned S = qec_stab_count(D);
  localparam int unsigned W = 2 * D;
  localparam int unsigned C = D;
  localparam int unsigned NDATA = D * D;
  localparam int unsigned NV = W * S;
  localparam int unsigned ROWS_W = $clog2(W + 1);
  localparam int unsigned DPI_DEFECTS = 336;
  localparam int unsigned DPI_CORR = 686;
  localparam int unsigned DPI_CARRY = 24;
  localparam longint unsigned WATCHDOG = 20_000_000;  // cycles for the whole test

  // DENSITIES in defects per thousand vertices
  localparam int unsigned NDENSITY = 10;
  localparam int unsigned DENSITY[NDENSITY] = '{5, 20, 50, 100, 200, 350, 500, 750, 900, 1000};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  jrb_qec_graph_if #(
      .W    (W),
      .S    (S),
      .NDATA(NDATA)
  )
      graph_x (), graph_z ();

  jrb_qec_graph #(
      .D   (D),
      .TYPE(TYPE_X)
  ) u_graph_x (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .graph(graph_x.graph)
  );

  jrb_qec_graph #(
      .D   (D),
      .TYPE(TYPE_Z)
  ) u_graph_z (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .graph(graph_z.graph)
  );

  always #1.5 clk = ~clk;

  // Inputs are driven and outputs sampled at the falling edge.
  longint unsigned cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $error("watchdog");
    $finish;
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %s (cycle %0d)", what, cycle);
  endfunction

  // WINDOW STIMULUS
  typedef struct {
    int unsigned rows;
    bit          down_edge;
    bit          up_edge;
    bit [NV-1:0] defects;
    int          clear_at;   // cycle after start to clear in, or -1
    string       name;
  } window_t;

  // RESULTS
  int unsigned               windows = 0;
  int unsigned               cleared = 0;
  int unsigned               time_max = 0;
  string                     time_max_name = "";
  int unsigned               passes_max = 0;
  int unsigned               passes_seen        [D_MAX+2];
  bit          [W*NDATA-1:0] held_corr          [      2];
  bit          [      S-1:0] held_carry         [      2];
  bit                        held_valid = 1'b0;
  int unsigned               last_time          [      2];
  int                        last_passes        [      2];

  // The graph's share of the specification's window-time bound for P passes,
  // two relaxation steps a cycle.
  function automatic int unsigned graph_bound(input int unsigned rows, input int unsigned passes);
    int unsigned vertices;
    vertices = rows * S;
    return 4 + (passes - 1) * (3 * vertices / 2 + 3);
  endfunction

  function automatic string defect_hex(input bit [NV-1:0] defects);
    return $sformatf("%0h", defects);
  endfunction

  task automatic drive_idle();
    graph_x.start     = 1'b0;
    graph_z.start     = 1'b0;
    graph_x.rows      = '0;
    graph_z.rows      = '0;
    graph_x.defects   = '0;
    graph_z.defects   = '0;
    graph_x.down_edge = 1'b0;
    graph_z.down_edge = 1'b0;
    graph_x.up_edge   = 1'b0;
    graph_z.up_edge   = 1'b0;
  endtask

  task automatic check_held();
    if (!held_valid) return;
    if (graph_x.corr != held_corr[0] || graph_x.carry != held_carry[0]) begin
      fail("X correction changed before the next start");
    end
    if (graph_z.corr != held_corr[1] || graph_z.carry != held_carry[1]) begin
      fail("Z correction changed before the next start");
    end
  endtask

  // one window on both graphs, compared with the model
  task automatic run_window(input window_t window);
    bit          [DPI_DEFECTS-1:0] model_defects;
    bit          [   DPI_CORR-1:0] model_corr;
    bit          [  DPI_CARRY-1:0] model_carry;
    int                            passes;
    int unsigned                   elapsed;
    int unsigned                   finish        [2];
    bit          [    W*NDATA-1:0] got_corr      [2];
    bit          [          S-1:0] got_carry     [2];
    bit                            was_cleared;

    check_held();
    graph_x.start     = 1'b1;
    graph_z.start     = 1'b1;
    graph_x.rows      = ROWS_W'(window.rows);
    graph_z.rows      = ROWS_W'(window.rows);
    graph_x.defects   = window.defects;
    graph_z.defects   = window.defects;
    graph_x.down_edge = window.down_edge;
    graph_z.down_edge = window.down_edge;
    graph_x.up_edge   = window.up_edge;
    graph_z.up_edge   = window.up_edge;
    clear             = window.clear_at == 0;
    @(negedge clk);
    drive_idle();
    clear       = 1'b0;
    elapsed     = 1;
    finish      = '{0, 0};
    was_cleared = window.clear_at == 0;

    while (!was_cleared && (finish[0] == 0 || finish[1] == 0)) begin
      if (graph_x.done && finish[0] == 0) begin
        finish[0]    = elapsed;
        got_corr[0]  = graph_x.corr;
        got_carry[0] = graph_x.carry;
      end
      if (graph_z.done && finish[1] == 0) begin
        finish[1]    = elapsed;
        got_corr[1]  = graph_z.corr;
        got_carry[1] = graph_z.carry;
      end
      if (finish[0] != 0 && finish[1] != 0) break;
      if (!graph_x.busy && finish[0] == 0) fail({"X graph idle without done: ", window.name});
      if (!graph_z.busy && finish[1] == 0) fail({"Z graph idle without done: ", window.name});
      if (!graph_x.busy && !graph_z.busy) return;
      if (int'(elapsed) == window.clear_at) begin
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        was_cleared = 1'b1;
        if (graph_x.busy || graph_z.busy) fail("busy after clear");
      end else begin
        @(negedge clk);
        elapsed++;
      end
    end

    if (was_cleared) begin
      cleared++;
      held_valid = 1'b0;
      return;
    end

    // the model, type by type
    model_defects = '0;
    model_defects[NV-1:0] = window.defects;
    for (int t = 0; t < 2; t++) begin
      passes = qm_dpi_decode_window_type(
          D,
          t,
          window.rows,
          window.down_edge,
          window.up_edge,
          model_defects,
          model_corr,
          model_carry
      );
      if (passes < 1) begin
        fail($sformatf("model refused window %s", window.name));
        continue;
      end
      if (got_corr[t] != model_corr[W*NDATA-1:0] || got_carry[t] != model_carry[S-1:0]) begin
        fail($sformatf(
             "%s: D %0d type %0d rows %0d down %0d up %0d defects %s: corr %0h carry %0h expected corr %0h carry %0h",
             window.name,
             D,
             t,
             window.rows,
             window.down_edge,
             window.up_edge,
             defect_hex(
                 window.defects
             ),
             got_corr[t],
             got_carry[t],
             model_corr[W*NDATA-1:0],
             model_carry[S-1:0]
             ));
      end
      if (passes > int'(D)) begin
        fail($sformatf("%s: %0d passes at type %0d, above D", window.name, passes, t));
      end
      if (finish[t] > graph_bound(window.rows, passes)) begin
        fail($sformatf(
             "%s: window time %0d above %0d for %0d passes (type %0d, rows %0d)",
             window.name,
             finish[t],
             graph_bound(
                 window.rows, passes
             ),
             passes,
             t,
             window.rows
             ));
      end
      if (finish[t] > time_max) begin
        time_max = finish[t];
        time_max_name =
            $sformatf("%s type %0d rows %0d passes %0d", window.name, t, window.rows, passes);
      end
      if (passes > int'(passes_max)) passes_max = passes;
      last_time[t]   = finish[t];
      last_passes[t] = passes;
      passes_seen[passes]++;
    end
    windows++;
    held_corr  = got_corr;
    held_carry = got_carry;
    held_valid = 1'b1;

    // either graph may still be in its done cycle
    @(negedge clk);
  endtask

  // GEOMETRY OF ONE TYPE, for the directed patterns
  int stab_qubit[S][4];
  int qubit_stab[NDATA][2];
  bit interior[S];  // no data-qubit edge to the boundary

  task automatic build_geometry(input int unsigned stab_type);
    for (int s = 0; s < int'(S); s++) begin
      for (int k = 0; k < 4; k++) stab_qubit[s][k] = qec_stab_qubit(D, stab_type, s, k);
    end
    for (int q = 0; q < int'(NDATA); q++) begin
      for (int k = 0; k < 2; k++) qubit_stab[q][k] = qec_qubit_stab(D, stab_type, q, k);
    end
    for (int s = 0; s < int'(S); s++) begin
      interior[s] = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (stab_qubit[s][k] < 0 || qubit_stab[stab_qubit[s][k]][1] < 0) interior[s] = 1'b0;
      end
    end
  endtask

  // graph neighbors of vertex v in a window of the given rows
  function automatic void neighbors(input int unsigned v, input int unsigned rows,
                                    output int list[6], output int count);
    int unsigned r;
    int unsigned s;
    r = v / S;
    s = v % S;
    count = 0;
    for (int k = 0; k < 4; k++) begin
      int q;
      int other;
      q = stab_qubit[s][k];
      if (q < 0) continue;
      other = (qubit_stab[q][0] == int'(s)) ? qubit_stab[q][1] : qubit_stab[q][0];
      if (other >= 0) begin
        list[count] = r * S + other;
        count++;
      end
    end
    if (r > 0) begin
      list[count] = v - S;
      count++;
    end
    if (r + 1 < rows) begin
      list[count] = v + S;
      count++;
    end
  endfunction

  // A long induced path over interior vertices from the lowest interior id,
  // by randomized depth-first search with a step budget.
  function automatic void long_path(input int unsigned rows, input int unsigned budget,
                                    output int best[$]);
    int path[$];
    int tried[$];
    int offset[$];
    bit on_path[NV];
    int steps;
    int start;
    best  = {};
    start = -1;
    for (int v = 0; v < int'(rows * S); v++) begin
      if (interior[v%S]) begin
        start = v;
        break;
      end
    end
    if (start < 0) return;
    on_path = '{default: 0};
    on_path[start] = 1'b1;
    path = {start};
    tried = {0};
    offset = {$urandom_range(0, 5)};
    steps = 0;
    while (path.size() > 0 && steps < int'(budget)) begin
      int list[6];
      int count;
      int level;
      bit extended;
      steps++;
      level = path.size() - 1;
      neighbors(path[level], rows, list, count);
      extended = 1'b0;
      while (tried[level] < count && !extended) begin
        int n;
        int n_list  [6];
        int n_count;
        bit touches;
        n = list[(tried[level]+offset[level])%count];
        tried[level]++;
        if (!interior[n%S] || on_path[n]) continue;
        neighbors(n, rows, n_list, n_count);
        touches = 1'b0;
        for (int j = 0; j < n_count; j++) begin
          if (on_path[n_list[j]] && n_list[j] != path[level]) touches = 1'b1;
        end
        if (touches) continue;
        path.push_back(n);
        tried.push_back(0);
        offset.push_back($urandom_range(0, 5));
        on_path[n] = 1'b1;
        extended   = 1'b1;
      end
      if (path.size() > best.size()) best = path;
      if (!extended) begin
        on_path[path[level]] = 1'b0;
        void'(path.pop_back());
        void'(tried.pop_back());
        void'(offset.pop_back());
      end
    end
  endfunction

  // RANDOM WINDOWS
  function automatic window_t random_window(input int unsigned index);
    window_t     window;
    int unsigned density;
    window.rows = ($urandom_range(0, 1) == 0) ? W : $urandom_range(1, W);
    window.down_edge = $urandom_range(0, 1);
    window.up_edge = $urandom_range(0, 1);
    density = DENSITY[$urandom_range(0, NDENSITY-1)];
    window.defects = '0;
    for (int v = 0; v < int'(window.rows * S); v++) begin
      window.defects[v] = $urandom_range(0, 999) < density;
    end
    window.clear_at = ($urandom_range(0, 39) == 0) ? $urandom_range(0, 40) : -1;
    window.name = $sformatf("random %0d density %0d/1000", index, density);
    return window;
  endfunction

  task automatic run_random(input int unsigned count);
    window_t window;

    // empty, single defects and full windows at every height
    for (int unsigned rows = 1; rows <= W; rows++) begin
      window = '{
          rows: rows,
          down_edge: rows % 2,
          up_edge: rows % 3 == 0,
          defects: '0,
          clear_at: -1,
          name: "empty"
      };
      run_window(window);
      window.defects = '0;
      window.defects[$urandom_range(0, rows*S-1)] = 1'b1;
      window.name = "single";
      run_window(window);
      for (int unsigned v = 0; v < rows * S; v++) window.defects[v] = 1'b1;
      window.name = "all ones";
      run_window(window);
    end

    for (int unsigned index = 0; index < count; index++) begin
      window = random_window(index);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      run_window(window);

      // reset in mid-window, once
      if (index == count / 2) begin
        window = random_window(index);
        window.clear_at = -1;
        fork
          run_window(window);
          begin
            repeat (3) @(negedge clk);
            rst_n = 1'b0;
          end
        join_any
        disable fork;
        drive_idle();
        repeat (2) @(negedge clk);
        if (graph_x.busy || graph_z.busy || graph_x.done || graph_z.done) begin
          fail("busy or done in reset");
        end
        rst_n = 1'b1;
        held_valid = 1'b0;
        window = random_window(index + 1);
        window.clear_at = -1;
        run_window(window);
      end
    end
  endtask

  // WORST CASES
  function automatic void report_last(input string name);
    $display(
        "%s: X %0d cycles (%0d relaxation steps) in %0d passes, Z %0d cycles (%0d relaxation steps) in %0d passes",
        name, last_time[0], 2 * last_time[0], last_passes[0], last_time[1], 2 * last_time[1],
        last_passes[1]);
  endfunction

  task automatic run_worst();
    window_t window;
    int      path    [$];
    string   lengths;

    // every vertex a defect
    for (int flags = 0; flags < 4; flags++) begin
      window = '{
          rows: W,
          down_edge: flags[0],
          up_edge: flags[1],
          defects: '0,
          clear_at: -1,
          name: $sformatf("all ones flags %0d", flags)
      };
      for (int unsigned v = 0; v < NV; v++) window.defects[v] = 1'b1;
      run_window(window);
      report_last(window.name);
    end

    // long paths away from the spatial boundary of each type's graph, both
    // parities, every flag setting
    for (int stab_type = 0; stab_type < 2; stab_type++) begin
      build_geometry(stab_type);
      for (int seed = 0; seed < 6; seed++) begin
        long_path(W, 50000, path);
        lengths = {lengths, $sformatf(" %0d", path.size())};
        for (int trim = 0; trim < 2; trim++) begin
          for (int flags = 0; flags < 4; flags++) begin
            window = '{
                rows: W,
                down_edge: flags[0],
                up_edge: flags[1],
                defects: '0,
                clear_at: -1,
                name:
                $sformatf(
                    "type %0d path %0d length %0d flags %0d",
                    stab_type,
                    seed,
                    path.size
                    () -
                    trim,
                    flags
                )
            };
            for (int i = 0; i < path.size() - trim; i++) window.defects[path[i]] = 1'b1;
            run_window(window);
            report_last(window.name);
          end
        end
      end
    end
    $display("worst: path lengths%s", lengths);

    // dense random windows at full height
    for (int index = 0; index < 40; index++) begin
      window = random_window(index);
      window.rows = W;
      window.clear_at = -1;
      for (int unsigned v = 0; v < NV; v++) window.defects[v] = $urandom_range(0, 99) < 60;
      window.name = $sformatf("dense %0d", index);
      run_window(window);
    end
  endtask

  // TEST
  initial begin
    string       test;
    int unsigned count;

    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("WINDOWS=%d", count)) count = (D == 3) ? 5000 : (D == 5) ? 3000 : 1000;
    passes_seen = '{default: 0};
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test)
      "random": run_random(count);
      "worst":  run_worst();
      default:  fail({"unknown test ", test});
    endcase

    $display(
        "windows %0d (cleared %0d), passes up to %0d, window time up to %0d cycles, %0d relaxation steps at two a cycle (%s)",
        windows, cleared, passes_max, time_max, 2 * time_max, time_max_name);
    for (int p = 1; p <= int'(D); p++) $display("  %0d passes: %0d decodes", p, passes_seen[p]);
    if (windows == 0) fail("no window decoded");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
