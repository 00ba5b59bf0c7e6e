// Formal harness of one emitter op queue against a queue of the ops it must hold.
module emit_opq_formal
  import jrb_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    parameter  int unsigned START = 4,
    localparam int unsigned PW    = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic        wr_valid,
    input logic  [2:0] wr_count,
    input slot_t [3:0] wr_data,
    input logic        pop,
    input logic        truncate,
    input logic        clear
);

  logic  wr_room;
  logic  head_valid;
  slot_t head;
  logic  start_ok;

  jrb_emit_opq #(
      .DEPTH(DEPTH),
      .START(START)
  ) u_opq (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wr_valid),
      .wr_count  (wr_count),
      .wr_data   (wr_data),
      .wr_room   (wr_room),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop),
      .start_ok  (start_ok),
      .truncate  (truncate),
      .clear     (clear)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // REFERENCE QUEUE, head at 0
  slot_t [DEPTH-1:0] ref_q;
  logic  [     PW:0] ref_count;
  logic  [     PW:0] ref_ends;  // end markers queued
  logic  [     PW:0] ref_end_pos                     [2];  // offsets of the first two markers
  logic              ref_pop;
  logic              ref_pop_end;
  logic  [     PW:0] ref_write_ends;

  always_comb begin
    ref_ends = '0;
    ref_end_pos[0] = '0;
    ref_end_pos[1] = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (((PW + 1)'(i) < ref_count) && (ref_q[i].op == OP_MEAS)) begin
        if (ref_ends == '0) ref_end_pos[0] = (PW + 1)'(i);
        if (ref_ends == (PW + 1)'(1)) ref_end_pos[1] = (PW + 1)'(i);
        ref_ends = ref_ends + (PW + 1)'(1);
      end
    end
    ref_write_ends = '0;
    for (int k = 0; k < 4; k++) begin
      if (wr_valid && (3'(k) < wr_count) && (wr_data[k].op == OP_MEAS)) begin
        ref_write_ends = ref_write_ends + (PW + 1)'(1);
      end
    end
  end

  assign ref_pop = pop && (ref_count != '0);
  assign ref_pop_end = ref_pop && (ref_q[0].op == OP_MEAS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
    end else begin
      logic [PW:0] left;
      left = ref_count - (PW + 1)'(ref_pop);
      for (int i = 0; i < DEPTH; i++) begin
        if (ref_pop) ref_q[i] <= (i + 1 < DEPTH) ? ref_q[i+1] : ref_q[i];
      end
      if (clear) begin
        ref_count <= '0;
      end else if (truncate && (ref_ends != '0)) begin
        ref_count <= ref_end_pos[0] + (PW + 1)'(1) - (PW + 1)'(ref_pop);
      end else begin
        for (int k = 0; k < 4; k++) begin
          if (wr_valid && (3'(k) < wr_count) && ((int'(left) + k) < DEPTH)) begin
            ref_q[int'(left)+k] <= wr_data[k];
          end
        end
        ref_count <= left + (wr_valid ? (PW + 1)'(wr_count) : '0);
      end
    end
  end

  // ENVIRONMENT
  // The expanders write only with room, never in a flush cycle, put at most one end marker
  // in a write and only as its last op, and queue at most two shots.
  always_comb begin
    if (rst_n) begin
      assume (!(truncate && clear));
      if (wr_valid) begin
        assume (wr_room);
        assume (wr_count <= 3'd4);
        assume (!truncate && !clear);
        for (int k = 0; k < 3; k++) begin
          if (3'(k + 1) < wr_count) assume (wr_data[k].op != OP_MEAS);
        end
      end
      if (ref_write_ends != '0) assume (ref_ends - (PW + 1)'(ref_pop_end) < (PW + 1)'(2));
    end
  end

  // BOUNDS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_opq.count <= (PW + 1)'(DEPTH));
  a_end_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_opq.end_count <= 2'd2);

  // CONTENTS
  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) u_opq.count == ref_count);
  a_head_valid_ref :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (ref_count != '0));
  a_end_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) (PW + 1)'(u_opq.end_count) == ref_ends);
  a_start_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_ok == ((ref_count >= (PW + 1)'(START)) || (ref_ends != '0)));

  for (genvar e = 0; e < 2; e++) begin : g_end
    a_end_ptr_ref :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((PW + 1)'(e) >= ref_ends) || (u_opq.end_ptr[e] == u_opq.rd_ptr + ref_end_pos[e]));
  end

  slot_t [DEPTH-1:0] held;  // queue contents from the read pointer on
  slot_t             tail;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) held[i] = u_opq.mem[PW'(u_opq.rd_ptr+(PW+1)'(i))];
    tail = u_opq.mem[PW'(u_opq.wr_ptr-(PW+1)'(1))];
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_entry_ref :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((PW + 1)'(i) >= ref_count) || (held[i] == ref_q[i]));
  end

  // FLUSH
  // After a flush with the kept shot's end marker queued, the queue ends with that marker.
  logic truncated;

  always_ff @(posedge clk) begin
    if (!rst_n) truncated <= 1'b0;
    else truncated <= truncate && (u_opq.end_count != 2'd0) && !ref_pop_end;
  end

  a_flush_keeps_shot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !truncated || ((u_opq.end_count == 2'd1) && head_valid
      && (tail.op == OP_MEAS)));

  logic cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) cleared <= 1'b0;
    else cleared <= clear;
  end

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cleared || (!head_valid && (u_opq.end_count == 2'd0)));

endmodule
