// Formal harness of the single-qubit algebra's credits against the emitter's Clifford buffer.
module cliff1_credit_formal
  import jrb_pkg::*;
#(
    parameter  int unsigned DEPTH    = 4,
    localparam int unsigned PW       = $clog2(DEPTH),
    localparam int unsigned CREDIT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // INDICES
    input logic                in_valid,
    input logic [SHOTID_W-1:0] in_shot,
    input logic [    C1_W-1:0] in_idx,
    input logic                in_last,
    input logic                in_ilv_en,
    input logic [    C1_W-1:0] in_ilv_idx,

`include "jrb_credit_formal_ports.svh"
);

  // ALGEBRA
  logic   in_ready;
  logic   cliff_valid;
  cliff_t cliff_data;
  logic   credit;

  jrb_cliff1_group #(
      .DEPTH(DEPTH)
  ) u_group (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_shot   (in_shot),
      .in_idx    (in_idx),
      .in_last   (in_last),
      .in_ilv_en (in_ilv_en),
      .in_ilv_idx(in_ilv_idx),
      .flush     (flush),
      .keep_valid(keep_valid),
      .keep_id   (keep_id),
      .out_valid (cliff_valid),
      .out_data  (cliff_data),
      .credit    (credit)
  );

`include "jrb_credit_formal_env.svh"

  // CREDITS
  // Every credit is held by the algebra, by an item in its stages or output register, by a
  // buffer entry, or is on its way back after a pop or a flush, exactly once.
  logic [7:0] held;

  assign held = 8'(u_group.credits) + 8'(u_group.s1_valid) + 8'(u_group.s2_valid)
      + 8'(u_group.out_loaded) + 8'(u_inbuf.count) + 8'(u_inbuf.flushed) + 8'(u_inbuf.owed);

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) held == 8'(DEPTH));
  a_credit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(u_group.credits) + 8'(u_inbuf.count) <= 8'(DEPTH));
  a_send_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cliff_valid || (u_inbuf.count < (PW + 1)'(DEPTH)));
  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_group.credits <= CREDIT_W'(DEPTH));
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.owed <= (PW + 1)'(DEPTH));
  a_flushed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.flushed <= (PW + 1)'(DEPTH));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.count <= (PW + 1)'(DEPTH));

endmodule
