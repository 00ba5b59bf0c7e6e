// Formal harness of one emitter Clifford buffer with a credit-holding source.
module emit_inbuf_formal
  import jrb_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PW    = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input cliff_t                in_data,
    input logic                  pop,
    input logic                  flush,
    input logic                  keep,
    input logic   [SHOTID_W-1:0] keep_id
);

  logic   credit;
  logic   head_valid;
  cliff_t head;

  jrb_emit_inbuf #(
      .DEPTH(DEPTH)
  ) u_inbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .credit    (credit),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop),
      .flush     (flush),
      .keep      (keep),
      .keep_id   (keep_id)
  );

  // RESET AT THE START
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // SOURCE CREDITS
  logic [PW+1:0] source_credits;

  always_ff @(posedge clk) begin
    if (!rst_n) source_credits <= (PW + 2)'(DEPTH);
    else source_credits <= source_credits + (PW + 2)'(credit) - (PW + 2)'(in_valid);
  end

  // REFERENCE QUEUE, head at 0
  cliff_t [DEPTH-1:0] ref_q;
  logic   [     PW:0] ref_count;
  logic   [     PW:0] ref_kept;  // entries of the kept shot
  logic               ref_in_kept;

  always_comb begin
    ref_kept = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (keep && ((PW + 1)'(i) < ref_count) && (ref_q[i].shot_id == keep_id)) begin
        ref_kept = ref_kept + (PW + 1)'(1);
      end
    end
  end

  assign ref_in_kept = in_valid && keep && (in_data.shot_id == keep_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
    end else if (flush) begin
      ref_count <= ref_kept + (PW + 1)'(ref_in_kept);
      if (ref_in_kept && (int'(ref_kept) < DEPTH)) ref_q[ref_kept[PW-1:0]] <= in_data;
    end else begin
      logic [PW:0] left;
      left = ref_count - (PW + 1)'(pop);
      for (int i = 0; i + 1 < DEPTH; i++) begin
        if (pop) ref_q[i] <= ref_q[i+1];
      end
      if (in_valid && (int'(left) < DEPTH)) ref_q[left[PW-1:0]] <= in_data;
      ref_count <= left + (PW + 1)'(in_valid);
    end
  end

  // ENVIRONMENT
  // The algebra sends only with a credit in hand. The expander pops only a present head and
  // never in a flush cycle. Shots arrive in order, so the kept shot's entries, the incoming
  // one included, come first.
  always_comb begin
    if (rst_n) begin
      if (in_valid) assume (source_credits != '0);
      if (pop) assume (head_valid && !flush);
      if (flush && keep) begin
        for (int i = 1; i < DEPTH; i++) begin
          if (((PW + 1)'(i) < ref_count) && (ref_q[i].shot_id == keep_id)) begin
            assume (ref_q[i-1].shot_id == keep_id);
          end
        end
        if (ref_in_kept) assume (ref_kept == ref_count);
      end
    end
  end

  // CREDITS
  // Every credit is with the source, held by an entry, or on its way back, exactly once.
  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(source_credits) + 8'(u_inbuf.count) + 8'(u_inbuf.flushed) + 8'(u_inbuf.owed)
      == 8'(DEPTH));
  a_source_bound :
  assert property (@(posedge clk) disable iff (!rst_n) source_credits <= (PW + 2)'(DEPTH));
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.owed <= (PW + 1)'(DEPTH));
  a_flushed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.flushed <= (PW + 1)'(DEPTH));
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.count <= (PW + 1)'(DEPTH));
  a_flushed_returns :
  assert property (@(posedge clk) disable iff (!rst_n) credit == (u_inbuf.owed != '0));

  // CONTENTS
  cliff_t [DEPTH-1:0] held;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) held[i] = u_inbuf.mem[PW'(u_inbuf.rd_ptr+(PW+1)'(i))];
  end

  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) u_inbuf.count == ref_count);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_entry_ref :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((PW + 1)'(i) >= ref_count) || (held[i] == ref_q[i]));
  end

  // FLUSH
  // A flush leaves exactly the kept shot's entries, and only those.
  logic flushed_last;

  always_ff @(posedge clk) begin
    if (!rst_n) flushed_last <= 1'b0;
    else flushed_last <= flush;
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_kept
    a_only_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushed_last || ((PW + 1)'(i) >= u_inbuf.count)
        || (held[i].shot_id == $past(
        keep_id
    ) && $past(
        keep
    )));
  end

endmodule
