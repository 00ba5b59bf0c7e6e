module jrb_qec_tb_axil (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    output logic          awvalid,
    input  logic          awready,
    output logic   [11:0] awaddr,
    output logic   [ 2:0] awprot,
    output logic          wvalid,
    input  logic          wready,
    output logic   [31:0] wdata,
    output logic   [ 3:0] wstrb,
    input  logic          bvalid,
    output logic          bready,
    input  logic   [ 1:0] bresp,
    output logic          arvalid,
    input  logic          arready,
    output logic   [11:0] araddr,
    output logic   [ 2:0] arprot,
    input  logic          rvalid,
    output logic          rready,
    input  logic   [31:0] rdata,
    input  logic   [ 1:0] rresp
);

  int     errors = 0;
  int     timeout_cycles = 5000;
  bit     random_timing = 1;  // random AW/W skew and response-ready delays
  bit     check_held = 0;  // readiness while one half of a write is held
  longint aw_cycle = -1;  // handshake cycles of the last accesses
  longint w_cycle = -1;
  longint b_cycle = -1;
  longint ar_cycle = -1;
  longint r_cycle = -1;

  initial begin
    awvalid = 0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 0;
    arvalid = 0;
    araddr  = '0;
    arprot  = '0;
    rready  = 0;
  end

  task automatic fail(input string what);
    $error("axil: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  // TIMING MONITOR
  // A write response waits from the cycle after the later of AW and W to its B handshake, and a
  // read response from the cycle after AR to its R handshake.
  bit     aw_seen;
  bit     w_seen;
  longint write_done = -1;  // cycle of the later handshake of the pending write
  bit     b_waiting;
  longint read_done = -1;
  bit     r_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid)
        fail($sformatf("ready or response high in reset (aw %0b w %0b ar %0b b %0b r %0b)",
                       awready, wready, arready, bvalid, rvalid));
      aw_seen   = 0;
      w_seen    = 0;
      b_waiting = 0;
      r_waiting = 0;
      write_done = -1;
      read_done = -1;
    end else begin
      if ($isunknown({awready, wready, arready, bvalid, rvalid}))
        fail("X on a handshake output");

      // write channel
      if (!b_waiting && !aw_seen && !w_seen && (!awready || !wready))
        fail($sformatf("AWREADY %0b WREADY %0b low with no write response waiting", awready,
                       wready));
      if (check_held && !b_waiting && aw_seen && !w_seen && awready)
        fail("AWREADY high with a write address held");
      if (check_held && !b_waiting && w_seen && !aw_seen && wready)
        fail("WREADY high with write data held");
      if (!b_waiting && aw_seen && !w_seen && !wready) fail("WREADY low with a write address held");
      if (!b_waiting && w_seen && !aw_seen && !awready) fail("AWREADY low with write data held");
      if (b_waiting && (awready || wready))
        fail($sformatf("AWREADY %0b WREADY %0b high while a write response waits", awready, wready));
      if (b_waiting && awvalid && awready) fail("AW accepted while a write response waits");
      if (b_waiting && wvalid && wready) fail("W accepted while a write response waits");
      if (bvalid && !b_waiting) fail("BVALID without a completed write");
      if (b_waiting && cycle == write_done + 1 && !bvalid)
        fail("BVALID not high in the cycle after the write's last handshake");
      if (b_waiting && cycle <= write_done && bvalid) fail("BVALID early");
      if (bvalid && bready) begin
        b_waiting = 0;
        b_cycle   = cycle;
      end
      if (awvalid && awready && !b_waiting) begin
        aw_seen  = 1;
        aw_cycle = cycle;
      end
      if (wvalid && wready && !b_waiting) begin
        w_seen  = 1;
        w_cycle = cycle;
      end
      if (aw_seen && w_seen) begin
        aw_seen    = 0;
        w_seen     = 0;
        b_waiting  = 1;
        write_done = cycle;
      end

      // read channel
      if (!r_waiting && !arready) fail("ARREADY low with no read response waiting");
      if (r_waiting && rvalid === 1'b0 && cycle > read_done)
        fail("RVALID not high in the cycle after the AR handshake");
      if (rvalid && !r_waiting) fail("RVALID without a read");
      if (r_waiting && arvalid && arready && !(rvalid && rready))
        fail("AR accepted while a read response waits");
      if (rvalid && rready) begin
        r_waiting = 0;
        r_cycle   = cycle;
      end
      if (arvalid && arready && !r_waiting) begin
        r_waiting = 1;
        read_done = cycle;
        ar_cycle  = cycle;
      end
    end
  end

  // RESPONSES HELD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else fail("write response withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else fail("read response withdrawn or changed before its handshake");

  // PRESENT IN A GIVEN CYCLE
  // Waits for the clock edge that opens cycle c, so that a request assigned now is first
  // presented in cycle c.
  task automatic open_cycle(input longint c);
    while (cycle < c - 1) @(posedge clk);
  endtask

  task automatic wait_b(output logic [1:0] resp);
    int waited;
    waited = 0;
    bready <= random_timing ? ($urandom_range(0, 3) != 0) : 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (bvalid && bready) break;
      if (!bready) bready <= random_timing ? ($urandom_range(0, 2) != 0) : 1'b1;
    end while (waited < timeout_cycles);
    if (waited >= timeout_cycles) fail("BVALID timeout");
    resp = bresp;
    bready <= 0;
  endtask

  task automatic wait_r(output logic [31:0] data, output logic [1:0] resp);
    int waited;
    waited = 0;
    rready <= random_timing ? ($urandom_range(0, 3) != 0) : 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (rvalid && rready) break;
      if (!rready) rready <= random_timing ? ($urandom_range(0, 2) != 0) : 1'b1;
    end while (waited < timeout_cycles);
    if (waited >= timeout_cycles) fail("RVALID timeout");
    data = rdata;
    resp = rresp;
    rready <= 0;
  endtask

  // WRITE
  // AW and W may be skewed by a few cycles either way; with skew 0 both go together.
  task automatic write_skewed(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input int aw_lag, input int w_lag,
                              output logic [1:0] resp);
    fork
      begin
        repeat (aw_lag) @(posedge clk);
        awvalid <= 1;
        awaddr  <= addr;
        awprot  <= 3'($urandom);
        do @(posedge clk); while (!(awvalid && awready && rst_n));
        awvalid <= 0;
      end
      begin
        repeat (w_lag) @(posedge clk);
        wvalid <= 1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!(wvalid && wready && rst_n));
        wvalid <= 0;
      end
    join
    wait_b(resp);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int aw_lag;
    int w_lag;
    aw_lag = 0;
    w_lag  = 0;
    if (random_timing) begin
      case ($urandom_range(0, 3))
        1: aw_lag = $urandom_range(1, 2);
        2: w_lag = $urandom_range(1, 2);
        default: ;
      endcase
    end
    @(posedge clk);
    write_skewed(addr, data, strb, aw_lag, w_lag, resp);
  endtask

  // READ
  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    @(posedge clk);
    arvalid <= 1;
    araddr  <= addr;
    arprot  <= 3'($urandom);
    do @(posedge clk); while (!(arvalid && arready && rst_n));
    arvalid <= 0;
    wait_r(data, resp);
  endtask

  // TIMED ACCESSES
  // The request is first presented in cycle c; the handshake cycles are left in aw_cycle,
  // w_cycle and ar_cycle.
  task automatic write_at(input longint c, input logic [11:0] addr, input logic [31:0] data,
                          output logic [1:0] resp);
    open_cycle(c);
    write_skewed(addr, data, 4'hF, 0, 0, resp);
  endtask

  task automatic read_at(input longint c, input logic [11:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
    open_cycle(c);
    arvalid <= 1;
    araddr  <= addr;
    arprot  <= 3'($urandom);
    do @(posedge clk); while (!(arvalid && arready && rst_n));
    arvalid <= 0;
    wait_r(data, resp);
  endtask

  // CHECKED ACCESSES
  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (resp !== 2'd0) fail($sformatf("write 0x%03h = 0x%08h answered %0d", addr, data, resp));
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] expected);
    logic [1:0] resp;
    write(addr, data, strb, resp);
    if (resp !== expected)
      fail($sformatf("write 0x%03h strobes %04b answered %0d, expected %0d", addr, strb, resp,
                     expected));
  endtask

  task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== 2'd0) fail($sformatf("read 0x%03h answered %0d", addr, resp));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    if (resp !== expected_resp)
      fail($sformatf("read 0x%03h answered %0d, expected %0d", addr, resp, expected_resp));
    else if (data !== expected)
      fail($sformatf("read 0x%03h = 0x%08h, expected 0x%08h", addr, data, expected));
  endtask

  // Drops every request at once, for a reset in mid-access.
  task automatic idle();
    awvalid <= 0;
    wvalid  <= 0;
    bready  <= 0;
    arvalid <= 0;
    rready  <= 0;
  endtask

endmodule
