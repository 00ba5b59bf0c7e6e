// Two-qubit algebra bench: sequences, recoveries, rate, flush and reset against the model.
module tb_cliff2;
  import jrb_pkg::*;
  import jrb_model_dpi::*;

  localparam int unsigned MAX_AHEAD = 3;  // shots issued and not yet finished
  localparam int unsigned REC_EXTRA = 2;  // recovery tail beyond a Clifford's latency, cycles
  localparam longint WATCHDOG = 400000;

  // SHOT RECORD
  class shot_c;
    int unsigned             id;
    logic        [NPAIR-1:0] mask;
    int                      seq_idx;
    int                      len_idx;
    int                      length;
    bit                      ilv_en;
    int                      ilv_idx;
    logic        [     63:0] seed;
    int                      cliffs   [NPAIR] [$];
    int                      recovery [NPAIR];
    bit                      done     [NPAIR];
    longint                  first_out[NPAIR];
    longint                  rec_out  [NPAIR];

    function void predict();
      int unsigned s0, s1, s2, s3;
      chandle lane;
      for (int g = 0; g < NPAIR; g++) begin
        cliffs[g].delete();
        done[g] = !mask[g];
        first_out[g] = -1;
        if (!mask[g]) continue;
        jrb_block_state(seed[31:0], seed[63:32], g, len_idx, seq_idx, s0, s1, s2, s3);
        lane = jrb_lane_new(1, s0, s1, s2, s3);
        for (int i = 0; i < length; i++) cliffs[g].push_back(jrb_lane_next(lane));
        jrb_lane_free(lane);
        recovery[g] = jrb_recovery(1, int'(ilv_en), ilv_idx, length, seed[31:0], seed[63:32], g,
                                   len_idx, seq_idx);
      end
    endfunction

    function bit finished();
      foreach (done[g]) if (!done[g]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  typedef struct {
    shot_c shot;
    int    idx;
    bit    last;
  } item_t;

  logic clk;
  logic rst_n;

  jrb_flush_if flush_bus ();
  jrb_idx_if idx_bus ();
  jrb_cliff_if cliff_bus ();

  jrb_cliff2 u_cliff2 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush_bus.dst),
      .idx  (idx_bus.dst),
      .cliff(cliff_bus.src)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TEST STATE
  string test_name;
  int errors;
  longint cycle;
  shot_c plan[$];  // shots still to issue
  shot_c issued[$];  // shots issued and not finished
  item_t drive[NPAIR][$];  // items still to present, per lane
  item_t expect_out[NPAIR][$];  // outputs still due, per lane
  int product[NPAIR];  // model product of the observed sequence
  int next_id;
  int valid_pct;
  int credit_delay;  // 0: random credit return
  int credit_pct;
  int outputs_checked;
  int recoveries_checked;
  int recoveries_due;
  bit probe_mode;  // offer a single-qubit item on lane 0
  shot_c finished_shots[$];
  int tail_flushes;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    $error("%s", text);
  endtask

  function automatic shot_c make_shot(logic [NPAIR-1:0] mask, int length, bit ilv_en, int ilv_idx);
    shot_c shot = new();
    shot.mask    = mask;
    shot.seq_idx = $urandom_range(0, 255);
    shot.len_idx = $urandom_range(0, 15);
    shot.length  = length;
    shot.ilv_en  = ilv_en;
    shot.ilv_idx = ilv_idx;
    shot.seed    = {$urandom, $urandom};
    return shot;
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 9);
    return pick < 2 ? 1 : pick < 4 ? $urandom_range(2, 4) : $urandom_range(5, 80);
  endfunction

  function automatic logic [NPAIR-1:0] random_mask();
    logic [NPAIR-1:0] mask;
    mask = NPAIR'($urandom);
    if (mask == '0 || $urandom_range(0, 2) == 0) mask = '1;
    return mask;
  endfunction

  task automatic add_random_shots(int count);
    for (int s = 0; s < count; s++) begin
      bit ilv_en;
      int ilv_idx;
      ilv_en  = $urandom_range(0, 1);
      ilv_idx = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, NC2 - 1);
      plan.push_back(make_shot(random_mask(), random_length(), ilv_en, ilv_idx));
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // SHOT ISSUE
  function automatic void issue_shot();
    automatic shot_c shot = plan.pop_front();
    shot.id = next_id % 8;
    next_id++;
    shot.predict();
    issued.push_back(shot);
    for (int g = 0; g < NPAIR; g++) begin
      if (!shot.mask[g]) continue;
      for (int i = 0; i < shot.length; i++) begin
        drive[g].push_back('{shot: shot, idx: shot.cliffs[g][i], last: i == shot.length - 1});
        expect_out[g].push_back('{shot: shot, idx: shot.cliffs[g][i], last: 1'b0});
      end
      expect_out[g].push_back('{shot: shot, idx: shot.recovery[g], last: 1'b1});
      recoveries_due++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && plan.size() != 0 && issued.size() < MAX_AHEAD) issue_shot();
  end

  function automatic void present(int g);
    automatic item_t item = drive[g][0];
    idx_bus.valid[g]        <= 1'b1;
    idx_bus.data[g].shot_id <= SHOTID_W'(item.shot.id);
    idx_bus.data[g].mode    <= MODE_RB2;
    idx_bus.data[g].idx     <= CIDX_W'(item.idx);
    idx_bus.data[g].last    <= item.last;
    idx_bus.data[g].ilv_en  <= item.shot.ilv_en;
    idx_bus.data[g].ilv_idx <= CIDX_W'(item.shot.ilv_idx);
  endfunction

  // INDEX DRIVER
  // An offered item stays until it is taken; a flush withdraws the items it drops.
  always @(posedge clk) begin
    if (!rst_n) begin
      idx_bus.valid <= '0;
    end else begin
      for (int g = 0; g < NPAIR; g++) begin
        if (idx_bus.valid[g] && idx_bus.ready[g]) begin
          if (g == 0 && probe_mode) fail("single-qubit item taken");
          else void'(drive[g].pop_front());
        end
      end
      for (int g = 0; g < NPAIR; g++) begin
        automatic bit hold = idx_bus.valid[g] && !idx_bus.ready[g] && !flush_bus.flush;
        if (g == 0 && probe_mode) begin
          idx_bus.valid[g]        <= 1'b1;
          idx_bus.data[g].shot_id <= '0;
          idx_bus.data[g].mode    <= MODE_RB1;
          idx_bus.data[g].idx     <= CIDX_W'($urandom_range(0, NC1 - 1));
          idx_bus.data[g].last    <= 1'b0;
          idx_bus.data[g].ilv_en  <= 1'b0;
          idx_bus.data[g].ilv_idx <= '0;
        end else if (drive[g].size() != 0 && (hold || $urandom_range(0, 99) < valid_pct)) begin
          present(g);
        end else begin
          idx_bus.valid[g] <= 1'b0;
        end
      end
    end
  end

  // Lanes without a pair are never offered anything.
  initial begin
    for (int g = NPAIR; g < NQ; g++) begin
      idx_bus.valid[g]    = 1'b0;
      idx_bus.data[g]     = '0;
      cliff_bus.credit[g] = 1'b0;
    end
  end

  // CREDIT SINK AND SCOREBOARD
  longint credit_due[NPAIR][$];
  int owed[NPAIR];

  task automatic check_output(int g, cliff_t data);
    item_t want;
    if (expect_out[g].size() == 0) begin
      fail($sformatf("lane %0d: unexpected output %p", g, data));
      return;
    end
    want = expect_out[g].pop_front();
    if (int'(data.shot_id) != want.shot.id || int'(data.idx) != want.idx
        || data.last != want.last || data.ilv != (want.shot.ilv_en && !want.last)) begin
      fail($sformatf(
           "lane %0d: got shot %0d idx %0d ilv %0d last %0d, want shot %0d idx %0d last %0d",
           g,
           data.shot_id,
           data.idx,
           data.ilv,
           data.last,
           want.shot.id,
           want.idx,
           want.last
           ));
    end
    outputs_checked++;
    if (want.shot.first_out[g] < 0) want.shot.first_out[g] = cycle;
    if (!data.last) begin
      automatic int folded = int'(data.idx);
      if (data.ilv) folded = jrb_c2_mul(want.shot.ilv_idx, folded);
      product[g] = jrb_c2_mul(folded, product[g]);
    end else begin
      if (jrb_c2_mul(int'(data.idx), product[g]) != 0) begin
        fail($sformatf(
             "lane %0d: recovery %0d times shot %0d is not the identity", g, data.idx, want.shot.id
             ));
      end
      product[g] = 0;
      recoveries_checked++;
      want.shot.rec_out[g] = cycle;
      want.shot.done[g] = 1'b1;
      if (want.shot.finished()) begin
        for (int i = 0; i < issued.size(); i++) begin
          if (issued[i] == want.shot) begin
            issued.delete(i);
            break;
          end
        end
        finished_shots.push_back(want.shot);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cliff_bus.credit[NPAIR-1:0] <= '0;
      for (int g = 0; g < NPAIR; g++) begin
        credit_due[g].delete();
        owed[g] = 0;
      end
    end else begin
      for (int g = 0; g < NPAIR; g++) begin
        if (cliff_bus.valid[g]) begin
          check_output(g, cliff_bus.data[g]);
          if (credit_delay > 0) credit_due[g].push_back(cycle + credit_delay);
          else owed[g]++;
        end
        if (credit_delay > 0) begin
          automatic bit send = credit_due[g].size() != 0 && credit_due[g][0] <= cycle + 1;
          cliff_bus.credit[g] <= send;
          if (send) void'(credit_due[g].pop_front());
        end else begin
          automatic bit send = owed[g] != 0 && $urandom_range(0, 99) < credit_pct;
          cliff_bus.credit[g] <= send;
          if (send) owed[g]--;
        end
      end
    end
  end

  // FLUSH
  function automatic void keep_shot_items(ref item_t items[$], input shot_c shot);
    item_t kept_items[$];
    foreach (items[i]) if (items[i].shot == shot) kept_items.push_back(items[i]);
    items = kept_items;
  endfunction

  function automatic void drop_shot_items(ref item_t items[$], input shot_c shot);
    item_t kept_items[$];
    foreach (items[i]) if (items[i].shot != shot) kept_items.push_back(items[i]);
    items = kept_items;
  endfunction

  // The flush keeps the oldest unfinished shot, or none. The driver withdraws the dropped
  // shots within the flush cycle; their expected outputs go after the outputs of that cycle.
  task automatic flush_now(bit keep);
    shot_c kept_shot;
    shot_c dropped[$];
    @(posedge clk);
    kept_shot = (keep && issued.size() != 0) ? issued[0] : null;
    flush_bus.flush      <= 1'b1;
    flush_bus.keep_valid <= kept_shot != null;
    flush_bus.keep_id    <= kept_shot != null ? SHOTID_W'(kept_shot.id) : '0;
    #1;
    foreach (issued[i]) if (issued[i] != kept_shot) dropped.push_back(issued[i]);
    issued.delete();
    if (kept_shot != null) issued.push_back(kept_shot);
    for (int g = 0; g < NPAIR; g++) keep_shot_items(drive[g], kept_shot);
    @(posedge clk);
    #1;
    flush_bus.flush      <= 1'b0;
    flush_bus.keep_valid <= 1'b0;
    foreach (dropped[i]) begin
      for (int g = 0; g < NPAIR; g++) begin
        if (dropped[i].mask[g] && !dropped[i].done[g]) recoveries_due--;
        drop_shot_items(expect_out[g], dropped[i]);
      end
    end
    for (int g = 0; g < NPAIR; g++) begin
      if (kept_shot == null || !kept_shot.mask[g] || kept_shot.done[g]) product[g] = 0;
    end
    $display("flush at cycle %0d, %s, %0d shots dropped", cycle, kept_shot != null ? $sformatf
             ("keeping shot %0d", kept_shot.id) : "keeping none", dropped.size());
  endtask

  // RESET
  task automatic reset_now(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    for (int g = 0; g < NPAIR; g++) begin
      foreach (expect_out[g][i]) if (expect_out[g][i].last) recoveries_due--;
      drive[g].delete();
      expect_out[g].delete();
      product[g] = 0;
    end
    issued.delete();
    rst_n <= 1'b1;
    // offer a Clifford in the first cycle out of reset
    add_random_shots(1);
    issue_shot();
    for (int g = 0; g < NPAIR; g++) begin
      if (drive[g].size() != 0) present(g);
    end
    $display("reset released at cycle %0d", cycle);
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while ((plan.size() != 0 || issued.size() != 0) && cycle - start < limit) @(posedge clk);
    repeat (20) @(posedge clk);
    if (plan.size() != 0 || issued.size() != 0) fail("traffic did not finish");
  endtask

  // RATE
  task automatic report_rate();
    real worst;
    worst = 2.0;
    foreach (finished_shots[i]) begin
      automatic shot_c shot = finished_shots[i];
      for (int g = 0; g < NPAIR; g++) begin
        longint span;
        real rate;
        if (!shot.mask[g] || shot.length < LEN_MAX) continue;
        span = shot.rec_out[g] - shot.first_out[g] + 1;
        rate = real'(shot.length + 1) / real'(span - REC_EXTRA);
        $display(
            "rate: shot %0d lane %0d ilv %0d: %0d Cliffords in %0d cycles, %.4f a cycle (%.4f without the %0d-cycle recovery tail)",
            shot.id, g, shot.ilv_en, shot.length + 1, span, real'(shot.length + 1) / real'(span),
            rate, REC_EXTRA);
        if (rate < worst) worst = rate;
      end
    end
    if (worst > 1.5) fail("no length-4096 sequence was measured");
    else if (worst < 1.0) fail($sformatf("sustained rate %.4f is below one a cycle", worst));
    else $display("sustained rate: %.4f Cliffords a cycle per lane", worst);
  endtask

  // TESTS
  task automatic run_seq();
    valid_pct = 85;
    credit_delay = 0;
    credit_pct = 70;
    // A single-qubit item on a pair lane is never taken.
    probe_mode = 1'b1;
    repeat (40) @(posedge clk);
    probe_mode = 1'b0;
    plan.push_back(make_shot('1, 1, 1'b0, 0));
    plan.push_back(make_shot('1, 1, 1'b1, 0));
    plan.push_back(make_shot('1, 1, 1'b1, $urandom_range(1, NC2 - 1)));
    plan.push_back(make_shot('1, LEN_MAX, 1'b0, 0));
    plan.push_back(make_shot('1, LEN_MAX, 1'b1, 0));
    plan.push_back(make_shot('1, LEN_MAX, 1'b1, NC2 - 1));
    add_random_shots(40);
    plan.push_back(make_shot('1, 1, 1'b1, $urandom_range(1, NC2 - 1)));
    wait_idle(WATCHDOG);
  endtask

  task automatic run_rate();
    valid_pct = 100;
    // the emitter frees an input entry two cycles after it arrives
    if (!$value$plusargs("CREDIT_DELAY=%d", credit_delay)) credit_delay = 2;
    plan.push_back(make_shot('1, LEN_MAX, 1'b0, 0));
    plan.push_back(make_shot('1, LEN_MAX, 1'b1, $urandom_range(1, NC2 - 1)));
    plan.push_back(make_shot('1, LEN_MAX, 1'b1, 0));
    wait_idle(WATCHDOG);
    report_rate();
  endtask

  task automatic run_flush();
    valid_pct = 80;
    credit_delay = 0;
    credit_pct = 60;
    for (int round = 0; round < 12; round++) begin
      add_random_shots(6);
      repeat ($urandom_range(5, 150)) @(posedge clk);
      flush_now(round % 3 != 2);
      // shots issued after the flush must stay exact
      add_random_shots(2);
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end
    // Short shots keep recoveries in the tail often, so that flushes meet them there.
    valid_pct  = 95;
    credit_pct = 90;
    for (int round = 0; round < 200; round++) begin
      for (int s = 0; s < 4; s++) begin
        plan.push_back(
            make_shot(
            random_mask(), $urandom_range(1, 3), $urandom_range(0, 1), $urandom_range(0, NC2 - 1)));
      end
      repeat ($urandom_range(2, 25)) @(posedge clk);
      flush_now(round % 3 != 2);
    end
    wait_idle(WATCHDOG);
    $display("flushes that met a recovery in the tail: %0d", tail_flushes);
    if (tail_flushes == 0) fail("no flush met a recovery in the tail");
  endtask

  // Count flushes that meet a recovery of a dropped shot in the tail (white-box cover).
  always @(posedge clk) begin
    if (rst_n && flush_bus.flush) begin
      if (u_cliff2.g_lane[0].g_pair.u_lane.t2_valid && u_cliff2.g_lane[0].g_pair.u_lane.t2_drop
          || u_cliff2.g_lane[1].g_pair.u_lane.t2_valid && u_cliff2.g_lane[1].g_pair.u_lane.t2_drop
          || u_cliff2.g_lane[2].g_pair.u_lane.t2_valid && u_cliff2.g_lane[2].g_pair.u_lane.t2_drop
          || u_cliff2.g_lane[3].g_pair.u_lane.t2_valid && u_cliff2.g_lane[3].g_pair.u_lane.t2_drop) begin
        tail_flushes++;
      end
    end
  end

  task automatic run_reset();
    valid_pct = 90;
    credit_delay = 0;
    credit_pct = 80;
    for (int round = 0; round < 8; round++) begin
      add_random_shots(5);
      repeat ($urandom_range(10, 200)) @(posedge clk);
      reset_now($urandom_range(1, 4));
    end
    add_random_shots(4);
    wait_idle(WATCHDOG);
  endtask

  // Ready and valid stay low while in reset, and every output is known after it.
  always @(posedge clk) begin
    if (!rst_n && (idx_bus.ready[NPAIR-1:0] != '0)) fail("ready while in reset");
    if (!rst_n && (cliff_bus.valid != '0)) fail("output while in reset");
    if (rst_n && ($isunknown(idx_bus.ready) || $isunknown(cliff_bus.valid))) begin
      fail("unknown handshake after reset");
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    outputs_checked = 0;
    recoveries_checked = 0;
    recoveries_due = 0;
    tail_flushes = 0;
    probe_mode = 1'b0;
    product = '{default: 0};
    flush_bus.abort = 1'b0;
    flush_bus.flush = 1'b0;
    flush_bus.keep_valid = 1'b0;
    flush_bus.keep_id = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    case (test_name)
      "seq":   run_seq();
      "rate":  run_rate();
      "flush": run_flush();
      "reset": run_reset();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    $display("outputs checked: %0d, recoveries checked: %0d of %0d", outputs_checked,
             recoveries_checked, recoveries_due);
    if (recoveries_checked == 0 || recoveries_checked != recoveries_due) begin
      fail("recoveries missing");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 3 * WATCHDOG);
    fail("watchdog");
    $finish;
  end

endmodule
