module jrb_tb_awg_mon (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          tvalid,
    output logic          tready,
    input  logic   [63:0] tdata,
    input  logic          tuser,
    input  logic          tlast
);

  int              ready_percent = 100;
  bit              hold_low;
  int              last_hold;  // cycles to hold the next TLAST beat
  longint unsigned packet                                           [$];
  int              packets;
  int              shot_packets;
  int              reset_packets;
  int              stall_cycles;  // beats presented with TREADY low
  int              longest_packet;

  initial begin
    tready = 0;
    packets = 0;
    shot_packets = 0;
    reset_packets = 0;
    stall_cycles = 0;
    longest_packet = 0;
    hold_low = 0;
    last_hold = 0;
  end

  // STALLS
  always @(negedge clk) begin
    tready = !hold_low && ($urandom_range(0, 99) < ready_percent);
    if (last_hold > 0 && tvalid && tlast) begin
      tready = 0;
      last_hold--;
    end
  end

  // PACKETS
  always @(posedge clk) begin
    if (!rst_n) begin
      packet.delete();
    end else begin
      if (tvalid && !tready) stall_cycles++;
      if (tvalid && tready) begin
        packet.push_back(tdata);
        if (tlast) begin
          packets++;
          if (packet.size() > longest_packet) longest_packet = packet.size();
          if (tuser || packet.size() > 1) shot_packets++;
          else reset_packets++;
          packet.delete();
        end
      end
    end
  end

endmodule
