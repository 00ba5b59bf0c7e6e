// One qubit of a pair: class items to native ops in its op queue.
module jrb_emit_pair_lane
  import jrb_pkg::*;
  import jrb_cliff1_tables_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,            // class items held ahead of the partner lane
    localparam int unsigned PW    = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // CLASS ITEMS
    input  logic                push,
    input  logic [SHOTID_W-1:0] push_id,
    input  logic                push_last,     // recovery, append the end marker
    input  logic [         1:0] push_core,     // CZ count of the core
    input  logic [    C1_W-1:0] push_layer1,   // single-qubit Clifford ahead of the core
    input  logic [    C1_W-1:0] push_layer2,   // single-qubit Clifford after the core
    input  logic [      QW-1:0] push_partner,  // physical qubit on the other side of a CZ
    output logic                room,

    // SHOT BEING FILLED BY THE PAIR
    input logic                fill_valid,
    input logic [SHOTID_W-1:0] fill_id,

    // FLUSH
    input logic                flush,
    input logic                keep,
    input logic [SHOTID_W-1:0] keep_id,

    // OP QUEUE
    output logic        wr_valid,
    output logic  [2:0] wr_count,
    output slot_t [3:0] wr_data,
    input  logic        wr_room,

    output logic busy
);

  localparam int unsigned LIST = 16;  // 2 + 5 + 2 ops and the end marker, padded to 4 writes

  typedef struct packed {
    logic [SHOTID_W-1:0] id;
    logic                last;
    logic [1:0]          core;
    logic [C1_W-1:0]     layer1;
    logic [C1_W-1:0]     layer2;
    logic [QW-1:0]       partner;
  } item_t;

  // ITEM FIFO
  item_t                mem                                                            [DEPTH];
  logic  [        PW:0] wr_ptr;
  logic  [        PW:0] rd_ptr;
  logic  [        PW:0] count;
  logic  [        PW:0] keep_count;
  item_t                head;
  logic                 pop;

  // DECOMPOSITION STAGE
  logic                 dec_valid;
  logic  [SHOTID_W-1:0] dec_id;
  logic                 dec_last;
  logic  [         1:0] dec_core;
  logic  [        13:0] dec_layer1;
  logic  [        13:0] dec_layer2;
  logic  [      QW-1:0] dec_partner;
  logic                 dec_move;
  logic                 dec_accept;

  // LIST BUILD
  slot_t [    LIST-1:0] build_list;
  logic  [         3:0] build_count;
  logic                 build_first;
  logic  [         1:0] build_trail;

  // WRITE STAGE
  logic                 list_valid;
  logic  [SHOTID_W-1:0] list_id;
  logic                 list_last;
  slot_t [    LIST-1:0] list;
  logic  [         3:0] list_count;
  logic                 list_first;  // position of the op that takes the pending Z
  logic  [         1:0] list_trail;  // pending Z after the item, from a pending Z of 0
  logic  [         1:0] list_chunk;
  logic  [         3:0] list_left;
  logic                 list_done;
  logic                 write_fire;
  logic  [         1:0] pending_vz;
  logic                 keep_pending;

  // ITEM FIFO
  assign count = wr_ptr - rd_ptr;
  assign room  = count != (PW + 1)'(DEPTH);
  assign head  = mem[rd_ptr[PW-1:0]];
  assign pop   = (count != '0) && dec_accept && !flush;

  // The FIFO only holds items of the running shot and the next one, whose ids differ, and
  // the kept shot's items come first. Counting the matching entries therefore gives the
  // leading run without a search from the read pointer.
  always_comb begin
    logic [DEPTH-1:0] kept;
    logic [   PW-1:0] offset;
    for (int k = 0; k < DEPTH; k++) begin
      offset  = PW'(k) - rd_ptr[PW-1:0];
      kept[k] = keep && ({1'b0, offset} < count) && (mem[k].id == keep_id);
    end
    keep_count = (PW + 1)'($countones(kept));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
    end else if (flush) begin
      wr_ptr <= rd_ptr + keep_count;
    end else begin
      wr_ptr <= wr_ptr + (PW + 1)'(push);
      rd_ptr <= rd_ptr + (PW + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !flush) begin
      mem[wr_ptr[PW-1:0]] <= '{
          id: push_id,
          last: push_last,
          core: push_core,
          layer1: push_layer1,
          layer2: push_layer2,
          partner: push_partner
      };
    end
  end

  // DECOMPOSITION STAGE
  assign dec_move   = dec_valid && (!list_valid || list_done) && !flush;
  assign dec_accept = !dec_valid || dec_move;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else if (flush) begin
      dec_valid <= dec_valid && keep && (dec_id == keep_id);
    end else begin
      dec_valid <= (dec_valid && !dec_move) || pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      dec_id      <= head.id;
      dec_last    <= head.last;
      dec_core    <= head.core;
      dec_layer1  <= C1_DEC[head.layer1];
      dec_layer2  <= C1_DEC[head.layer2];
      dec_partner <= head.partner;
    end
  end

  // LIST BUILD
  // The list is built for a pending Z of 0. The pending Z is added later to the first op
  // that is not a CZ, which is at position 0 or 1.
  always_comb begin
    logic  [1:0] layer1_ops;
    logic  [1:0] layer2_ops;
    logic  [2:0] core_ops;
    logic  [1:0] pending_core;
    logic  [1:0] pending_layer2;
    slot_t       source         [10];
    logic  [3:0] position;

    layer1_ops = dec_layer1[13:12];
    layer2_ops = dec_layer2[13:12];
    core_ops = (dec_core == 2'd0) ? 3'd0 : 3'({dec_core, 1'b0} - 3'd1);
    pending_core = dec_layer1[1:0];
    pending_layer2 = (dec_core >= 2'd2) ? 2'd0 : pending_core;

    // SOURCES IN PLAY ORDER
    source[0] = '{partner: '0, vz: dec_layer1[11:10], op: op_e'(dec_layer1[9:7])};
    source[1] = '{partner: '0, vz: dec_layer1[6:5], op: op_e'(dec_layer1[4:2])};
    source[2] = '{partner: dec_partner, vz: 2'd0, op: OP_CZ};
    source[3] = '{partner: '0, vz: pending_core, op: OP_Y90};
    source[4] = '{partner: dec_partner, vz: 2'd0, op: OP_CZ};
    source[5] = '{partner: '0, vz: 2'd0, op: OP_Y90};
    source[6] = '{partner: dec_partner, vz: 2'd0, op: OP_CZ};
    source[7] = '{
        partner: '0,
        vz: pending_layer2 + dec_layer2[11:10],
        op: op_e'(dec_layer2[9:7])
    };
    source[8] = '{partner: '0, vz: dec_layer2[6:5], op: op_e'(dec_layer2[4:2])};
    build_trail = (layer2_ops == 2'd0) ? pending_layer2 + dec_layer2[1:0] : dec_layer2[1:0];
    source[9] = '{partner: '0, vz: build_trail, op: OP_MEAS};

    // COMPACTION
    build_list = '0;
    position = 4'd0;
    for (int j = 0; j < 10; j++) begin
      logic used;
      unique case (j)
        0, 1: used = 2'(j) < layer1_ops;
        2, 3, 4, 5, 6: used = 3'(j - 2) < core_ops;
        7, 8: used = 2'(j - 7) < layer2_ops;
        default: used = dec_last;
      endcase
      if (used) begin
        build_list[position] = source[j];
        position = position + 4'd1;
      end
    end
    build_count = position;
    build_first = (layer1_ops == 2'd0) && (dec_core != 2'd0);
  end

  // WRITE STAGE
  assign write_fire = list_valid && wr_room && !flush;
  assign list_done  = write_fire && (list_left <= 4'd4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
    end else if (flush) begin
      list_valid <= list_valid && keep && (list_id == keep_id);
    end else begin
      list_valid <= (list_valid && !list_done) || dec_move;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_move) begin
      list_id    <= dec_id;
      list_last  <= dec_last;
      list       <= build_list;
      list_count <= build_count;
      list_first <= build_first;
      list_trail <= build_trail;
      list_chunk <= 2'd0;
      list_left  <= build_count;
    end else if (write_fire) begin
      list_chunk <= list_chunk + 2'd1;
      list_left  <= list_left - 4'd4;
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      wr_data[k] = list[4*list_chunk+k];
      if ((list_chunk == 2'd0) && (1'(k) == list_first) && (k < 2)) begin
        wr_data[k].vz = wr_data[k].vz + pending_vz;
      end
    end
  end

  assign wr_valid = write_fire;
  assign wr_count = (list_left >= 4'd4) ? 3'd4 : list_left[2:0];

  // PENDING VIRTUAL Z
  // The pending Z belongs to the oldest shot this lane still fills. It survives a flush only
  // while that shot is the kept one.
  always_comb begin
    if (list_valid) keep_pending = keep && (list_id == keep_id);
    else if (dec_valid) keep_pending = keep && (dec_id == keep_id);
    else if (count != '0) keep_pending = keep && (head.id == keep_id);
    else keep_pending = keep && fill_valid && (fill_id == keep_id);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_vz <= 2'd0;
    end else if (flush) begin
      if (!keep_pending) pending_vz <= 2'd0;
    end else if (list_done) begin
      if (list_last) pending_vz <= 2'd0;
      else if (list_count > 4'(list_first)) pending_vz <= list_trail;
      else pending_vz <= pending_vz + list_trail;
    end
  end

  assign busy = (count != '0) || dec_valid || list_valid;

endmodule
