module jrb_tb_res_mon (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          tvalid,
    output logic          tready,
    input  logic   [63:0] tdata,
    input  logic          tlast
);

  int                     ready_percent = 100;  // chance of TREADY high in a cycle
  bit                     hold_low;
  longint unsigned        record                                                   [$];
  int                     records;
  int                     beats;
  int                     errors;
  int                     cut_records;
  int                     dump_fd;  // record beats go to this file when open

  // PROTOCOL STATE
  bit                     stalled;
  logic            [63:0] stalled_data;
  logic                   stalled_last;
  bit                     in_record;

  initial begin
    tready = 0;
    records = 0;
    beats = 0;
    errors = 0;
    cut_records = 0;
    dump_fd = 0;
    hold_low = 0;
    stalled = 0;
    in_record = 0;
  end

  function automatic void fail(input string what);
    $error("result monitor: cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  function automatic int record_length(input logic [3:0] kind, input int first_beats);
    case (kind)
      4'd1: return 2;
      4'd2: return first_beats;
      4'd3: return 1;
      default: return -1;
    endcase
  endfunction

  // BACKPRESSURE
  always @(negedge clk) begin
    tready = !hold_low && ($urandom_range(0, 99) < ready_percent);
  end

  // RECORDS
  always @(posedge clk) begin
    if (!rst_n) begin
      if (tvalid) fail("TVALID high in reset");
      if (record.size() > 0) cut_records++;
      record.delete();
      stalled   = 0;
      in_record = 0;
    end else begin
      if (stalled && (!tvalid || tdata !== stalled_data || tlast !== stalled_last))
        fail("result beat changed or withdrawn while stalled");
      if (in_record && !tvalid) fail("TVALID dropped inside a record");
      stalled = tvalid && !tready;
      stalled_data = tdata;
      stalled_last = tlast;
      if (tvalid) in_record = 1;
      if (tvalid && tready) begin
        beats++;
        record.push_back(tdata);
        if (dump_fd != 0) $fdisplay(dump_fd, "%016h %0d", tdata, tlast);
        tb.u_sb.record_beat(tdata, tlast);
        if (tlast) begin
          int kind;
          kind = record[0][63:60];
          if (!(kind == 1 && record.size() == 2) && !(kind == 3 && record.size() == 1) &&
              !(kind == 2 && (record.size() == 3 || record.size() == 7)))
            fail($sformatf("record of type %0d closed after %0d beats", kind, record.size()));
          if (kind == 1 && record.size() == 2 && record[1][63:48] + record[1][47:32] != record[0][15:0])
            fail($sformatf(
                 "block record: survived %0d + failed %0d differ from shots %0d",
                 record[1][63:48],
                 record[1][47:32],
                 record[0][15:0]
                 ));
          records++;
          record.delete();
          in_record = 0;
        end
      end
    end
  end

endmodule
