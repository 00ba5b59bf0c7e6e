module jrb_qec_tb_axis_chk #(
    parameter string       NAME = "axis",
    parameter bit          DUT_MASTER = 1,  // the block drives TVALID
    parameter int unsigned DATA_W = 8,
    parameter int unsigned USER_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser
);

  int errors = 0;

  // HOLD UNTIL TAKEN
  property held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tuser
    );
  endproperty

  assert property (held)
  else begin
    errors++;
    $error("%s: beat withdrawn or changed before its handshake", NAME);
  end

  // KNOWN HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tvalid, tready}
  ))
  else begin
    errors++;
    $error("%s: X on TVALID or TREADY", NAME);
  end

  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser}
  ))
  else begin
    errors++;
    $error("%s: X on a presented beat", NAME);
  end

  // NOTHING OFFERED OR ACCEPTED IN RESET
  if (DUT_MASTER) begin : g_master
    assert property (@(posedge clk) !rst_n |-> tvalid === 1'b0)
    else begin
      errors++;
      $error("%s: TVALID high in reset", NAME);
    end
  end else begin : g_slave
    assert property (@(posedge clk) !rst_n |-> tready === 1'b0)
    else begin
      errors++;
      $error("%s: TREADY high in reset", NAME);
    end
  end

endmodule
