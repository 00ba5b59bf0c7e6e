// Clifford input buffer and op expansion of one lane.
module jrb_emit_expand
  import jrb_pkg::*;
  import jrb_cliff1_tables_pkg::*;
#(
    parameter int unsigned IN_DEPTH = EMIT_IN_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // CLIFFORDS
    input  logic   in_valid,
    input  cliff_t in_data,
    output logic   credit,

    // DESCRIPTOR AT THE LANE POINTER
    input  logic                desc_valid,
    input  logic [SHOTID_W-1:0] desc_id,
    input  logic                desc_rb,     // lane takes Cliffords
    input  logic                desc_prep,   // lane plays a preparation
    input  logic                desc_x180,   // preparation is X180
    input  logic [        13:0] desc_gate,   // decomposition of the interleaved gate
    output logic                advance,

    // FLUSH
    input logic                flush,
    input logic                keep,    // the running shot keeps its work on this lane
    input logic [SHOTID_W-1:0] keep_id,

    // OP QUEUE
    output logic        wr_valid,
    output logic  [2:0] wr_count,
    output slot_t [3:0] wr_data,
    input  logic        wr_room,

    output logic busy  // a Clifford or preparation is still on its way to the op queue
);

  localparam logic [13:0] DEC_X180 = {2'd1, 2'd0, OP_X180, 2'd0, OP_NOP, 2'd0};

  // INPUT BUFFER
  logic                  in_head_valid;
  cliff_t                in_head;
  logic                  in_pop;

  // STAGES
  logic                  decode_valid;
  logic   [SHOTID_W-1:0] decode_id;
  logic   [        13:0] decode_clifford;
  logic   [        13:0] decode_gate;
  logic                  decode_ilv;
  logic                  decode_last;
  logic                  write_valid;
  logic   [SHOTID_W-1:0] write_id;
  logic   [        13:0] write_clifford;
  logic   [        13:0] write_gate;
  logic                  write_ilv;
  logic                  write_last;
  logic                  write_fire;
  logic                  write_accept;
  logic                  decode_move;
  logic                  decode_accept;
  logic                  take_cliff;
  logic                  take_prep;
  logic                  drop_head;
  logic                  skip;
  logic   [         1:0] pending_vz;
  logic   [         1:0] pending_next;
  logic                  keep_pending;

  // LANE STEP
  always_comb begin
    take_cliff = 1'b0;
    take_prep = 1'b0;
    drop_head = 1'b0;
    skip = 1'b0;
    if (desc_valid && !flush) begin
      if (desc_rb) begin
        if (in_head_valid) begin
          if (in_head.shot_id == desc_id) take_cliff = decode_accept;
          else drop_head = 1'b1;
        end
      end else if (desc_prep) begin
        take_prep = decode_accept;
      end else begin
        skip = 1'b1;
      end
    end
  end

  assign in_pop  = take_cliff || drop_head;
  assign advance = (take_cliff && in_head.last) || take_prep || skip;

  jrb_emit_inbuf #(
      .DEPTH(IN_DEPTH)
  ) u_inbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .credit    (credit),
      .head_valid(in_head_valid),
      .head      (in_head),
      .pop       (in_pop),
      .flush     (flush),
      .keep      (keep),
      .keep_id   (keep_id)
  );

  // DECODE STAGE
  assign write_fire = write_valid && wr_room && !flush;
  assign write_accept = !write_valid || write_fire;
  assign decode_move = decode_valid && write_accept && !flush;
  assign decode_accept = !decode_valid || decode_move;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
    end else if (flush) begin
      decode_valid <= decode_valid && keep && (decode_id == keep_id);
    end else begin
      decode_valid <= (decode_valid && !decode_move) || take_cliff || take_prep;
    end
  end

  always_ff @(posedge clk) begin
    if (take_cliff) begin
      decode_id <= in_head.shot_id;
      decode_clifford <= (in_head.idx < CIDX_W'(NC1)) ? C1_DEC[in_head.idx[C1_W-1:0]] : '0;
      decode_gate <= desc_gate;
      decode_ilv <= in_head.ilv && !in_head.last;
      decode_last <= in_head.last;
    end else if (take_prep) begin
      decode_id <= desc_id;
      decode_clifford <= desc_x180 ? DEC_X180 : '0;
      decode_gate <= '0;
      decode_ilv <= 1'b0;
      decode_last <= 1'b1;
    end
  end

  // WRITE STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (flush) begin
      write_valid <= write_valid && keep && (write_id == keep_id);
    end else begin
      write_valid <= (write_valid && !write_fire) || decode_move;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_move) begin
      write_id <= decode_id;
      write_clifford <= decode_clifford;
      write_gate <= decode_gate;
      write_ilv <= decode_ilv;
      write_last <= decode_last;
    end
  end

  jrb_emit_fold u_fold (
      .pending_vz  (pending_vz),
      .clifford    (write_clifford),
      .gate        (write_gate),
      .ilv         (write_ilv),
      .last        (write_last),
      .count       (wr_count),
      .ops         (wr_data),
      .pending_next(pending_next)
  );

  assign wr_valid = write_fire;
  assign busy = decode_valid || write_valid;

  // The pending virtual Z belongs to the shot that the write stage is filling in. It
  // survives a flush only while that shot is the kept one.
  always_comb begin
    if (write_valid) keep_pending = keep && (write_id == keep_id);
    else if (decode_valid) keep_pending = keep && (decode_id == keep_id);
    else keep_pending = keep && desc_valid && (desc_id == keep_id);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_vz <= 2'd0;
    end else if (flush) begin
      if (!keep_pending) pending_vz <= 2'd0;
    end else if (write_fire) begin
      pending_vz <= write_last ? 2'd0 : pending_next;
    end
  end

endmodule
