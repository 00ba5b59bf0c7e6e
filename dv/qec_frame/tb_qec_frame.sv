// Unit bench of the frame and pairing units on directed cases with hand-derived results.
module tb_qec_frame;
  import jrb_qec_pkg::*;

  localparam int unsigned D = 5;
  localparam int unsigned NDATA = D * D;
  localparam longint WATCHDOG = 100_000;
  localparam int unsigned SETTLE = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic op_in_valid;
  logic op_in_ready;
  logic [OP_W-1:0] op_in_data;
  logic op_out_valid;
  logic op_out_ready;
  logic [OP_W-1:0] op_out_data;
  logic [OP_USER_W-1:0] op_out_user;
  logic raw_valid;
  logic raw_ready;
  logic [RAW_W-1:0] raw_data;
  logic meas_valid;
  logic meas_ready;
  logic [MEAS_W-1:0] meas_data;

  jrb_qec_corr_if #(.NDATA(NDATA)) corr_x_bus ();
  jrb_qec_corr_if #(.NDATA(NDATA)) corr_z_bus ();
  jrb_qec_flip_if flip_bus ();
  jrb_qec_ctl_if ctl_bus ();

  jrb_qec_frame #(
      .D(D)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_op_tvalid(op_in_valid),
      .s_axis_op_tready(op_in_ready),
      .s_axis_op_tdata (op_in_data),
      .m_axis_op_tvalid(op_out_valid),
      .m_axis_op_tready(op_out_ready),
      .m_axis_op_tdata (op_out_data),
      .m_axis_op_tuser (op_out_user),
      .corr_x          (corr_x_bus.frame),
      .corr_z          (corr_z_bus.frame),
      .flip            (flip_bus.frame),
      .ctl             (ctl_bus.frame)
  );

  jrb_qec_meas #(
      .D(D)
  ) u_meas (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_meas_tvalid(raw_valid),
      .s_axis_meas_tready(raw_ready),
      .s_axis_meas_tdata (raw_data),
      .m_axis_meas_tvalid(meas_valid),
      .m_axis_meas_tready(meas_ready),
      .m_axis_meas_tdata (meas_data),
      .flip              (flip_bus.meas),
      .ctl               (ctl_bus.meas)
  );

  always #1.5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;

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

  // STIMULUS STATE
  typedef struct {
    logic [ROUND_W-1:0] round;
    logic [NDATA-1:0]   bits;
  } row_t;

  logic [OP_W-1:0] op_todo[$];
  logic raw_todo[$];
  row_t rows_x[$];
  row_t rows_z[$];
  logic [ROUND_W-1:0] round_next = 0;
  logic [ROUND_W-1:0] frontier_x = 0;
  logic [ROUND_W-1:0] frontier_z = 0;
  int op_ready_pct = 100;
  int meas_ready_pct = 100;
  logic raw_hold = 1'b0;
  logic clear_request = 1'b0;

  // OBSERVED
  logic [OP_USER_W+OP_W-1:0] op_seen[$];
  logic [MEAS_W-1:0] meas_seen[$];
  longint op_seen_cycle[$];
  longint row_x_cycle[$];
  longint row_z_cycle[$];
  int n_bad = 0;
  int n_late = 0;
  int n_stamp = 0;
  int n_unpaired = 0;
  int n_discard = 0;

  // EXPECTED
  logic [OP_USER_W+OP_W-1:0] op_want[$];
  logic [MEAS_W-1:0] meas_want[$];
  int want_bad = 0;
  int want_late = 0;
  int want_stamp = 0;
  int want_unpaired = 0;
  int want_discard = 0;

  // DRIVERS
  always @(negedge clk) begin
    op_in_valid = op_todo.size() != 0;
    op_in_data = (op_todo.size() != 0) ? op_todo[0] : '0;
    raw_valid = !raw_hold && (raw_todo.size() != 0);
    raw_data = {7'h55, (raw_todo.size() != 0) ? raw_todo[0] : 1'b0};

    corr_x_bus.valid = rows_x.size() != 0;
    corr_x_bus.round = (rows_x.size() != 0) ? rows_x[0].round : '0;
    corr_x_bus.bits = (rows_x.size() != 0) ? rows_x[0].bits : '0;
    corr_x_bus.frontier = frontier_x;
    corr_z_bus.valid = rows_z.size() != 0;
    corr_z_bus.round = (rows_z.size() != 0) ? rows_z[0].round : '0;
    corr_z_bus.bits = (rows_z.size() != 0) ? rows_z[0].bits : '0;
    corr_z_bus.frontier = frontier_z;

    ctl_bus.round_next = round_next;
    ctl_bus.clear = clear_request;
    clear_request = 1'b0;

    op_out_ready = $urandom_range(99) < op_ready_pct;
    meas_ready = $urandom_range(99) < meas_ready_pct;
  end

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (op_in_valid && op_in_ready) void'(op_todo.pop_front());
      if (raw_valid && raw_ready) void'(raw_todo.pop_front());
      if (corr_x_bus.valid && corr_x_bus.ready) begin
        void'(rows_x.pop_front());
        row_x_cycle.push_back(cycle);
      end
      if (corr_z_bus.valid && corr_z_bus.ready) begin
        void'(rows_z.pop_front());
        row_z_cycle.push_back(cycle);
      end
      if (op_out_valid && op_out_ready) begin
        op_seen.push_back({op_out_user, op_out_data});
        op_seen_cycle.push_back(cycle);
      end
      if (meas_valid && meas_ready) meas_seen.push_back(meas_data);
      n_bad += int'(ctl_bus.err_bad_op);
      n_late += int'(ctl_bus.err_late);
      n_stamp += int'(ctl_bus.err_stamp);
      n_unpaired += int'(ctl_bus.err_unpaired);
      n_discard += int'(ctl_bus.discard);
      if (ctl_bus.clear && (op_in_ready || raw_ready))
        fail("stream input ready in the clear cycle");
    end
  end

  // HELPERS
  function automatic logic [OP_W-1:0] make_op(
      input logic [OP_CODE_W-1:0] code, input int a, input int b, input logic [ROUND_W-1:0] stamp,
      input logic [OP_PARAM_W-1:0] param = '0, input logic [1:0] pad_a = '0,
      input logic [1:0] pad_b = '0);
    op_t op;
    op.stamp = stamp;
    op.code = code;
    op.qubit_a = QUBIT_W'(a);
    op.qubit_b = QUBIT_W'(b);
    op.param = param;
    op.pad_a = pad_a;
    op.pad_b = pad_b;
    return op;
  endfunction

  function automatic logic [OP_W-1:0] with_stamp(input logic [OP_W-1:0] op,
                                                 input logic [ROUND_W-1:0] stamp);
    op_t result;
    result = op;
    result.stamp = stamp;
    return result;
  endfunction

  // The X that the frame puts ahead of a Z rotation on qubit a.
  function automatic logic [OP_W-1:0] inserted_x(input int a, input logic [ROUND_W-1:0] stamp);
    return make_op(OPC_X, a, 0, stamp);
  endfunction

  function automatic logic [NQ-1:0] qubits(input int list[$]);
    logic [NQ-1:0] result;
    result = '0;
    foreach (list[i]) result[list[i]] = 1'b1;
    return result;
  endfunction

  function automatic logic [MEAS_W-1:0] outcome(input int seq, input int qubit, input logic basis,
                                                input logic flip, input logic raw);
    logic [MEAS_W-1:0] result;
    result = '0;
    result[0] = raw ^ flip;
    result[1] = raw;
    result[2] = basis;
    result[3] = flip;
    result[13:8] = 6'(qubit);
    result[31:16] = 16'(seq);
    return result;
  endfunction

  // send an op and expect it forwarded as sent
  task automatic send_fwd(input logic [OP_W-1:0] op, input logic late = 1'b0);
    op_todo.push_back(op);
    op_want.push_back({late, 1'b0, op});
  endtask

  task automatic settle(input int cycles = SETTLE);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_ops_seen(input int count, input int limit = 3000);
    int waited;
    waited = 0;
    while (op_seen.size() < count) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%0d forwarded ops awaited, %0d seen", count, op_seen.size()));
        break;
      end
    end
  endtask

  task automatic wait_inputs_taken(input int limit = 3000);
    int waited;
    waited = 0;
    while (op_todo.size() != 0 || raw_todo.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("inputs not taken");
        break;
      end
    end
  endtask

  task automatic check_ops(input string step);
    if (op_seen.size() != op_want.size())
      fail($sformatf("%s: %0d ops forwarded, %0d expected", step, op_seen.size(), op_want.size()));
    for (int i = 0; i < op_seen.size() && i < op_want.size(); i++) begin
      if (op_seen[i] !== op_want[i])
        fail($sformatf(
             "%s: forwarded op %0d is user %b data %h, expected user %b data %h",
             step,
             i,
             op_seen[i][OP_W+:OP_USER_W],
             op_seen[i][OP_W-1:0],
             op_want[i][OP_W+:OP_USER_W],
             op_want[i][OP_W-1:0]
             ));
    end
    op_seen.delete();
    op_want.delete();
  endtask

  task automatic check_meas(input string step);
    if (meas_seen.size() != meas_want.size())
      fail($sformatf("%s: %0d outcomes out, %0d expected", step, meas_seen.size(), meas_want.size()
           ));
    for (int i = 0; i < meas_seen.size() && i < meas_want.size(); i++) begin
      if (meas_seen[i] !== meas_want[i])
        fail($sformatf("%s: outcome %0d is %h, expected %h", step, i, meas_seen[i], meas_want[i]));
    end
    meas_seen.delete();
    meas_want.delete();
  endtask

  task automatic check_frame(input string step, input logic [NQ-1:0] x, input logic [NQ-1:0] z);
    if (ctl_bus.frame_x !== x || ctl_bus.frame_z !== z)
      fail($sformatf(
           "%s: frame x %h z %h, expected x %h z %h", step, ctl_bus.frame_x, ctl_bus.frame_z, x, z
           ));
  endtask

  task automatic check_level(input string step, input int opq, input int flipq = 0,
                             input int outq = 0);
    if (ctl_bus.opq_level != 7'(opq) || ctl_bus.flipq_level != 7'(flipq) ||
        ctl_bus.outq_level != 7'(outq))
      fail($sformatf(
           "%s: levels op %0d flip %0d out %0d, expected %0d %0d %0d",
           step,
           ctl_bus.opq_level,
           ctl_bus.flipq_level,
           ctl_bus.outq_level,
           opq,
           flipq,
           outq
           ));
  endtask

  task automatic check_counts(input string step);
    if (n_bad != want_bad || n_late != want_late || n_stamp != want_stamp ||
        n_unpaired != want_unpaired || n_discard != want_discard)
      fail($sformatf(
           "%s: bad %0d late %0d stamp %0d unpaired %0d discard %0d, expected %0d %0d %0d %0d %0d",
           step,
           n_bad,
           n_late,
           n_stamp,
           n_unpaired,
           n_discard,
           want_bad,
           want_late,
           want_stamp,
           want_unpaired,
           want_discard
           ));
  endtask

  task automatic do_clear();
    @(posedge clk);
    clear_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    settle(5);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // FRAME CASES
  task automatic frame_smoke();
    logic [  NQ-1:0] x;
    logic [  NQ-1:0] z;
    logic [OP_W-1:0] held;

    round_next = 100;
    frontier_x = 100;
    frontier_z = 100;

    // An op offered during reset is taken in the first cycle after it.
    op_todo.push_back(make_op(OPC_X, 0, 0, 100));
    do_reset();
    #0.5;
    if (!op_in_ready) fail("op input not ready in the first cycle after reset");

    // one op of every class, with bad ops in between
    op_todo.push_back(make_op(OPC_Y, 1, 0, 100));
    op_todo.push_back(make_op(8'h00, 0, 0, 100));
    op_todo.push_back(make_op(OPC_Z, 2, 0, 100));
    send_fwd(make_op(OPC_H, 0, 0, 100));
    op_todo.push_back(make_op(8'h12, 0, 0, 300));
    send_fwd(make_op(OPC_S, 1, 0, 100));
    send_fwd(make_op(OPC_SDG, 1, 0, 100));
    op_todo.push_back(make_op(8'hFF, 1, 0, 50));
    send_fwd(make_op(OPC_SX, 2, 0, 100));
    send_fwd(make_op(OPC_SXDG, 3, 0, 100));
    op_todo.push_back(make_op(OPC_CNOT, 7, 7, 100));
    send_fwd(make_op(OPC_CNOT, 1, 3, 100));
    op_todo.push_back(make_op(OPC_CZ, 4, 4, 100));
    send_fwd(make_op(OPC_CZ, 2, 4, 100));
    op_todo.push_back(make_op(OPC_SWAP, 5, 5, 100));
    send_fwd(make_op(OPC_SWAP, 0, 5, 100));
    send_fwd(make_op(OPC_RESET, 2, 0, 100));
    send_fwd(make_op(OPC_CNOT, 4, 63, 100, 8'hA5, 2'b11, 2'b10));
    send_fwd(make_op(OPC_H, 7, 7, 100));
    want_bad += 6;
    wait_inputs_taken();
    settle();
    check_ops("op classes");
    x = qubits('{1, 3});
    z = qubits('{1, 4, 5});
    check_frame("op classes", x, z);
    check_level("op classes", 0);
    check_counts("op classes");

    // Z rotations without and with the X bit
    send_fwd(make_op(OPC_T, 6, 0, 100));
    op_todo.push_back(make_op(OPC_X, 7, 0, 100));
    op_want.push_back({2'b01, inserted_x(7, 100)});
    send_fwd(make_op(OPC_PHASE, 7, 9, 100, 8'h5A, 2'b11, 2'b01));
    op_todo.push_back(make_op(OPC_Y, 8, 0, 100));
    op_want.push_back({2'b01, inserted_x(8, 100)});
    send_fwd(make_op(OPC_TDG, 8, 0, 100));
    wait_inputs_taken();
    settle();
    check_ops("rotations");
    z[8] = 1'b1;
    check_frame("rotations", x, z);
    check_counts("rotations");

    // corrections before and after ops by stamp
    op_todo.push_back(make_op(OPC_X, 10, 0, 100));
    wait_inputs_taken();
    settle();
    x[10] = 1'b1;
    check_frame("corrections, set-up", x, z);

    round_next = 102;
    send_fwd(make_op(OPC_H, 10, 0, 102));
    send_fwd(make_op(OPC_H, 11, 0, 103));
    wait_inputs_taken();
    settle();
    check_ops("corrections, ops forwarded while waiting");
    check_level("corrections, ops waiting", 2);
    check_frame("corrections, ops waiting", x, z);

    rows_x.push_back('{100, NDATA'(1) << 10});
    rows_x.push_back('{101, '0});
    frontier_x = 102;
    rows_z.push_back('{100, '0});
    frontier_z = 101;
    settle();
    z[10] = 1'b1;
    check_frame("corrections, rows before the op", x, z);
    check_level("corrections, H waits on the Z frontier", 2);
    if (rows_x.size() != 0 || rows_z.size() != 0) fail("rows before the op not applied");

    rows_z.push_back('{101, NDATA'(1) << 10});
    frontier_z = 102;
    settle();
    // Z row of round 101 flips x10, then H on 10 swaps
    x[10] = 1'b1;
    z[10] = 1'b0;
    check_frame("corrections, first H executed", x, z);
    check_level("corrections, second H waits", 1);

    round_next = 104;
    rows_x.push_back('{102, '0});
    rows_x.push_back('{103, NDATA'(1) << 11});
    rows_z.push_back('{102, NDATA'(1) << 11});
    frontier_x = 104;
    frontier_z = 103;
    settle();
    // x11 flipped by round 102, H swaps, then z11 flipped by round 103
    check_frame("corrections, rows on both sides of an op", x, z);
    check_level("corrections, drained", 0);
    if (rows_x.size() != 0 || rows_z.size() != 0) fail("rows after the op not applied");

    // late ops run without waiting for the frontiers
    round_next = 110;
    op_todo.push_back(make_op(OPC_X, 12, 0, 105));
    send_fwd(make_op(OPC_H, 12, 0, 105), 1'b1);
    op_todo.push_back(make_op(OPC_X, 13, 0, 106));
    op_want.push_back({2'b01, inserted_x(13, 106)});
    send_fwd(make_op(OPC_T, 13, 0, 106), 1'b1);
    want_late += 4;
    wait_inputs_taken();
    settle();
    check_ops("late ops");
    z[12] = 1'b1;
    check_frame("late ops", x, z);
    check_level("late ops", 0);
    check_counts("late ops");

    // out-of-order stamps
    round_next = 112;
    frontier_x = 112;
    frontier_z = 112;
    send_fwd(make_op(OPC_S, 14, 0, 112));
    op_todo.push_back(make_op(OPC_S, 15, 0, 111));
    op_want.push_back({2'b00, make_op(OPC_S, 15, 0, 112)});
    want_stamp += 1;
    wait_inputs_taken();
    settle();
    round_next = 115;
    frontier_x = 115;
    frontier_z = 115;
    settle(2);
    // The rounds have passed the previous stamp 112, so it no longer binds.
    op_todo.push_back(make_op(OPC_SX, 16, 0, 108));
    op_want.push_back({2'b10, make_op(OPC_SX, 16, 0, 108)});
    op_todo.push_back(make_op(OPC_S, 17, 0, 32'hFFFF_FF00));
    op_want.push_back({2'b10, make_op(OPC_S, 17, 0, 32'hFFFF_FF00)});
    want_late += 2;
    wait_inputs_taken();
    settle();
    check_ops("stamps");
    check_frame("stamps", x, z);
    check_counts("stamps");

    // one op a cycle through both pointers, one row a cycle of each type
    op_seen_cycle.delete();
    for (int i = 0; i < 32; i++) send_fwd(make_op(OPC_H, 19, 0, 115));
    wait_ops_seen(32);
    settle(3);
    if (op_seen_cycle[31] - op_seen_cycle[0] != 31)
      fail($sformatf("32 ops forwarded in %0d cycles", op_seen_cycle[31] - op_seen_cycle[0] + 1));
    check_level("throughput, frame pointer kept up", 0);
    check_ops("throughput");
    check_frame("throughput", x, z);

    row_x_cycle.delete();
    row_z_cycle.delete();
    for (int i = 0; i < 16; i++) begin
      rows_x.push_back('{100 + i, NDATA'(i)});
      rows_z.push_back('{100 + i, NDATA'(1) << 24});
    end
    settle();
    if (row_x_cycle.size() != 16 || row_z_cycle.size() != 16) fail("rows not taken");
    else if (row_x_cycle[15] - row_x_cycle[0] != 15 || row_z_cycle[15] - row_z_cycle[0] != 15)
      fail("rows not taken one a cycle");
    // The X rows XOR 0 to 15 into z3..z0, which leaves them unchanged, and the sixteen Z rows
    // flip x24 an even number of times.
    check_frame("row throughput", x, z);

    // random backpressure on the op output
    op_ready_pct = 30;
    op_todo.push_back(make_op(OPC_X, 20, 0, 115));
    for (int i = 0; i < 21; i++) send_fwd(make_op(OPC_H, 20, 0, 115));
    wait_inputs_taken();
    settle(200);
    check_ops("random backpressure");
    z[20] = 1'b1;
    check_frame("random backpressure", x, z);

    // a full op queue under a stalled output
    op_ready_pct = 0;
    op_todo.push_back(make_op(OPC_X, 23, 0, 115));
    for (int i = 0; i < 70; i++) send_fwd(make_op(OPC_H, 23, 0, 115));
    settle(200);
    check_level("full op queue", OPQ_DEPTH);
    if (op_todo.size() != 5)
      fail($sformatf("%0d ops left at the input, 5 expected", op_todo.size()));
    if (op_in_ready) fail("op input ready with a full queue");
    op_ready_pct = 100;
    wait_inputs_taken();
    settle(200);
    check_ops("full op queue");
    x[23] = 1'b1;
    check_frame("full op queue", x, z);
    check_level("full op queue drained", 0);

    // a clear keeps the presented beat and drops the rest
    op_ready_pct = 0;
    op_todo.push_back(make_op(OPC_H, 24, 0, 115));
    op_todo.push_back(make_op(OPC_S, 24, 0, 115));
    settle();
    held = make_op(OPC_H, 24, 0, 115);
    if (!op_out_valid || op_out_data !== held) fail("H not presented before the clear");
    do_clear();
    settle(10);
    if (!op_out_valid || op_out_data !== held) fail("presented beat lost in the clear");
    check_frame("clear", '0, '0);
    check_level("clear", 0);
    op_ready_pct = 100;
    op_want.push_back({2'b00, held});
    settle();

    // No op precedes the first one after the clear, whose stamp is before 0 in serial order.
    send_fwd(make_op(OPC_S, 25, 0, 32'h9000_0000), 1'b1);
    send_fwd(make_op(OPC_S, 26, 0, 50), 1'b1);
    want_late += 2;
    wait_inputs_taken();
    settle();
    check_ops("after the clear");
    check_counts("after the clear");
  endtask

  // PAIRING CASES
  task automatic meas_smoke();
    logic [NQ-1:0] x;
    int seq;

    round_next = 200;
    frontier_x = 200;
    frontier_z = 200;
    do_reset();

    // pairing in order
    op_todo.push_back(make_op(OPC_X, 0, 0, 200));
    op_todo.push_back(make_op(OPC_Z, 1, 0, 200));
    send_fwd(make_op(OPC_MZ, 0, 0, 200));
    send_fwd(make_op(OPC_MX, 1, 0, 200));
    send_fwd(make_op(OPC_MZ, 2, 0, 200));
    send_fwd(make_op(OPC_MX, 3, 0, 200));
    wait_ops_seen(4);
    raw_todo = '{1, 1, 0, 1};
    meas_want.push_back(outcome(0, 0, 1'b0, 1'b1, 1'b1));
    meas_want.push_back(outcome(1, 1, 1'b1, 1'b1, 1'b1));
    meas_want.push_back(outcome(2, 2, 1'b0, 1'b0, 1'b0));
    meas_want.push_back(outcome(3, 3, 1'b1, 1'b0, 1'b1));
    settle();
    check_ops("pairing");
    check_meas("pairing");
    check_level("pairing", 0);
    seq = 4;

    // an outcome with no slot waiting
    raw_todo.push_back(1'b1);
    want_unpaired += 1;
    settle();
    check_meas("unpaired");
    check_counts("unpaired");

    // an outcome in the first cycle its measure is presented
    op_ready_pct = 0;
    raw_hold = 1'b1;
    raw_todo.push_back(1'b1);
    send_fwd(make_op(OPC_MZ, 4, 0, 200));
    for (int i = 0; i < 100 && !op_out_valid; i++) begin
      @(posedge clk);
      #1;
    end
    raw_hold = 1'b0;
    settle(5);
    op_ready_pct = 100;
    meas_want.push_back(outcome(seq, 4, 1'b0, 1'b0, 1'b1));
    seq++;
    settle();
    check_ops("outcome with the reservation");
    check_meas("outcome with the reservation");
    check_counts("outcome with the reservation");

    // random backpressure on the outcome output
    meas_ready_pct = 30;
    op_todo.push_back(make_op(OPC_X, 6, 0, 200));
    for (int i = 0; i < 10; i++) begin
      if (i % 2 == 0) send_fwd(make_op(OPC_MZ, 6, 0, 200));
      else send_fwd(make_op(OPC_MX, 7, 0, 200));
    end
    wait_ops_seen(10);
    for (int i = 0; i < 10; i++) begin
      logic raw;
      raw = 1'((i / 3) % 2);
      raw_todo.push_back(raw);
      if (i % 2 == 0) meas_want.push_back(outcome(seq, 6, 1'b0, 1'b1, raw));
      else meas_want.push_back(outcome(seq, 7, 1'b1, 1'b0, raw));
      seq++;
    end
    settle(200);
    check_ops("outcome backpressure");
    check_meas("outcome backpressure");

    // full flip queue, then full outcome queue
    meas_ready_pct = 0;
    for (int i = 0; i < 66; i++) send_fwd(make_op(OPC_MZ, 9, 0, 200));
    settle(200);
    check_level("full flip queue", 2, FLIPQ_DEPTH, 0);
    if (op_seen.size() != FLIPQ_DEPTH)
      fail($sformatf("%0d measures forwarded into a full flip queue", op_seen.size()));
    // Outcomes go only to measures already presented, so the last one waits for room.
    for (int i = 0; i < 66; i++) begin
      logic raw;
      raw = 1'(i % 3 == 0);
      if (i < 65) raw_todo.push_back(raw);
      meas_want.push_back(outcome(seq, 9, 1'b0, 1'b0, raw));
      seq++;
    end
    settle(200);
    check_level("full outcome queue", 1, FLIPQ_DEPTH, OUTQ_DEPTH);
    if (raw_ready) fail("outcome input ready with a full queue");
    if (raw_todo.size() != 0)
      fail($sformatf("%0d outcomes left at the input, none expected", raw_todo.size()));
    meas_ready_pct = 100;
    wait_ops_seen(66);
    raw_todo.push_back(1'b0);
    settle(200);
    check_ops("full queues");
    check_meas("full queues");
    check_level("full queues drained", 0);
    check_counts("full queues");

    // a clear with measures in flight
    send_fwd(make_op(OPC_MZ, 10, 0, 205));
    send_fwd(make_op(OPC_MZ, 11, 0, 205));
    send_fwd(make_op(OPC_MZ, 12, 0, 205));
    wait_ops_seen(3);
    raw_todo.push_back(1'b1);
    settle();
    check_level("measures in flight", 3, 3, 1);
    check_meas("measures in flight");
    do_clear();
    settle(5);
    check_level("measures in flight, cleared", 0);
    x = '0;
    check_frame("measures in flight, cleared", x, '0);

    // Two outcomes are owed to the cleared slots and go first, even with a slot waiting.
    send_fwd(make_op(OPC_MZ, 13, 0, 200));
    wait_ops_seen(4);
    raw_todo = '{0, 0, 1};
    want_discard += 2;
    meas_want.push_back(outcome(0, 13, 1'b0, 1'b0, 1'b1));
    settle();
    check_ops("discard after the clear");
    check_meas("discard after the clear");
    check_level("discard after the clear", 0);
    check_counts("discard after the clear");

    // reset with measures, outcomes and both output beats in flight
    op_ready_pct   = 0;
    meas_ready_pct = 0;
    op_todo.push_back(make_op(OPC_X, 20, 0, 200));
    op_todo.push_back(make_op(OPC_MZ, 20, 0, 200));
    op_todo.push_back(make_op(OPC_MZ, 21, 0, 200));
    op_todo.push_back(make_op(OPC_MZ, 22, 0, 200));
    settle();
    raw_todo = '{1, 0};
    settle();
    if (!op_out_valid || !meas_valid) fail("nothing in flight before the reset");
    op_todo.delete();
    raw_todo.delete();
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      #0.5;
      if (op_out_valid || meas_valid || op_in_ready || raw_ready)
        fail("a port offers or takes a transfer in reset");
      @(negedge clk);
    end
    op_seen.delete();
    meas_seen.delete();
    op_ready_pct   = 100;
    meas_ready_pct = 100;
    send_fwd(make_op(OPC_MZ, 20, 0, 200));
    rst_n = 1'b1;
    #0.5;
    if (!op_in_ready || !raw_ready) fail("inputs not ready in the first cycle after reset");
    want_bad = 0;
    want_late = 0;
    want_stamp = 0;
    want_unpaired = 0;
    want_discard = 0;
    n_bad = 0;
    n_late = 0;
    n_stamp = 0;
    n_unpaired = 0;
    n_discard = 0;
    wait_ops_seen(1);
    raw_todo.push_back(1'b1);
    meas_want.push_back(outcome(0, 20, 1'b0, 1'b0, 1'b1));
    settle();
    check_ops("after reset");
    check_meas("after reset");
    check_level("after reset", 0);
    check_frame("after reset", '0, '0);
    check_counts("after reset");
  endtask

  // MAIN
  initial begin
    string test;
    op_in_valid = 1'b0;
    raw_valid = 1'b0;
    op_out_ready = 1'b0;
    meas_ready = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "frame_smoke";
    $display("test %s", test);
    case (test)
      "frame_smoke": frame_smoke();
      "meas_smoke": meas_smoke();
      default: fail($sformatf("unknown test %s", test));
    endcase
    settle(10);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
