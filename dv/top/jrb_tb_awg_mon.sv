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
  int              cz_hold_max;  // longest hold of a beat that starts a CZ, 0 for none
  int              cz_hold_left;
  bit              cz_armed;  // the beat presented next has not been held yet
  int              cz_inside;  // beats to a second hold while the CZ runs
  int              cz_holds;
  int              aim_beats                                        [$];  // beats of a shot to hold
  int              aim_hold;  // cycles each aimed beat is held
  int              aim_left;
  int              aim_holds;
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
    cz_hold_max = 0;
    cz_hold_left = 0;
    cz_armed = 1;
    cz_inside = 0;
    cz_holds = 0;
    aim_hold = 1;
    aim_left = 0;
    aim_holds = 0;
  end

  function automatic bit starts_cz(input logic [63:0] data);
    for (int q = 0; q < 8; q++) if (data[8*q+:3] == 3'd4) return 1;
    return 0;
  endfunction

  // STALLS
  always @(negedge clk) begin
    tready = !hold_low && ($urandom_range(0, 99) < ready_percent);
    if (last_hold > 0 && tvalid && tlast) begin
      tready = 0;
      last_hold--;
    end
    if (cz_hold_max > 0 && cz_armed && tvalid && (starts_cz(tdata) || cz_inside == 1)) begin
      cz_hold_left = $urandom_range(1, cz_hold_max);
      cz_armed = 0;
      cz_holds++;
    end
    if (cz_hold_left > 0) begin
      tready = 0;
      cz_hold_left--;
    end

    // Beat t of a shot is presented while t beats of its packet have been taken.
    while (aim_beats.size() > 0 && aim_beats[0] < packet.size()) void'(aim_beats.pop_front());
    if (aim_left == 0 && tvalid && aim_beats.size() > 0 && aim_beats[0] == packet.size()) begin
      void'(aim_beats.pop_front());
      aim_left = aim_hold;
      aim_holds++;
    end
    if (aim_left > 0) begin
      tready = 0;
      aim_left--;
    end
  end

  // PACKETS
  always @(posedge clk) begin
    if (!rst_n) begin
      packet.delete();
    end else begin
      if (tvalid && !tready) stall_cycles++;
      if (tvalid && tready) begin
        cz_armed = 1;
        if (cz_hold_max > 0 && starts_cz(tdata)) cz_inside = $urandom_range(2, 15);
        else if (cz_inside > 0) cz_inside--;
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
