// Randomizer bench: lane streams in both modes against the reference model.
module tb_rand;
  import jrb_pkg::*;
  import jrb_model_dpi::*;
  import jrb_gen_pkg::*;

  localparam int unsigned MAX_AHEAD = 3;

  logic clk;
  logic rst_n;

  jrb_rcmd_if rcmd_bus ();
  jrb_flush_if flush_bus ();
  jrb_idx_if idx_bus ();

  jrb_rand u_rand (
      .clk  (clk),
      .rst_n(rst_n),
      .rcmd (rcmd_bus.dst),
      .flush(flush_bus.dst),
      .idx  (idx_bus.src)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int     errors;
  longint cycle;
  shot_c  plan         [ $];
  shot_c  issued       [ $];
  shot_c  pending      [NQ]                                                    [$];
  int     position     [NQ];
  int     next_id;
  int     ready_pct;
  int     sequences;
  bit     count_gaps;
  longint gaps         [NQ];
  int     latency_limit[ 2] = '{48, 56};  // cycles, single-qubit and two-qubit

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    $error("%s", text);
  endtask

  task automatic add_block(int shots, mode_e mode, logic [NQ-1:0] mask, int length, bit ilv_en,
                           int ilv_idx);
    int seq_idx = $urandom_range(0, 255);
    int len_idx = $urandom_range(0, 15);
    logic [63:0] seed = {$urandom, $urandom};
    for (int s = 0; s < shots; s++) begin
      shot_c shot = new();
      shot.new_block = s == 0;
      shot.mode      = mode;
      shot.mask      = mask;
      shot.seq_idx   = seq_idx;
      shot.len_idx   = len_idx;
      shot.length    = length;
      shot.ilv_en    = ilv_en;
      shot.ilv_idx   = ilv_idx;
      shot.seed      = seed;
      plan.push_back(shot);
    end
  endtask

  // COMMANDS
  always @(posedge clk) begin
    if (!rst_n) begin
      rcmd_bus.valid <= 1'b0;
    end else begin
      if (rcmd_bus.valid && rcmd_bus.ready) rcmd_bus.valid <= 1'b0;
      if ((!rcmd_bus.valid || rcmd_bus.ready) && plan.size() != 0 && issued.size() < MAX_AHEAD)
      begin
        automatic shot_c shot = plan.pop_front();
        shot.id = next_id % 8;
        next_id++;
        shot.predict();
        issued.push_back(shot);
        for (int g = 0; g < NQ; g++) if (shot.lane_used(g)) pending[g].push_back(shot);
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

  // CONSUMER
  always @(posedge clk) begin
    if (!rst_n) begin
      idx_bus.ready <= '0;
    end else begin
      for (int g = 0; g < NQ; g++) idx_bus.ready[g] <= $urandom_range(0, 99) < ready_pct;
    end
  end

  task automatic check_index(int g);
    shot_c shot;
    bit last;
    if (pending[g].size() == 0) begin
      fail($sformatf(
           "lane %0d: unexpected index %0d of shot %0d",
           g,
           idx_bus.data[g].idx,
           idx_bus.data[g].shot_id
           ));
      return;
    end
    shot = pending[g][0];
    last = position[g] == shot.length - 1;
    if (int'(idx_bus.data[g].shot_id) != shot.id || idx_bus.data[g].mode != shot.mode
        || int'(idx_bus.data[g].idx) != shot.cliffs[g][position[g]]
        || idx_bus.data[g].last != last || idx_bus.data[g].ilv_en != shot.ilv_en
        || int'(idx_bus.data[g].ilv_idx) != shot.ilv_idx) begin
      fail($sformatf(
           "lane %0d shot %0d index %0d: got shot %0d mode %0d idx %0d last %0d, expected idx %0d last %0d",
           g,
           shot.id,
           position[g],
           idx_bus.data[g].shot_id,
           idx_bus.data[g].mode,
           idx_bus.data[g].idx,
           idx_bus.data[g].last,
           shot.cliffs[g][position[g]],
           last
           ));
    end
    position[g]++;
    if (last) begin
      shot.done[g] = 1'b1;
      void'(pending[g].pop_front());
      position[g] = 0;
      sequences++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int g = 0; g < NQ; g++) begin
        if (count_gaps && !idx_bus.valid[g] && pending[g].size() != 0 && position[g] != 0) begin
          gaps[g]++;
        end
        if (idx_bus.valid[g] && idx_bus.ready[g]) check_index(g);
      end
      while (issued.size() != 0 && issued[0].finished()) void'(issued.pop_front());
    end
  end

  task automatic drain(longint limit);
    longint start = cycle;
    while (plan.size() != 0 || issued.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("watchdog: %0d shots planned, %0d unfinished", plan.size(), issued.size()));
        return;
      end
    end
    repeat (10) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    sequences = 0;
    count_gaps = 1'b0;
    gaps = '{default: 0};
    position = '{default: 0};
    rst_n = 1'b0;
    rcmd_bus.valid = 1'b0;
    rcmd_bus.cmd = '0;
    flush_bus.abort = 1'b0;
    flush_bus.flush = 1'b0;
    flush_bus.keep_valid = 1'b0;
    flush_bus.keep_id = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // First index of a new block on idle lanes
    ready_pct = 100;
    foreach (latency_limit[m]) begin
      longint pushed;
      add_block(1, m == 0 ? MODE_RB1 : MODE_RB2, '1, 64, 1'b0, 0);
      @(posedge clk);
      while (!(rcmd_bus.valid && rcmd_bus.ready)) @(posedge clk);
      pushed = cycle;
      while (idx_bus.valid[0] !== 1'b1) @(posedge clk);
      $display("mode %0d: first index %0d cycles after the command", m, cycle - pushed);
      if (cycle - pushed > latency_limit[m]) fail("first index late");
      drain(10000);
    end

    // Two-qubit lanes at full speed: a lane that runs dry mid-sequence is a failure.
    ready_pct  = 100;
    count_gaps = 1'b1;
    add_block(2, MODE_RB2, '1, LEN_MAX, 1'b1, 11519);
    drain(40000);
    count_gaps = 1'b0;
    for (int g = 0; g < NPAIR; g++) begin
      $display("lane %0d: %0d empty cycles inside two-qubit sequences", g, gaps[g]);
      if (gaps[g] != 0) fail($sformatf("lane %0d starved", g));
    end

    // Both modes, backpressure and short sequences
    ready_pct = 60;
    add_block(1, MODE_RB2, 8'hF0, 10, 1'b0, 0);
    add_block(3, MODE_RB2, 8'h0F, 1, 1'b0, 0);
    add_block(2, MODE_RB1, 8'h5A, 3, 1'b1, 5);
    for (int b = 0; b < 40; b++) begin
      automatic int pick = $urandom_range(0, 9);
      automatic
      int
      length = pick == 0 ? 1 : pick < 3 ? $urandom_range(
          2, 6
      ) : $urandom_range(
          1, 500
      );
      add_block($urandom_range(1, 3), $urandom_range(0, 1) ? MODE_RB2 : MODE_RB1, NQ'($urandom),
                length, $urandom_range(0, 1), $urandom_range(0, 11519));
    end
    drain(500000);

    if (sequences == 0) fail("no sequence checked");
    if (errors == 0) $display("TEST PASSED: %0d lane sequences checked", sequences);
    $finish;
  end

endmodule
