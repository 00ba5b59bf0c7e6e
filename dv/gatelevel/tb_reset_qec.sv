// Starts the decoder block's netlist from unknown state and checks its control outputs out of reset.
module tb_reset_qec;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  int   reset_cycles;
  int   idle_cycles;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  localparam int SYN_W = 24;  // both types' outcomes at D = 5

  logic             s_axil_awvalid = 0;
  logic             s_axil_awready;
  logic [     11:0] s_axil_awaddr = 0;
  logic [      2:0] s_axil_awprot = 0;
  logic             s_axil_wvalid = 0;
  logic             s_axil_wready;
  logic [     31:0] s_axil_wdata = 0;
  logic [      3:0] s_axil_wstrb = 0;
  logic             s_axil_bvalid;
  logic             s_axil_bready = 1;
  logic [      1:0] s_axil_bresp;
  logic             s_axil_arvalid = 0;
  logic             s_axil_arready;
  logic [     11:0] s_axil_araddr = 0;
  logic [      2:0] s_axil_arprot = 0;
  logic             s_axil_rvalid;
  logic             s_axil_rready = 1;
  logic [     31:0] s_axil_rdata;
  logic [      1:0] s_axil_rresp;
  logic             s_axis_syn_tvalid = 0;
  logic             s_axis_syn_tready;
  logic [SYN_W-1:0] s_axis_syn_tdata = 0;
  logic [      4:0] s_axis_syn_tuser = 0;
  logic             s_axis_op_tvalid = 0;
  logic             s_axis_op_tready;
  logic [     63:0] s_axis_op_tdata = 0;
  logic             m_axis_op_tvalid;
  logic             m_axis_op_tready = 1;
  logic [     63:0] m_axis_op_tdata;
  logic [      1:0] m_axis_op_tuser;
  logic             s_axis_meas_tvalid = 0;
  logic             s_axis_meas_tready;
  logic [      7:0] s_axis_meas_tdata = 0;
  logic             m_axis_meas_tvalid;
  logic             m_axis_meas_tready = 1;
  logic [     31:0] m_axis_meas_tdata;
  logic             irq;

  jrb_qec u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axis_syn_tvalid (s_axis_syn_tvalid),
      .s_axis_syn_tready (s_axis_syn_tready),
      .s_axis_syn_tdata  (s_axis_syn_tdata),
      .s_axis_syn_tuser  (s_axis_syn_tuser),
      .s_axis_op_tvalid  (s_axis_op_tvalid),
      .s_axis_op_tready  (s_axis_op_tready),
      .s_axis_op_tdata   (s_axis_op_tdata),
      .m_axis_op_tvalid  (m_axis_op_tvalid),
      .m_axis_op_tready  (m_axis_op_tready),
      .m_axis_op_tdata   (m_axis_op_tdata),
      .m_axis_op_tuser   (m_axis_op_tuser),
      .s_axis_meas_tvalid(s_axis_meas_tvalid),
      .s_axis_meas_tready(s_axis_meas_tready),
      .s_axis_meas_tdata (s_axis_meas_tdata),
      .m_axis_meas_tvalid(m_axis_meas_tvalid),
      .m_axis_meas_tready(m_axis_meas_tready),
      .m_axis_meas_tdata (m_axis_meas_tdata),
      .irq               (irq)
  );

  // CONTROL OUTPUTS
  localparam int NCONTROL = 15;

  logic  [NCONTROL-1:0] control;
  string                control_name[NCONTROL];
  logic                 low_in_reset[NCONTROL];
  logic                 first_after [NCONTROL];  // x where the interface leaves it free

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    s_axis_syn_tready,
    s_axis_op_tready,
    m_axis_op_tvalid,
    s_axis_meas_tready,
    m_axis_meas_tvalid,
    irq
  };

  // values of the interface document's reset table
  initial begin
    control_name = '{
        "irq",
        "m_axis_meas_tvalid",
        "s_axis_meas_tready",
        "m_axis_op_tvalid",
        "s_axis_op_tready",
        "s_axis_syn_tready",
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
    low_in_reset = '{1, 1, 1, 1, 1, 1, 0, 0, 1, 1, 0, 0, 1, 1, 1};
    first_after = '{0, 0, 1, 0, 1, 1, 'x, 'x, 0, 1, 'x, 'x, 0, 1, 1};
  end

  // CHECKS
  int errors = 0;
  int checked = 0;

  function automatic void check_known(input string phase, input bit in_reset, input bit first);
    for (int i = 0; i < NCONTROL; i++) begin
      checked++;
      if ($isunknown(control[i])) begin
        $error("cycle %0d, %s: %s is %b", cycle, phase, control_name[i], control[i]);
        errors++;
      end else if (in_reset && low_in_reset[i] && control[i] !== 1'b0) begin
        $error("cycle %0d, %s: %s is high in reset", cycle, phase, control_name[i]);
        errors++;
      end else if (first && !$isunknown(first_after[i]) && control[i] !== first_after[i]) begin
        $error("cycle %0d, %s: %s is %b, the interface gives %b", cycle, phase, control_name[i],
               control[i], first_after[i]);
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
    for (int i = 0; i < 64; i++) unknown_at_start += $isunknown(m_axis_op_tdata[i]);
    for (int i = 0; i < 32; i++) begin
      unknown_at_start += $isunknown(m_axis_meas_tdata[i]);
      unknown_at_start += $isunknown(s_axil_rdata[i]);
    end
    $display("%0d output bits unknown before the first clock edge", unknown_at_start);
    if (unknown_at_start == 0) begin
      $error("no output is unknown before the first edge, so the run did not start from X");
      errors++;
    end

    // in reset, after each edge
    repeat (reset_cycles) begin
      @(negedge clk);
      check_known("in reset", 1, 0);
    end
    rst_n = 1;

    // the first cycle out of reset, before its edge
    #0.1;
    check_known("first cycle out of reset", 0, 1);

    // out of reset, with idle inputs and every consumer ready
    repeat (idle_cycles) begin
      @(negedge clk);
      check_known("out of reset", 0, 0);
    end

    $display("%0d reset cycles, %0d idle cycles, %0d output checks, %0d errors", reset_cycles,
             idle_cycles, checked, errors);
    if (errors == 0 && checked > 0) $display("TEST PASSED: gl_reset_qec");
    else begin
      $display("TEST FAILED: gl_reset_qec");
      $fatal(1, "unknown control output");
    end
    $finish;
  end

endmodule
