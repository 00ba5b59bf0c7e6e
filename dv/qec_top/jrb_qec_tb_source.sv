module jrb_qec_tb_source #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned USER_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  longint            cycle,
    output logic              tvalid,
    input  logic              tready,
    output logic [DATA_W-1:0] tdata,
    output logic [USER_W-1:0] tuser
);

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    longint            not_before;  // first cycle the beat may be presented
  } beat_t;

  beat_t  queue[$];
  int     valid_percent = 100;  // chance to start a ready beat in a cycle
  longint hold_until = 0;  // no new beat is started before this cycle
  longint sent = 0;
  longint last_handshake = -1;
  bit     start_in_reset = 0;  // may start a beat while rst_n is low, to offer it in the first cycle

  initial begin
    tvalid = 0;
    tdata  = '0;
    tuser  = '0;
  end

  task automatic push(input logic [DATA_W-1:0] data, input logic [USER_W-1:0] user,
                      input longint not_before = 0);
    beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.not_before = not_before;
    queue.push_back(beat);
  endtask

  function automatic void flush();
    queue.delete();
  endfunction

  function automatic bit idle();
    return queue.size() == 0 && !tvalid;
  endfunction

  // A beat is started at the edge that opens its cycle and held until its handshake.
  always @(posedge clk) begin
    if (!rst_n && !start_in_reset) begin
      tvalid <= 0;
    end else begin
      if (rst_n && tvalid && tready) begin
        sent++;
        last_handshake = cycle;
      end
      if (!tvalid || (rst_n && tready)) begin
        if (queue.size() > 0 && queue[0].not_before <= cycle + 1 && hold_until <= cycle + 1 &&
            (valid_percent >= 100 || $urandom_range(0, 99) < valid_percent)) begin
          tvalid <= 1;
          tdata  <= queue[0].data;
          tuser  <= queue[0].user;
          void'(queue.pop_front());
        end else begin
          tvalid <= 0;
        end
      end
    end
  end

endmodule
