`ifndef QEC_D
`define QEC_D 5
`endif

module tb_qec;
  import jrb_qec_pkg::*;
  import jrb_qec_tb_pkg::*;

  localparam int unsigned D = `QEC_D;
  localparam int unsigned S = (D * D - 1) / 2;
  localparam int unsigned NDATA = D * D;

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;
  longint watchdog_limit = 2000000;
  int     errors = 0;
  string  test_name;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [   AXIL_AW-1:0] s_axil_awaddr;
  logic [           2:0] s_axil_awprot;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [   AXIL_DW-1:0] s_axil_wdata;
  logic [ AXIL_DW/8-1:0] s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [   AXIL_AW-1:0] s_axil_araddr;
  logic [           2:0] s_axil_arprot;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [   AXIL_DW-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  s_axis_syn_tvalid;
  logic                  s_axis_syn_tready;
  logic [       2*S-1:0] s_axis_syn_tdata;
  logic [SYN_USER_W-1:0] s_axis_syn_tuser;
  logic                  s_axis_op_tvalid;
  logic                  s_axis_op_tready;
  logic [      OP_W-1:0] s_axis_op_tdata;
  logic                  s_axis_op_tuser;  // the source's own, not a port
  logic                  m_axis_op_tvalid;
  logic                  m_axis_op_tready;
  logic [      OP_W-1:0] m_axis_op_tdata;
  logic [ OP_USER_W-1:0] m_axis_op_tuser;
  logic                  s_axis_meas_tvalid;
  logic                  s_axis_meas_tready;
  logic [     RAW_W-1:0] s_axis_meas_tdata;
  logic                  s_axis_meas_tuser;  // the source's own, not a port
  logic                  m_axis_meas_tvalid;
  logic                  m_axis_meas_tready;
  logic [    MEAS_W-1:0] m_axis_meas_tdata;
  logic                  m_axis_meas_tuser;  // the sink's own, not a port
  logic                  irq;

  assign m_axis_meas_tuser = 1'b0;

  jrb_qec
`ifndef QEC_TB_NETLIST
  #(
      .D(D)
  )
`endif
  dut (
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

  // REGISTER MASTER
  jrb_qec_tb_axil u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // STREAM DRIVERS AND SINKS
  jrb_qec_tb_source #(
      .DATA_W(2 * S),
      .USER_W(SYN_USER_W)
  ) u_syn (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_syn_tvalid),
      .tready(s_axis_syn_tready),
      .tdata (s_axis_syn_tdata),
      .tuser (s_axis_syn_tuser)
  );

  jrb_qec_tb_source #(
      .DATA_W(OP_W),
      .USER_W(1)
  ) u_op (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_op_tvalid),
      .tready(s_axis_op_tready),
      .tdata (s_axis_op_tdata),
      .tuser (s_axis_op_tuser)
  );

  jrb_qec_tb_source #(
      .DATA_W(RAW_W),
      .USER_W(1)
  ) u_raw (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_meas_tvalid),
      .tready(s_axis_meas_tready),
      .tdata (s_axis_meas_tdata),
      .tuser (s_axis_meas_tuser)
  );

  jrb_qec_tb_sink #(
      .DATA_W(OP_W),
      .USER_W(OP_USER_W)
  ) u_op_out (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_op_tvalid),
      .tready(m_axis_op_tready),
      .tdata (m_axis_op_tdata),
      .tuser (m_axis_op_tuser)
  );

  jrb_qec_tb_sink #(
      .DATA_W(MEAS_W),
      .USER_W(1)
  ) u_meas_out (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_meas_tvalid),
      .tready(m_axis_meas_tready),
      .tdata (m_axis_meas_tdata),
      .tuser (m_axis_meas_tuser)
  );

  // STREAM PROTOCOL CHECKS
  jrb_qec_tb_axis_chk #(
      .NAME("s_axis_syn"),
      .DUT_MASTER(0),
      .DATA_W(2 * S),
      .USER_W(SYN_USER_W)
  ) u_chk_syn (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_syn_tvalid),
      .tready(s_axis_syn_tready),
      .tdata (s_axis_syn_tdata),
      .tuser (s_axis_syn_tuser)
  );

  jrb_qec_tb_axis_chk #(
      .NAME("s_axis_op"),
      .DUT_MASTER(0),
      .DATA_W(OP_W),
      .USER_W(1)
  ) u_chk_op (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_op_tvalid),
      .tready(s_axis_op_tready),
      .tdata (s_axis_op_tdata),
      .tuser (s_axis_op_tuser)
  );

  jrb_qec_tb_axis_chk #(
      .NAME("s_axis_meas"),
      .DUT_MASTER(0),
      .DATA_W(RAW_W),
      .USER_W(1)
  ) u_chk_raw (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_meas_tvalid),
      .tready(s_axis_meas_tready),
      .tdata (s_axis_meas_tdata),
      .tuser (s_axis_meas_tuser)
  );

  jrb_qec_tb_axis_chk #(
      .NAME("m_axis_op"),
      .DUT_MASTER(1),
      .DATA_W(OP_W),
      .USER_W(OP_USER_W)
  ) u_chk_op_out (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_op_tvalid),
      .tready(m_axis_op_tready),
      .tdata (m_axis_op_tdata),
      .tuser (m_axis_op_tuser)
  );

  jrb_qec_tb_axis_chk #(
      .NAME("m_axis_meas"),
      .DUT_MASTER(1),
      .DATA_W(MEAS_W),
      .USER_W(1)
  ) u_chk_meas_out (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_meas_tvalid),
      .tready(m_axis_meas_tready),
      .tdata (m_axis_meas_tdata),
      .tuser (m_axis_meas_tuser)
  );

  // TESTBENCH COVER POINTS
  jrb_qec_tb_cover u_cover (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil_arvalid(s_axil_arvalid),
      .axil_arready(s_axil_arready),
      .axil_araddr (s_axil_araddr),
      .axil_rvalid (s_axil_rvalid),
      .axil_rready (s_axil_rready),
      .axil_rdata  (s_axil_rdata),
      .axil_rresp  (s_axil_rresp),
      .syn_tvalid  (s_axis_syn_tvalid),
      .syn_tready  (s_axis_syn_tready),
      .syn_tuser   (s_axis_syn_tuser),
      .op_tvalid   (m_axis_op_tvalid),
      .op_tready   (m_axis_op_tready),
      .op_tuser    (m_axis_op_tuser)
  );

  // REFERENCE MODEL
  jrb_qec_tb_sb #(
      .D(D)
  ) u_sb (
      .cycle(cycle)
  );

  // PLANT
  qec_plant plant;

  initial plant = new(D);

  // MONITOR
  // Hands every port event to the plant and the model in the order the model takes them within a
  // cycle: ops, syndrome beats, ops first presented on m_axis_op, raw outcomes; then the
  // correction rows applied, the corrected outcomes first presented, and the register writes
  // that take effect at the end of the cycle.
  bit             op_out_waiting;  // beat presented and not taken at the last edge
  bit             meas_out_waiting;
  int unsigned    round_next = 0;  // round of the next accepted beat
  int unsigned    planned_round = 0;  // round of the next beat pushed to the source
  longint         rounds_accepted = 0;
  int             raw_latency_min = 4;
  int             raw_latency_max = 40;
  int             manual_raw = 0;  // forwarded measures whose raw outcome a test sends itself
  longint         last_raw_time = 0;
  qec_shot        perfect_wait[$];
  longint         forward_cycle[$];  // first presentation of each forwarded op
  longint         clear_cycle = -1;  // cycle the last clear took
  longint         counters_cycle = -1;
  longint         rounds_base = 0;
  longint         discards_base = 0;
  longint         reset_release = -1;  // first cycle out of the last reset
  bit             reset_seen = 0;
  longint         next_beat_time = 0;  // rate of syndrome rounds
  bit             stream_open = 0;  // from the accepted beats, as the specification defines it
  bit [4:0]       user_flip[int];  // TUSER bits toggled on noisy beat k of the next shot
  longint         syn_stall_cycles = 0;  // beat presented and not taken
  longint         raw_stall_cycles = 0;
  longint         op_stall_cycles = 0;
  int             extra_final_qubits[$];  // more measures stamped T+1 in the next shot
  bit             hold_perfect = 0;  // keeps the PERFECT beat back
  longint         syn_taken[$];  // recent handshake cycles of each input
  longint         op_taken[$];
  longint         raw_taken[$];
  longint         row_cycle[$];  // correction rows applied: cycle, type, bits
  int             row_type[$];
  mask_t          row_bits[$];

  // register write tracking: a write takes effect at the end of its later handshake
  bit             aw_taken;
  bit             w_taken;
  logic [AXIL_AW-1:0] write_addr;
  logic [AXIL_DW-1:0] write_data;
  logic [AXIL_DW/8-1:0] write_strb;
  longint         ctrl_cycle = -1;  // cycle of the pending CTRL action
  logic [1:0]     ctrl_action;
  logic [31:0]    config_shadow = 32'h1;
  logic [31:0]    irq_mask_shadow = 0;

  always @(posedge clk) begin
    bit raw;
    if (!rst_n) begin
      op_out_waiting   = 0;
      meas_out_waiting = 0;
      aw_taken = 0;
      w_taken = 0;
      ctrl_cycle = -1;
    end else begin
      // register write completing in this cycle; ERR counts are taken before the cycle's events
      if (s_axil_awvalid && s_axil_awready && !aw_taken) begin
        aw_taken   = 1;
        write_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready && !w_taken) begin
        w_taken    = 1;
        write_data = s_axil_wdata;
        write_strb = s_axil_wstrb;
      end
      if (aw_taken && w_taken && write_strb == 4'hF && {write_addr[AXIL_AW-1:2], 2'b00} == REG_ERR)
        u_sb.err_snapshot();
      if (aw_taken && w_taken && write_strb == 4'hF && {write_addr[AXIL_AW-1:2], 2'b00} == REG_EVENT)
        u_sb.event_snapshot();

      if (s_axis_syn_tvalid && !s_axis_syn_tready) syn_stall_cycles++;
      if (s_axis_meas_tvalid && !s_axis_meas_tready) raw_stall_cycles++;
      if (s_axis_op_tvalid && !s_axis_op_tready) op_stall_cycles++;

      // ops in
      if (s_axis_op_tvalid && s_axis_op_tready) begin
        u_sb.op(s_axis_op_tdata, round_next);
        plant.op_accepted(s_axis_op_tdata, round_next);
        op_taken.push_back(cycle);
        if (op_taken.size() > 256) void'(op_taken.pop_front());
      end

      // syndrome beats
      if (s_axis_syn_tvalid && s_axis_syn_tready) begin
        u_sb.syndrome(s_axis_syn_tdata, s_axis_syn_tuser);
        syn_taken.push_back(cycle);
        if (syn_taken.size() > 256) void'(syn_taken.pop_front());
        if (s_axis_syn_tuser[SYN_FINAL] && s_axis_syn_tuser[SYN_PERFECT] && perfect_wait.size() > 0)
          perfect_wait.pop_front().perfect_cycle = cycle;
        round_next++;
        rounds_accepted++;
        if (s_axis_syn_tuser[SYN_FIRST]) stream_open = 1;
        if (s_axis_syn_tuser[SYN_FINAL] && stream_open) stream_open = 0;
      end

      // Nothing is loaded into an output register in the clear cycle, so no beat is first
      // presented in the cycle after it. One first presented in the clear cycle was loaded before.
      if (clear_cycle >= 0 && cycle == clear_cycle + 1 &&
          ((m_axis_op_tvalid && !op_out_waiting) || (m_axis_meas_tvalid && !meas_out_waiting))) begin
        errors++;
        $error("a new beat presented on an output in cycle %0d, the first after the clear", cycle);
      end

      // ops first presented
      if (m_axis_op_tvalid && !op_out_waiting) begin
        u_sb.forward(m_axis_op_tdata, m_axis_op_tuser);
        forward_cycle.push_back(cycle);
        if (plant.forwarded(m_axis_op_tdata, m_axis_op_tuser, raw)) begin
          if (manual_raw > 0) begin
            manual_raw--;
          end else begin
            longint at;
            at = cycle + $urandom_range(raw_latency_min, raw_latency_max);
            if (at < last_raw_time) at = last_raw_time;
            last_raw_time = at;
            u_raw.push(RAW_W'({$urandom_range(0, 127), raw}), 0, at);
          end
        end
      end
      op_out_waiting = m_axis_op_tvalid && !m_axis_op_tready;

      // raw outcomes
      if (s_axis_meas_tvalid && s_axis_meas_tready) begin
        u_sb.outcome(s_axis_meas_tdata[0]);
        raw_taken.push_back(cycle);
        if (raw_taken.size() > 256) void'(raw_taken.pop_front());
        void'(plant.raw_accepted());
      end

      // corrections applied by the frame unit
`ifndef QEC_TB_NETLIST
      if (dut.corr_x_bus.valid && dut.corr_x_bus.ready) begin
        u_sb.commit(TYPE_X, dut.corr_x_bus.round, mask_t'(dut.corr_x_bus.bits));
        plant.correction(TYPE_X, dut.corr_x_bus.round, mask_t'(dut.corr_x_bus.bits));
        log_row(TYPE_X, mask_t'(dut.corr_x_bus.bits));
      end
      if (dut.corr_z_bus.valid && dut.corr_z_bus.ready) begin
        u_sb.commit(TYPE_Z, dut.corr_z_bus.round, mask_t'(dut.corr_z_bus.bits));
        plant.correction(TYPE_Z, dut.corr_z_bus.round, mask_t'(dut.corr_z_bus.bits));
        log_row(TYPE_Z, mask_t'(dut.corr_z_bus.bits));
      end
`else
      // A netlist has no correction interface to watch, so the plant takes the model's rows as
      // the model commits them. The rows then reach the checks only through the ports.
      for (int t = 0; t < 2; t++) begin
        while (u_sb.rows_owed(t) > 0) begin
          plant.correction(t, u_sb.row_round[t][0], u_sb.row_bits[t][0]);
          log_row(t, u_sb.row_bits[t][0]);
          void'(u_sb.row_round[t].pop_front());
          void'(u_sb.row_bits[t].pop_front());
        end
      end
`endif

      // corrected outcomes first presented
      if (m_axis_meas_tvalid && !meas_out_waiting) begin
        u_sb.meas(m_axis_meas_tdata);
        plant.outcome(m_axis_meas_tdata, cycle);
      end
      meas_out_waiting = m_axis_meas_tvalid && !m_axis_meas_tready;

      // CTRL action of the cycle after the write
      if (ctrl_cycle == cycle) begin
        if (ctrl_action[1]) begin
          u_sb.counters();
          rounds_base = rounds_accepted;
          discards_base = plant.expected_discards;
          counters_cycle = cycle;
        end
        if (ctrl_action[0]) begin
          if (s_axis_syn_tready || s_axis_op_tready || s_axis_meas_tready) begin
            errors++;
            $error("a stream input is ready in the clear cycle %0d (syn %0b op %0b meas %0b)",
                   cycle, s_axis_syn_tready, s_axis_op_tready, s_axis_meas_tready);
          end
          u_sb.clear();
          plant.clear();
          stream_open = 0;
          clear_cycle = cycle;
        end
        ctrl_cycle = -1;
      end

      // register writes, in effect at the end of this cycle
      if (aw_taken && w_taken) begin
        aw_taken = 0;
        w_taken  = 0;
        if (write_strb == 4'hF) write_effect({write_addr[AXIL_AW-1:2], 2'b00}, write_data);
      end
    end
  end

  function automatic void log_row(int t, mask_t bits);
    row_cycle.push_back(cycle);
    row_type.push_back(t);
    row_bits.push_back(bits);
    if (row_cycle.size() > 4096) begin
      void'(row_cycle.pop_front());
      void'(row_type.pop_front());
      void'(row_bits.pop_front());
    end
  endfunction

  function automatic void write_effect(logic [AXIL_AW-1:0] addr, logic [31:0] data);
    case (addr)
      REG_CTRL: begin
        if (data[1:0] != 0) begin
          ctrl_cycle  = cycle + 1;
          ctrl_action = data[1:0];
        end
      end
      REG_CONFIG: begin
        config_shadow = data & 32'h3;
        u_sb.set_config(data[0], data[1]);
      end
      REG_ERR: u_sb.err_clear(data[NERR-1:0]);
      REG_EVENT: u_sb.event_clear(data[0]);
      REG_IRQ_MASK: irq_mask_shadow = data & 32'h1007F;
      default: ;
    endcase
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $error("watchdog");
      $finish;
    end
  end

  `include "jrb_qec_tb_tasks.svh"
  `include "jrb_qec_tb_tests.svh"
  `include "jrb_qec_tb_tests_random.svh"
  `include "jrb_qec_tb_tests_plan.svh"

  initial begin
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "qec_zmem_p0";
    $display("test %s at D = %0d", test_name, D);
    run_test(test_name);
    finish();
  end

endmodule
