// Formal harness of one correction queue against a reference queue of the rows it must hold.
module qec_corrq_formal
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned NDATA   = 9,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               push,
    input logic [ROUND_W-1:0] push_round,
    input logic [  NDATA-1:0] push_bits,
    input logic               ready
);

  logic               valid;
  logic [ROUND_W-1:0] round;
  logic [  NDATA-1:0] bits;
  logic [COUNT_W-1:0] count;

  jrb_qec_dec_corrq #(
      .NDATA(NDATA),
      .DEPTH(DEPTH)
  ) u_corrq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push),
      .push_round(push_round),
      .push_bits (push_bits),
      .valid     (valid),
      .ready     (ready),
      .round     (round),
      .bits      (bits),
      .count     (count)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // REFERENCE QUEUE, head at 0
  typedef struct packed {
    logic [ROUND_W-1:0] round;
    logic [NDATA-1:0]   bits;
  } row_t;

  row_t [DEPTH-1:0] ref_q;
  logic [COUNT_W-1:0] ref_count;
  logic ref_pop;

  assign ref_pop = ready && (ref_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_count <= '0;
    end else begin
      logic [COUNT_W-1:0] left;
      left = ref_count - COUNT_W'(ref_pop);
      if (ref_pop) begin
        for (int i = 0; i + 1 < DEPTH; i++) ref_q[i] <= ref_q[i+1];
      end
      if (push && (int'(left) < DEPTH)) ref_q[left] <= '{round: push_round, bits: push_bits};
      ref_count <= left + COUNT_W'(push);
    end
  end

  // ENVIRONMENT
  // The decoder issues a row only while the queue and its two-stage pipeline have room, so a
  // push never meets a full queue that is not popped in the same cycle.
  always_comb begin
    if (rst_n && push) assume ((int'(ref_count) < DEPTH) || ref_pop);
  end

  // PROPERTIES
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == ref_count);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (ref_count != '0));
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid || ((round == ref_q[0].round) && (bits == ref_q[0].bits)));

  // induction strengthening: every held row matches the reference
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    i_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (COUNT_W'(i) >= ref_count) || (u_corrq.row_q[i] == ref_q[i]));
  end

endmodule
