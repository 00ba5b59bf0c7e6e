// Assertions on the register port handshakes, the clear pulse and the interrupt.
module jrb_qec_host_chk
  import jrb_qec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic [  AXIL_AW-1:0] s_axil_awaddr,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic [  AXIL_DW-1:0] s_axil_wdata,
    input logic [AXIL_DW/8-1:0] s_axil_wstrb,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic [  AXIL_AW-1:0] s_axil_araddr,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [  AXIL_DW-1:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp,

    // WRITE STATE
    input logic aw_held,
    input logic w_held,
    input logic wr_fire,
    input logic wr_apply,

    // CONTROL
    input logic clear,
    input logic counters,

    // INTERRUPT
    input logic            irq,
    input logic [NERR-1:0] err,
    input logic [NERR-1:0] irq_mask_err,
    input logic            stream_done,
    input logic            irq_mask_done,

    // closing rounds waiting for STREAM_DONE
    input logic [        3:0] close_valid,
    input logic [ROUND_W-1:0] close_target[4]
);

  logic aw_hs;
  logic w_hs;
  logic ar_hs;

  assign aw_hs = s_axil_awvalid && s_axil_awready;
  assign w_hs  = s_axil_wvalid && s_axil_wready;
  assign ar_hs = s_axil_arvalid && s_axil_arready;

  // CLOSE QUEUE
  // Entries fill from the oldest end, and their rounds never go back.
  a_close_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((close_valid + 4'd1) & close_valid) == '0);
  for (genvar i = 1; i < 4; i++) begin : g_close_order
    a_close_order :
    assert property (@(posedge clk) disable iff (!rst_n) close_valid[i] |-> !round_before(
        close_target[i], close_target[i-1]
    ));
  end

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> s_axil_awready && s_axil_wready &&
      s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // READY RULES
  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready == (!s_axil_bvalid && !aw_held) && s_axil_wready == (!s_axil_bvalid && !w_held));
  a_held_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_held && w_held));
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready == !s_axil_rvalid);

  // MASTER RULES
  a_aw_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // RESPONSES
  a_write_response_next :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |=> s_axil_bvalid);
  a_write_response_caused :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axil_bvalid ##1 s_axil_bvalid |-> $past(
      wr_fire
  ));
  a_write_fires_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> aw_hs || w_hs);
  a_read_response_next :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |=> s_axil_rvalid);
  a_read_response_caused :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axil_rvalid ##1 s_axil_rvalid |-> $past(
      ar_hs
  ));
  a_b_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));
  a_b_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_r_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == '0);

  // CLEAR AND COUNTERS
  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !clear);
  a_clear_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> $past(wr_apply));
  a_counters_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) counters |=> !counters);
  a_counters_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) counters |-> $past(wr_apply));

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == ($past(
      (err & irq_mask_err) != '0
  ) || $past(
      stream_done && irq_mask_done
  )));

  // COVER
  cp_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_hs && !w_hs ##[1:4] w_hs);
  cp_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_hs && !aw_hs ##[1:4] aw_hs);
  cp_write_and_read :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fire && ar_hs);
  cp_b_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

endmodule
