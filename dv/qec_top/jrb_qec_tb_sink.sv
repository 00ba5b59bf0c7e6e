module jrb_qec_tb_sink #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned USER_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  longint            cycle,
    input  logic              tvalid,
    output logic              tready,
    input  logic [DATA_W-1:0] tdata,
    input  logic [USER_W-1:0] tuser
);

  int     ready_percent = 100;  // chance of TREADY high in a cycle
  longint hold_until = 0;  // TREADY low before this cycle
  longint received = 0;
  longint last_handshake = -1;

  initial tready = 0;

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      received++;
      last_handshake = cycle;
    end
    if (hold_until > cycle + 1) tready <= 0;
    else tready <= ready_percent >= 100 || $urandom_range(0, 99) < ready_percent;
  end

endmodule
