// Starts the netlist from unknown state and checks that every control output is known out of reset.
module tb_reset;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  int   reset_cycles;
  int   idle_cycles;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic        s_axil_awvalid = 0;
  logic        s_axil_awready;
  logic [15:0] s_axil_awaddr = 0;
  logic [ 2:0] s_axil_awprot = 0;
  logic        s_axil_wvalid = 0;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata = 0;
  logic [ 3:0] s_axil_wstrb = 0;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 1;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid = 0;
  logic        s_axil_arready;
  logic [15:0] s_axil_araddr = 0;
  logic [ 2:0] s_axil_arprot = 0;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 1;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        m_axis_res_tvalid;
  logic        m_axis_res_tready = 1;
  logic [63:0] m_axis_res_tdata;
  logic        m_axis_res_tlast;
  logic        m_axis_awg_tvalid;
  logic        m_axis_awg_tready = 1;
  logic [63:0] m_axis_awg_tdata;
  logic        m_axis_awg_tuser;
  logic        m_axis_awg_tlast;
  logic        adc_valid = 0;
  logic [71:0] adc_data = 0;
  logic        irq;

  jrb_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .m_axis_res_tlast (m_axis_res_tlast),
      .m_axis_awg_tvalid(m_axis_awg_tvalid),
      .m_axis_awg_tready(m_axis_awg_tready),
      .m_axis_awg_tdata (m_axis_awg_tdata),
      .m_axis_awg_tuser (m_axis_awg_tuser),
      .m_axis_awg_tlast (m_axis_awg_tlast),
      .adc_valid        (adc_valid),
      .adc_data         (adc_data),
      .irq              (irq)
  );

  // CONTROL OUTPUTS
  localparam int NCONTROL = 15;

  logic  [NCONTROL-1:0] control;
  string                control_name[NCONTROL];
  logic                 handshake   [NCONTROL];

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    m_axis_res_tvalid,
    m_axis_res_tlast,
    m_axis_awg_tvalid,
    m_axis_awg_tuser,
    m_axis_awg_tlast,
    irq
  };

  initial begin
    control_name = '{
        "irq",
        "m_axis_awg_tlast",
        "m_axis_awg_tuser",
        "m_axis_awg_tvalid",
        "m_axis_res_tlast",
        "m_axis_res_tvalid",
        "s_axil_rresp[0]",
        "s_axil_rresp[1]",
        "s_axil_rvalid",
        "s_axil_arready",
        "s_axil_bresp[0]",
        "s_axil_bresp[1]",
        "s_axil_bvalid",
        "s_axil_wready",
        "s_axil_awready"
    };
    // ready and valid outputs, which the specification holds low in reset
    handshake = '{0, 0, 0, 1, 0, 1, 0, 0, 1, 1, 0, 0, 1, 1, 1};
  end

  // CHECKS
  int errors = 0;
  int checked = 0;

  function automatic void check_known(input string phase, input bit in_reset);
    for (int i = 0; i < NCONTROL; i++) begin
      checked++;
      if ($isunknown(control[i])) begin
        $error("cycle %0d, %s: %s is %b", cycle, phase, control_name[i], control[i]);
        errors++;
      end else if (in_reset && handshake[i] && control[i] !== 1'b0) begin
        $error("cycle %0d, %s: %s is high in reset", cycle, phase, control_name[i]);
        errors++;
      end
    end
  endfunction

  // MAIN
  initial begin
    int unknown_at_start;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 200;

    // The start has to be unknown, or the test proves nothing.
    #0.5;
    unknown_at_start = 0;
    for (int i = 0; i < NCONTROL; i++) unknown_at_start += $isunknown(control[i]);
    for (int i = 0; i < 64; i++) begin
      unknown_at_start += $isunknown(m_axis_awg_tdata[i]);
      unknown_at_start += $isunknown(m_axis_res_tdata[i]);
    end
    $display("%0d output bits unknown before the first clock edge", unknown_at_start);
    if (unknown_at_start == 0) begin
      $error("no output is unknown before the first edge, so the run did not start from X");
      errors++;
    end

    // in reset, after each edge
    repeat (reset_cycles) begin
      @(negedge clk);
      check_known("in reset", 1);
    end
    rst_n = 1;

    // the first cycle out of reset, before its edge
    #0.1;
    check_known("first cycle out of reset", 0);

    // out of reset, with idle inputs and every consumer ready
    repeat (idle_cycles) begin
      @(negedge clk);
      check_known("out of reset", 0);
    end

    $display("%0d reset cycles, %0d idle cycles, %0d output checks, %0d errors", reset_cycles,
             idle_cycles, checked, errors);
    if (errors == 0 && checked > 0) $display("TEST PASSED: gl_reset");
    else begin
      $display("TEST FAILED: gl_reset");
      $fatal(1, "unknown control output");
    end
    $finish;
  end

endmodule
