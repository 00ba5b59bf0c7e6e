module jrb_tb_axil (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    output logic          awvalid,
    input  logic          awready,
    output logic   [15:0] awaddr,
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
    output logic   [15:0] araddr,
    output logic   [ 2:0] arprot,
    input  logic          rvalid,
    output logic          rready,
    input  logic   [31:0] rdata,
    input  logic   [ 1:0] rresp
);

  longint b_cycle;  // cycle the last B response was first presented
  longint r_cycle;  // cycle the last R response was first presented
  longint aw_cycle;
  longint w_cycle;
  longint ar_cycle;
  int     immediate;  // requests that skip the wait for the falling edge
  int     timeout_cycles = 2000;
  bit     random_order = 1;
  int     errors;

  initial begin
    awvalid = 0;
    awaddr = '0;
    awprot = '0;
    wvalid = 0;
    wdata = '0;
    wstrb = '0;
    bready = 0;
    arvalid = 0;
    araddr = '0;
    arprot = '0;
    rready = 0;
    errors = 0;
    immediate = 0;
  end

  // NOTHING ACCEPTED IN RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) begin
        $error("axil: handshake signal high in reset (aw %0b w %0b ar %0b b %0b r %0b)", awready,
               wready, arready, bvalid, rvalid);
        errors++;
      end
    end
  end

  task automatic fail(input string what);
    /*verilator no_inline_task*/
    $error("axil: %s", what);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: register port stops answering");
      $finish;
    end
  endtask

  // RESPONSES
  // Waits with BREADY high for the B handshake of a write to addr.
  task automatic await_b(input logic [15:0] addr, output logic [1:0] resp);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!bvalid && waited < timeout_cycles);
    if (waited >= timeout_cycles) fail($sformatf("BVALID timeout at 0x%0h", addr));
    b_cycle = cycle;
    resp = bresp;
    @(negedge clk);
    bready = 0;
  endtask

  // Waits with RREADY high for the R handshake of a read of addr.
  task automatic await_r(input logic [15:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rvalid && waited < timeout_cycles);
    if (waited >= timeout_cycles) fail($sformatf("RVALID timeout at 0x%0h", addr));
    r_cycle = cycle;
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 0;
  endtask

  // WRITE
  // Presents AW and W together or one ahead of the other by a few cycles.
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    /*verilator no_inline_task*/
    int aw_lag;
    int w_lag;
    int waited;
    aw_lag = 0;
    w_lag  = 0;
    if (random_order) begin
      case ($urandom_range(
          0, 3
      ))
        1: aw_lag = $urandom_range(1, 2);
        2: w_lag = $urandom_range(1, 2);
        default: ;
      endcase
    end
    if (immediate > 0) immediate--;
    else @(negedge clk);
    fork
      begin
        repeat (aw_lag) @(negedge clk);
        awvalid = 1;
        awaddr  = addr;
        awprot  = 3'($urandom);
        waited  = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!(awready && rst_n) && waited < timeout_cycles);
        if (waited >= timeout_cycles) fail($sformatf("AWREADY timeout at 0x%0h", addr));
        aw_cycle = cycle;
        @(negedge clk);
        awvalid = 0;
      end
      begin
        int w_waited;
        repeat (w_lag) @(negedge clk);
        wvalid   = 1;
        wdata    = data;
        wstrb    = strb;
        w_waited = 0;
        do begin
          @(posedge clk);
          w_waited++;
        end while (!(wready && rst_n) && w_waited < timeout_cycles);
        if (w_waited >= timeout_cycles) fail($sformatf("WREADY timeout at 0x%0h", addr));
        @(negedge clk);
        wvalid = 0;
      end
    join
    bready = 1;
    await_b(addr, resp);
  endtask

  // READ
  // Two writes with the second AW and W presented right after the first handshake, while the
  // first write still waits for its B response.
  task automatic write_overlapped(input logic [15:0] first_addr, input logic [31:0] first_data,
                                  input logic [15:0] second_addr, input logic [31:0] second_data,
                                  output logic [1:0] first_resp, output logic [1:0] second_resp);
    /*verilator no_inline_task*/
    int waited;
    int responses;
    @(negedge clk);
    awvalid = 1;
    awaddr = first_addr;
    wvalid = 1;
    wdata = first_data;
    wstrb = 4'hF;
    bready = 1;
    responses = 0;
    fork
      begin
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!(awready && rst_n) && waited < timeout_cycles);
        @(negedge clk);
        awaddr = second_addr;
        do begin
          @(posedge clk);
          waited++;
        end while (!(awready && rst_n) && waited < timeout_cycles);
        if (waited >= timeout_cycles) fail("AWREADY timeout in an overlapped write");
        @(negedge clk);
        awvalid = 0;
      end
      begin
        int w_waited;
        w_waited = 0;
        do begin
          @(posedge clk);
          w_waited++;
        end while (!(wready && rst_n) && w_waited < timeout_cycles);
        @(negedge clk);
        wdata = second_data;
        do begin
          @(posedge clk);
          w_waited++;
        end while (!(wready && rst_n) && w_waited < timeout_cycles);
        if (w_waited >= timeout_cycles) fail("WREADY timeout in an overlapped write");
        @(negedge clk);
        wvalid = 0;
      end
      begin
        int b_waited;
        b_waited = 0;
        while (responses < 2 && b_waited < timeout_cycles) begin
          @(posedge clk);
          b_waited++;
          if (bvalid) begin
            if (responses == 0) first_resp = bresp;
            else second_resp = bresp;
            responses++;
          end
        end
        if (responses < 2) fail("BVALID timeout in an overlapped write");
      end
    join
    b_cycle = cycle;
    @(negedge clk);
    bready = 0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    /*verilator no_inline_task*/
    int waited;
    if (immediate > 0) immediate--;
    else @(negedge clk);
    arvalid = 1;
    araddr  = addr;
    arprot  = 3'($urandom);
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(arready && rst_n) && waited < timeout_cycles);
    if (waited >= timeout_cycles) fail($sformatf("ARREADY timeout at 0x%0h", addr));
    ar_cycle = cycle;
    @(negedge clk);
    arvalid = 0;
    rready  = 1;
    r_cycle = -1;
    await_r(addr, data, resp);
  endtask

  // CHECKED ACCESSES
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (resp !== 2'd0)
      fail($sformatf("write 0x%0h = 0x%0h answered %0d, expected OKAY", addr, data, resp));
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (resp !== expected)
      fail($sformatf("write 0x%0h = 0x%0h answered %0d, expected %0d", addr, data, resp, expected));
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== 2'd0) fail($sformatf("read 0x%0h answered %0d, expected OKAY", addr, resp));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    if (resp !== expected_resp)
      fail($sformatf("read 0x%0h answered %0d, expected %0d", addr, resp, expected_resp));
    else if (expected_resp == 2'd0 && data !== expected)
      fail($sformatf("read 0x%0h = 0x%08h, expected 0x%08h", addr, data, expected));
  endtask

  // TIMED ACCESSES
  // Issued at the falling edge the caller waits at, with BREADY or RREADY high from the start,
  // so that the handshake cycles and the cycle the response is first presented can be aimed
  // at each other. A write from here and a read from here may run at the same time.
  task automatic write_timed(input logic [15:0] addr, input logic [31:0] data, input int aw_lag,
                             input int w_lag, output logic [1:0] resp);
    /*verilator no_inline_task*/
    int waited;
    bready = 1;
    fork
      begin
        repeat (aw_lag) @(negedge clk);
        awvalid = 1;
        awaddr  = addr;
        awprot  = 3'($urandom);
        do @(posedge clk); while (!(awready && rst_n));
        aw_cycle = cycle;
        @(negedge clk);
        awvalid = 0;
      end
      begin
        repeat (w_lag) @(negedge clk);
        wvalid = 1;
        wdata  = data;
        wstrb  = 4'hF;
        do @(posedge clk); while (!(wready && rst_n));
        w_cycle = cycle;
        @(negedge clk);
        wvalid = 0;
      end
    join_none
    await_b(addr, resp);
  endtask

  task automatic read_timed(input logic [15:0] addr, output logic [31:0] data,
                            output logic [1:0] resp);
    /*verilator no_inline_task*/
    int waited;
    arvalid = 1;
    araddr  = addr;
    arprot  = 3'($urandom);
    rready  = 1;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(arready && rst_n) && waited < timeout_cycles);
    if (waited >= timeout_cycles) fail($sformatf("ARREADY timeout at 0x%0h", addr));
    ar_cycle = cycle;
    r_cycle  = -1;
    if (rvalid) fail($sformatf("RVALID in the cycle of the AR handshake at 0x%0h", addr));
    @(negedge clk);
    arvalid = 0;
    await_r(addr, data, resp);
  endtask

  // Drops every request at once, for a reset in mid-access.
  task automatic idle();
    /*verilator no_inline_task*/
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    arvalid = 0;
    rready  = 0;
  endtask

endmodule
