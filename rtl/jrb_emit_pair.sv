// Two-qubit Clifford expansion of one pair into the op queues of its two lanes.
module jrb_emit_pair
  import jrb_pkg::*;
  import jrb_cliff1_tables_pkg::*;
  import jrb_cliff2_tables_pkg::*;
#(
    parameter int unsigned IN_DEPTH   = EMIT_IN_DEPTH,
    parameter int unsigned ITEM_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // CLIFFORDS
    input  logic   in_valid,
    input  cliff_t in_data,
    output logic   credit,

    // DESCRIPTOR AT THE PAIR POINTER
    input  logic                        desc_valid,
    input  logic [SHOTID_W-1:0]         desc_id,
    input  logic [  CIDX_W-1:0]         desc_gate,   // interleaved two-qubit index
    input  logic [         1:0][QW-1:0] desc_phys,   // physical qubit of each lane
    output logic                        advance,

    // FLUSH
    input logic                flush,
    input logic                keep,
    input logic [SHOTID_W-1:0] keep_id,

    // OP QUEUES, first qubit at 0
    output logic  [1:0]      wr_valid,
    output logic  [1:0][2:0] wr_count,
    output slot_t [1:0][3:0] wr_data,
    input  logic  [1:0]      wr_room,

    output logic [1:0] held,  // lane waits for item room on the other lane
    output logic       busy
);

  localparam int unsigned CLASSES = 2 ** (C2_W - 4);

  typedef logic [CLASSES-1:0][25:0] class_rom_t;
  typedef logic [31:0][3:0][C1_W-1:0] merge_rom_t;

  // Pad the class table to every 10-bit code so that no lookup reads past its end.
  function automatic class_rom_t padded_class();
    class_rom_t rom;
    for (int s = 0; s < CLASSES; s++) rom[s] = (s < NSYMP) ? C2_EMIT[s] : '0;
    return rom;
  endfunction

  // MERGE[a][{x, z}] is the index of C(a) times the Pauli with that (x, z)
  function automatic merge_rom_t padded_merge();
    merge_rom_t rom;
    for (int a = 0; a < 32; a++) begin
      for (int p = 0; p < 4; p++) rom[a][p] = (a < NC1) ? C1_MUL[a][2*p] : '0;
    end
    return rom;
  endfunction

  localparam class_rom_t CLASS_ROM = padded_class();
  localparam merge_rom_t MERGE_ROM = padded_merge();

  // INPUT BUFFER
  logic                          in_head_valid;
  cliff_t                        in_head;
  logic                          in_pop;

  // ITEM ISSUE
  logic                          gate_next;  // the interleaved gate follows the last Clifford
  logic   [SHOTID_W-1:0]         gate_id;
  logic                          take;
  logic                          drop_head;
  logic                          issue_gate;
  logic   [  CIDX_W-1:0]         issue_idx;

  // CLASS STAGE
  logic                          class_valid;
  logic   [SHOTID_W-1:0]         class_id;
  logic                          class_last;
  logic   [         3:0]         class_signs;
  logic   [        25:0]         class_entry;
  logic   [         1:0][QW-1:0] class_phys;
  logic                          class_accept;
  logic   [         3:0]         pauli;
  logic                          push;

  // LANES
  logic   [         1:0]         lane_room;
  logic   [         1:0]         lane_busy;
  logic                          fill_valid;
  logic   [SHOTID_W-1:0]         fill_id;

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

  // ITEM ISSUE
  // A Clifford with the interleave flag takes two cycles, the second one for the gate.
  always_comb begin
    take = 1'b0;
    drop_head = 1'b0;
    if (desc_valid && !flush && !gate_next && in_head_valid) begin
      if (in_head.shot_id == desc_id) take = class_accept;
      else drop_head = 1'b1;
    end
  end

  assign issue_gate = gate_next && class_accept && !flush;
  assign in_pop = take || drop_head;
  assign advance = take && in_head.last;
  assign issue_idx = gate_next ? desc_gate : in_head.idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_next <= 1'b0;
    end else if (flush) begin
      gate_next <= gate_next && keep && (gate_id == keep_id);
    end else if (take) begin
      gate_next <= in_head.ilv && !in_head.last;
    end else if (issue_gate) begin
      gate_next <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) gate_id <= in_head.shot_id;
  end

  // CLASS STAGE
  assign push = class_valid && (&lane_room) && !flush;
  assign class_accept = !class_valid || push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_valid <= 1'b0;
    end else if (flush) begin
      class_valid <= class_valid && keep && (class_id == keep_id);
    end else begin
      class_valid <= (class_valid && !push) || take || issue_gate;
    end
  end

  always_ff @(posedge clk) begin
    if (take || issue_gate) begin
      class_id    <= gate_next ? gate_id : in_head.shot_id;
      class_last  <= take && in_head.last;
      class_signs <= issue_idx[3:0];
      class_entry <= CLASS_ROM[issue_idx[C2_W-1:4]];
      class_phys  <= desc_phys;
    end
  end

  // PAULI MERGE
  // The entry is {r_t, b2, a2, b1, a1, n}. The Pauli D = r xor r_t has (z1, x1, z2, x2) in
  // bits 0 to 3 and is merged into the first layer.
  assign pauli = class_signs ^ class_entry[25:22];

  jrb_emit_pair_lane #(
      .DEPTH(ITEM_DEPTH)
  ) u_first (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_id     (class_id),
      .push_last   (class_last),
      .push_core   (class_entry[1:0]),
      .push_layer1 (MERGE_ROM[class_entry[6:2]][pauli[1:0]]),
      .push_layer2 (class_entry[16:12]),
      .push_partner(class_phys[1]),
      .room        (lane_room[0]),
      .fill_valid  (fill_valid),
      .fill_id     (fill_id),
      .flush       (flush),
      .keep        (keep),
      .keep_id     (keep_id),
      .wr_valid    (wr_valid[0]),
      .wr_count    (wr_count[0]),
      .wr_data     (wr_data[0]),
      .wr_room     (wr_room[0]),
      .busy        (lane_busy[0])
  );

  jrb_emit_pair_lane #(
      .DEPTH(ITEM_DEPTH)
  ) u_second (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_id     (class_id),
      .push_last   (class_last),
      .push_core   (class_entry[1:0]),
      .push_layer1 (MERGE_ROM[class_entry[11:7]][pauli[3:2]]),
      .push_layer2 (class_entry[21:17]),
      .push_partner(class_phys[0]),
      .room        (lane_room[1]),
      .fill_valid  (fill_valid),
      .fill_id     (fill_id),
      .flush       (flush),
      .keep        (keep),
      .keep_id     (keep_id),
      .wr_valid    (wr_valid[1]),
      .wr_count    (wr_count[1]),
      .wr_data     (wr_data[1]),
      .wr_room     (wr_room[1]),
      .busy        (lane_busy[1])
  );

  // The lanes take the pending Z of a shot that has nothing queued yet from the front.
  always_comb begin
    fill_valid = 1'b1;
    if (class_valid) fill_id = class_id;
    else if (gate_next) fill_id = gate_id;
    else begin
      fill_valid = desc_valid;
      fill_id = desc_id;
    end
  end

  // A lane with fewer than 16 ops queued cannot get more while the other lane's item FIFO
  // is full, and that lane drains only once the shot plays. The shot start rule counts
  // such a lane as ready, so a one-sided run of items can never hold a shot back for good.
  assign held[0] = class_valid && !lane_room[1];
  assign held[1] = class_valid && !lane_room[0];

  assign busy = class_valid || gate_next || (|lane_busy);

endmodule
