// Syndrome decoder reference model self-checks run over DPI.
module tb_qec_model;
  import jrb_qec_model_dpi::*;

  import "DPI-C" function int qm_selftest(input int level);

  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk;
  int errors;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $error("watchdog: self-test still running after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("DPI check failed: %s", what);
    end
  endtask

  function automatic longint unsigned make_op(input bit [7:0] code, input bit [5:0] qubit_a,
                                              input int unsigned stamp);
    return {8'h00, 2'b00, 6'd0, 2'b00, qubit_a, code, stamp};
  endfunction

  // WINDOW DECODE ACROSS DPI
  task automatic check_window_dpi();
    bit [335:0] defects;
    bit [685:0] corr;
    bit [23:0] carry;
    int passes;

    // single defect beside the boundary
    defects = '0;
    defects[0] = 1'b1;
    corr = '1;
    carry = '1;
    passes = qm_dpi_decode_window(3, 1, 0, 0, defects, corr, carry);
    check(passes == 3, "single defect passes");
    check(corr == 686'd1 && carry == '0, "single defect correction, high bits zero");

    // carry across rows C-1 and C at D = 3
    defects = '0;
    defects[2*4+1] = 1'b1;
    defects[3*4+1] = 1'b1;
    passes = qm_dpi_decode_window(3, 6, 0, 1, defects, corr, carry);
    check(passes == 2 && corr == '0 && carry == 24'h2, "carry bit 1");

    // the typed call: a Z-type pair on a shared qubit
    defects = '0;
    defects[0] = 1'b1;
    defects[3] = 1'b1;
    passes = qm_dpi_decode_window_type(3, 1, 1, 0, 0, defects, corr, carry);
    check(passes == 2 && corr == 686'h10, "Z-type pair on qubit 4");

    // top bits of a full D = 7 window: stabilizer 23 reaches the boundary by qubit 48, slot 1,
    // ahead of its up edge in slot 5
    defects = '0;
    defects[335] = 1'b1;
    passes = qm_dpi_decode_window(7, 14, 0, 1, defects, corr, carry);
    check(passes == 3, "D=7 top vertex passes");
    check(corr == (686'd1 << 685), "D=7 top vertex takes the last correction bit");
    passes = qm_dpi_decode_window(7, 15, 0, 1, defects, corr, carry);
    check(passes == -1 && corr == '0, "rows past W refused");

    // geometry imports
    check(qm_stab_count(5) == 12, "S at D=5");
    check(qm_stab_qubit(3, 1, 0, 3) == 4 && qm_qubit_stab(3, 0, 4, 1) == 2, "geometry imports");
  endtask

  // BLOCK ACROSS DPI
  task automatic check_block_dpi();
    chandle block;
    bit [47:0] outcomes;
    bit [48:0] bits;
    bit [335:0] defects;
    int unsigned round;
    int unsigned data;
    longint unsigned op;
    longint unsigned frame_x;
    longint unsigned frame_z;
    int user;
    int rows;
    int down_edge;
    int up_edge;
    int passes;
    int count;
    int got;

    block = qm_dpi_create(3);
    check(block != null, "block created");
    check(qm_dpi_create(4) == null, "D=4 refused");

    // a measure stamped 3 waits for the row of round 2
    qm_dpi_op(block, make_op('h0F, 0, 3));
    check(qm_dpi_forward_next(block, op, user) == 1 && op == make_op('h0F, 0, 3) && user == 0,
          "measure forwarded");
    qm_dpi_outcome(block, 1);

    // X error on qubit 0 before round 2: Z-type stabilizer 0 is TDATA bit S
    outcomes = '0;
    for (int r = 0; r < 6; r++) begin
      if (r == 2) outcomes[4] = 1'b1;
      qm_dpi_syndrome(block, outcomes, int'(r == 0), 0, 0, 1, 1);
    end
    check(qm_dpi_frontier(block, 1) == 3 && qm_dpi_frontier(block, 0) == 1, "frontiers");
    check(qm_dpi_window_next(block, 1, rows, down_edge, up_edge, defects, passes) == 1, "Z window");
    check(rows == 6 && down_edge == 0 && up_edge == 1 && passes == 3, "Z window shape");
    check(defects == 336'h100, "Z window defects");
    count = 0;
    got   = qm_dpi_commit_next(block, 1, round, bits);
    while (got != 0) begin
      check(round == count, "Z row round");
      check(bits == (round == 2 ? 49'd1 : 49'd0), "Z row bits");
      count++;
      got = qm_dpi_commit_next(block, 1, round, bits);
    end
    check(count == 3, "three Z rows");
    check(qm_dpi_meas_next(block, data) == 0, "outcome waits for round 3");

    qm_dpi_syndrome(block, outcomes, 0, 0, 0, 1, 1);
    check(qm_dpi_meas_next(block, data) == 1 && data == 32'h0000_000A, "corrected outcome");
    qm_dpi_frame(block, frame_x, frame_z);
    check(frame_x == 64'h1 && frame_z == 64'h0, "frame after the row of round 2");

    check(qm_dpi_round_next(block) == 7 && qm_dpi_rounds(block) == 7, "rounds");
    check(qm_dpi_defects(block, 1) == 1 && qm_dpi_defects(block, 0) == 0, "defect counters");
    check(qm_dpi_weight(block, 1) == 1 && qm_dpi_windows(block, 1) == 1, "weight and windows");
    check(qm_dpi_windows(block, 0) == 1 && qm_dpi_err_count(block, 0) == 0, "X window count");

    // clear, discard, config, counters
    qm_dpi_op(block, make_op('h10, 9, 7));
    check(qm_dpi_forward_next(block, op, user) == 1, "measure before the clear");
    qm_dpi_clear(block);
    qm_dpi_outcome(block, 0);
    check(qm_dpi_discards(block) == 1, "discarded outcome");
    check(qm_dpi_frontier(block, 0) == 7 && qm_dpi_frontier(block, 1) == 7, "clear frontiers");
    qm_dpi_config(block, 0, 0);
    qm_dpi_syndrome(block, outcomes, 1, 1, 1, 1, 1);
    got = qm_dpi_window_next(block, 0, rows, down_edge, up_edge, defects, passes);
    check(got == 1 && rows == 1 && up_edge == 0, "X window with RANDOM_X off");
    check(qm_dpi_streams_done(block) == 1, "one stream closed, the dropped one never");
    qm_dpi_zero_counters(block);
    check(qm_dpi_rounds(block) == 0 && qm_dpi_discards(block) == 0, "counters zeroed");
    qm_dpi_reset(block);
    check(qm_dpi_round_next(block) == 0, "reset round counter");
    qm_dpi_destroy(block);
  endtask

  initial begin
    int failures;
    errors = 0;
    cycles = 0;
    repeat (2) @(posedge clk);
    check_window_dpi();
    @(posedge clk);
    check_block_dpi();
    @(posedge clk);
    failures = qm_selftest(1);
    $display("model self-checks: %0d failures, DPI checks: %0d errors", failures, errors);
    if (failures == 0 && errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("reference model checks failed");
    end
    $finish;
  end

endmodule
