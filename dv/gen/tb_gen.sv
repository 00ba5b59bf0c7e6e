// Generation bench: randomizer and the single-qubit or two-qubit algebra against the reference model.
module tb_gen #(
    parameter bit PAIRS = 1'b0  // two-qubit RB through jrb_cliff2
);
  import jrb_pkg::*;
  import jrb_model_dpi::*;
  import jrb_gen_pkg::*;

  localparam int unsigned MAX_AHEAD = 3;  // shots issued and not yet finished
  localparam int unsigned NGROUP = PAIRS ? NPAIR : NQ;
  localparam mode_e MODE = PAIRS ? MODE_RB2 : MODE_RB1;
  localparam int unsigned NCLIFF = PAIRS ? NC2 : NC1;
  localparam logic [NQ-1:0] ALL_GROUPS = NQ'((1 << NGROUP) - 1);
  // Two-qubit recoveries leave the loop through the inverse and index stages.
  localparam int unsigned RECOVERY_TAIL = PAIRS ? 2 : 0;

  logic clk;
  logic rst_n;

  jrb_rcmd_if rcmd_bus ();
  jrb_flush_if flush_bus ();
  jrb_idx_if idx_bus ();
  jrb_cliff_if cliff_bus ();

  jrb_rand u_rand (
      .clk  (clk),
      .rst_n(rst_n),
      .rcmd (rcmd_bus.dst),
      .flush(flush_bus.dst),
      .idx  (idx_bus.src)
  );

  if (PAIRS) begin : g_pairs
    jrb_cliff2 u_cliff2 (
        .clk  (clk),
        .rst_n(rst_n),
        .flush(flush_bus.dst),
        .idx  (idx_bus.dst),
        .cliff(cliff_bus.src)
    );
  end else begin : g_single
    jrb_cliff1 u_cliff1 (
        .clk  (clk),
        .rst_n(rst_n),
        .flush(flush_bus.dst),
        .idx  (idx_bus.dst),
        .cliff(cliff_bus.src)
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TEST STATE
  string test_name;
  int errors;
  longint cycle;
  shot_c plan[$];  // shots still to send
  shot_c issued[$];  // shots sent and not finished
  shot_c pending[NQ][$];  // per group, in order
  int position[NQ];
  longint first_cycle[NQ];
  longint last_random_cycle[NQ];
  int shots_checked;
  int rate_checked;
  real rate_min;
  bit measure_rate;
  bit prompt_credit;
  int credit_pct;
  int valid_pct;
  int owed[NQ];
  int next_id;
  bit hold_issue;
  bit probing;
  bit in_reset;  // leads rst_n by one cycle so that a command meets the first cycle out of reset
  bit flush_cycle;
  bit flush_keep_valid;
  int flush_keep_id;

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    $error("%s", text);
  endtask

  function automatic shot_c make_shot(bit new_block, logic [NQ-1:0] mask, int seq_idx, int len_idx,
                                      int length, bit ilv_en, int ilv_idx, logic [63:0] seed);
    shot_c shot = new();
    shot.new_block = new_block;
    shot.mode      = MODE;
    shot.mask      = mask & ALL_GROUPS;
    shot.seq_idx   = seq_idx;
    shot.len_idx   = len_idx;
    shot.length    = length;
    shot.ilv_en    = ilv_en;
    shot.ilv_idx   = ilv_idx;
    shot.seed      = seed;
    return shot;
  endfunction

  // PLAN
  task automatic add_block(int shots, logic [NQ-1:0] mask, int seq_idx, int len_idx, int length,
                           bit ilv_en, int ilv_idx, logic [63:0] seed);
    for (int s = 0; s < shots; s++) begin
      plan.push_back(make_shot(s == 0, mask, seq_idx, len_idx, length, ilv_en, ilv_idx, seed));
    end
  endtask

  task automatic add_random_blocks(int blocks, int max_length);
    for (int b = 0; b < blocks; b++) begin
      logic [NQ-1:0] mask;
      logic [63:0] seed;
      int length;
      int pick;
      mask = NQ'($urandom) & ALL_GROUPS;
      if ($urandom_range(0, 3) == 0 || mask == 0) mask = ALL_GROUPS;
      seed = {$urandom, $urandom};
      pick = $urandom_range(0, 9);
      length = pick == 0 ? 1 :
          pick == 1 ? 2 : pick < 4 ? $urandom_range(3, 8) : $urandom_range(1, max_length);
      add_block($urandom_range(1, 3), mask, $urandom_range(0, 255), $urandom_range(0, 15), length,
                $urandom_range(0, 1), $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, NCLIFF - 1),
                seed);
    end
  endtask

  // COMMAND DRIVER
  always @(posedge clk) begin
    if (in_reset) begin
      // Offer a command that the randomizer must not take while in reset.
      probing <= !rst_n && test_name == "reset";
      rcmd_bus.valid <= !rst_n && test_name == "reset";
    end else begin
      probing <= 1'b0;
      if ((rcmd_bus.valid && rcmd_bus.ready) || probing) begin
        rcmd_bus.valid <= 1'b0;
      end
      if ((!rcmd_bus.valid || rcmd_bus.ready || probing) && !hold_issue && plan.size() != 0
          && issued.size() < MAX_AHEAD && $urandom_range(
              0, 99
          ) < valid_pct) begin
        automatic shot_c shot = plan.pop_front();
        shot.id = next_id % 8;
        next_id++;
        shot.predict();
        issued.push_back(shot);
        for (int g = 0; g < NQ; g++) if (shot.mask[g]) pending[g].push_back(shot);
        rcmd_bus.valid         <= 1'b1;
        rcmd_bus.cmd.shot_id   <= SHOTID_W'(shot.id);
        rcmd_bus.cmd.new_block <= shot.new_block;
        rcmd_bus.cmd.mode      <= shot.mode;
        rcmd_bus.cmd.mask      <= shot.mask;
        rcmd_bus.cmd.seed      <= shot.seed;
        rcmd_bus.cmd.seq_idx   <= SEQ_W'(shot.seq_idx);
        rcmd_bus.cmd.len_idx   <= LENIDX_W'(shot.len_idx);
        rcmd_bus.cmd.length    <= LEN_W'(shot.length);
        rcmd_bus.cmd.ilv_en    <= shot.ilv_en;
        rcmd_bus.cmd.ilv_idx   <= CIDX_W'(shot.ilv_idx);
      end
    end
  end

  // CREDIT SINK
  // A prompt sink returns each credit two cycles after its Clifford, as the emitter does.
  logic [NQ-1:0] credit_delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      cliff_bus.credit <= '0;
      credit_delay <= '0;
      owed = '{default: 0};
    end else begin
      credit_delay <= cliff_bus.valid;
      for (int g = 0; g < NQ; g++) begin
        if (prompt_credit) begin
          cliff_bus.credit[g] <= credit_delay[g];
        end else begin
          if (owed[g] != 0 && $urandom_range(0, 99) < credit_pct) begin
            cliff_bus.credit[g] <= 1'b1;
            owed[g]--;
          end else begin
            cliff_bus.credit[g] <= 1'b0;
          end
          if (cliff_bus.valid[g]) owed[g]++;
        end
      end
    end
  end

  // SCOREBOARD
  function automatic bit kept(int id);
    return flush_keep_valid && id == flush_keep_id;
  endfunction

  task automatic check_item(int g, cliff_t item);
    shot_c shot;
    int expected;
    if (flush_cycle && !kept(int'(item.shot_id))) return;
    if (pending[g].size() == 0) begin
      fail($sformatf("group %0d: unexpected item shot %0d idx %0d", g, item.shot_id, item.idx));
      return;
    end
    shot = pending[g][0];
    if (int'(item.shot_id) != shot.id) begin
      fail($sformatf("group %0d: shot id %0d, expected %0d", g, item.shot_id, shot.id));
    end
    if (position[g] == 0) first_cycle[g] = cycle;
    if (position[g] < shot.length) begin
      expected = shot.cliffs[g][position[g]];
      if (item.last || int'(item.idx) != expected || item.ilv != shot.ilv_en) begin
        fail($sformatf(
             "group %0d shot %0d item %0d: idx %0d ilv %0d last %0d, expected idx %0d ilv %0d",
             g,
             shot.id,
             position[g],
             item.idx,
             item.ilv,
             item.last,
             expected,
             shot.ilv_en
             ));
      end
      last_random_cycle[g] = cycle;
      position[g]++;
    end else begin
      if (!item.last || item.ilv || int'(item.idx) != shot.recovery[g]) begin
        fail($sformatf(
             "group %0d shot %0d recovery: idx %0d ilv %0d last %0d, expected %0d",
             g,
             shot.id,
             item.idx,
             item.ilv,
             item.last,
             shot.recovery[g]
             ));
      end
      if (measure_rate) begin
        longint span = cycle - first_cycle[g] + 1;
        longint random_span = last_random_cycle[g] - first_cycle[g] + 1;
        real rate = real'(shot.length + 1) / real'(span - RECOVERY_TAIL);
        $display(
            "rate: group %0d shot %0d ilv %0d G %0d: %0d Cliffords in %0d cycles, %0.4f per cycle without the %0d-cycle recovery tail",
            g, shot.id, shot.ilv_en, shot.ilv_idx, shot.length + 1, span, rate, RECOVERY_TAIL);
        if (random_span > shot.length)
          fail($sformatf(
               "group %0d: %0d random Cliffords took %0d cycles", g, shot.length, random_span));
        if (span > shot.length + 1 + RECOVERY_TAIL)
          fail($sformatf(
               "group %0d: recovery %0d cycles after the first Clifford, expected %0d",
               g,
               span - 1,
               shot.length + RECOVERY_TAIL
               ));
        if (rate < rate_min) rate_min = rate;
        rate_checked++;
      end
      shot.done[g] = 1'b1;
      void'(pending[g].pop_front());
      position[g] = 0;
      shots_checked++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n && (rcmd_bus.ready || idx_bus.valid != '0 || idx_bus.ready != '0
                   || cliff_bus.valid != '0)) begin
      fail("a port is active in reset");
    end
    if (rst_n) begin
      cycle++;
      for (int g = 0; g < NQ; g++) if (cliff_bus.valid[g]) check_item(g, cliff_bus.data[g]);
      while (issued.size() != 0 && issued[0].finished()) void'(issued.pop_front());
    end
  end

  // FLUSH
  // Keep the oldest unfinished shot, as the sequencer keeps the shot that has started.
  task automatic flush_now(bit keep_valid);
    @(posedge clk);
    hold_issue <= 1'b1;
    do @(posedge clk); while (rcmd_bus.valid);
    repeat ($urandom_range(0, 1)) @(posedge clk);
    flush_keep_valid = keep_valid && issued.size() != 0;
    flush_keep_id    = issued.size() != 0 ? issued[0].id : 0;
    flush_bus.flush      <= 1'b1;
    flush_bus.keep_valid <= flush_keep_valid;
    flush_bus.keep_id    <= SHOTID_W'(flush_keep_id);
    #1;
    flush_cycle = 1'b1;
    @(posedge clk);
    #1;
    flush_cycle = 1'b0;
    flush_bus.flush <= 1'b0;
    for (int g = 0; g < NQ; g++) begin
      shot_c keep[$];
      for (int i = 0; i < pending[g].size(); i++) begin
        if (kept(pending[g][i].id)) keep.push_back(pending[g][i]);
      end
      if (keep.size() == 0 || keep[0] != pending[g][0]) position[g] = 0;
      pending[g] = keep;
    end
    begin
      shot_c keep_issued[$];
      foreach (issued[i]) if (kept(issued[i].id)) keep_issued.push_back(issued[i]);
      foreach (issued[i]) if (!kept(issued[i].id)) issued[i].done = '{default: 1'b1};
      issued = keep_issued;
    end
    repeat (4) @(posedge clk);
    hold_issue <= 1'b0;
  endtask

  // RESET IN TRAFFIC
  task automatic reset_now();
    @(posedge clk);
    #1;
    in_reset = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    #1;
    plan.delete();
    issued.delete();
    for (int g = 0; g < NQ; g++) pending[g].delete();
    position = '{default: 0};
    repeat ($urandom_range(1, 3)) @(posedge clk);
    add_random_blocks(3, 100);
    #1;
    in_reset = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!(rcmd_bus.valid && rcmd_bus.ready))
      fail("no command taken in the first cycle after reset");
  endtask

  // RUN
  task automatic drain(longint limit);
    longint start = cycle;
    while (plan.size() != 0 || issued.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("watchdog: %0d shots planned, %0d unfinished", plan.size(), issued.size()));
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    hold_issue = 1'b0;
    in_reset = 1'b1;
    flush_cycle = 1'b0;
    flush_keep_valid = 1'b0;
    flush_keep_id = 0;
    measure_rate = 1'b0;
    prompt_credit = 1'b1;
    credit_pct = 100;
    valid_pct = 100;
    shots_checked = 0;
    rate_checked = 0;
    rate_min = 1.0e9;
    position = '{default: 0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate";

    rst_n = 1'b0;
    rcmd_bus.valid = 1'b0;
    rcmd_bus.cmd = '0;
    flush_bus.abort = 1'b0;
    flush_bus.flush = 1'b0;
    flush_bus.keep_valid = 1'b0;
    flush_bus.keep_id = '0;
    repeat (4) @(posedge clk);
    #1;
    in_reset = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "rate": begin
        measure_rate = 1'b1;
        add_block(2, '1, 3, 1, LEN_MAX, 1'b0, 0, 64'h0123_4567_89ab_cdef);
        add_block(2, '1, 3, 2, LEN_MAX, 1'b1, PAIRS ? 9021 : 17, 64'h0123_4567_89ab_cdef);
        add_block(1, '1, 4, 0, LEN_MAX, 1'b1, 0, 64'hfedc_ba98_7654_3210);
        drain(80000);
        if (rate_checked != 5 * NGROUP) fail($sformatf("%0d rates measured", rate_checked));
        $display("rate: lowest %0.4f Cliffords a cycle over %0d sequences of %0d", rate_min,
                 rate_checked, LEN_MAX);
      end
      "mixed": begin
        prompt_credit = 1'b0;
        credit_pct = 40;
        valid_pct = 60;
        add_block(1, '1, 0, 0, 1, 1'b0, 0, 64'h0);
        add_block(2, 8'hA5, 255, 15, LEN_MAX, 1'b1, NCLIFF - 1, 64'hffff_ffff_ffff_ffff);
        add_random_blocks(40, 300);
        drain(400000);
      end
      "flush": begin
        valid_pct = 80;
        for (int round = 0; round < 12; round++) begin
          add_random_blocks(4, 120);
          fork
            drain(200000);
            begin
              repeat ($urandom_range(5, 400)) @(posedge clk);
              flush_now($urandom_range(0, 3) != 0);
              plan.delete();
            end
          join
        end
        add_random_blocks(4, 60);
        drain(100000);
      end
      "reset": begin
        for (int round = 0; round < 8; round++) begin
          add_random_blocks(3, 200);
          fork
            drain(100000);
            begin
              repeat ($urandom_range(2, 600)) @(posedge clk);
              reset_now();
            end
          join
        end
        add_random_blocks(3, 60);
        drain(100000);
      end
      default: fail({"unknown test ", test_name});
    endcase

    if (shots_checked == 0) fail("no sequence checked");
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d sequences checked", test_name, shots_checked);
    end
    $finish;
  end

endmodule
