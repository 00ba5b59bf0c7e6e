// Lane rotations, beat phasors and weights of every tone, combined ahead of the samples.
module jrb_demod_prefetch
  import jrb_pkg::*;
#(
    parameter int unsigned ROT_W = 19,  // scale 2^(ROT_W-1)
    parameter int unsigned VEC_W = 20,  // scale 2^(ROT_W-1)
    parameter int unsigned DEPTH = 8    // combined weights held ahead, a power of two
) (
    input logic clk,
    input logic rst_n,
    input logic [NQ-1:0][NCO_W-1:0] ftw,
    input logic [NQ-1:0][NCO_W-1:0] phase,
    input logic [RO_BEATS_W-1:0] beats,
    input logic realign,  // a window closed early
    input logic pop,
    output logic primed,
    output logic restarting,  // everything fetched is dropped in this cycle
    output logic signed [ROT_W-1:0] rot_re[NQ][1:NLANE-1],
    output logic signed [ROT_W-1:0] rot_im[NQ][1:NLANE-1],
    output logic signed [VEC_W-1:0] vec_re[NQ],
    output logic signed [VEC_W-1:0] vec_im[NQ],
    input logic host_req,
    input logic host_we,
    input logic [QW-1:0] host_qubit,
    input logic [7:0] host_row,
    input logic [WROW_W-1:0] host_wdata,
    output logic host_rvalid,
    output logic [WROW_W-1:0] host_rdata
);

  localparam int unsigned BEAT_W = $clog2(WEIGHT_DEPTH);
  localparam int unsigned ROW_AW = $clog2(WROW_DEPTH);
  localparam int unsigned WORDS = WROW_W / (2 * WEIGHT_W);
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WSUM_W = WEIGHT_W + ROT_W + 1;
  localparam int unsigned PHASOR_LOW_W = ROT_W / 2;  // unsigned low half of the phasor
  localparam int unsigned WEIGHT_LOW_W = WEIGHT_W / 2;  // unsigned low half of the weight
  localparam int unsigned WPART_W = WEIGHT_W - WEIGHT_LOW_W + ROT_W - PHASOR_LOW_W + 1;
  localparam int unsigned WSHIFT = WEIGHT_W - 1;

  // HOST ACCESS
  logic              host_req_1;
  logic              host_we_1;
  logic [    QW-1:0] host_qubit_1;
  logic [ROW_AW-1:0] host_row_1;
  logic [WROW_W-1:0] host_wdata_1;
  logic              host_read_2;
  logic [    QW-1:0] host_qubit_2;
  logic [WROW_W-1:0] ram_rdata    [NQ];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_req_1  <= 1'b0;
      host_read_2 <= 1'b0;
      host_rvalid <= 1'b0;
    end else begin
      host_req_1  <= host_req;
      host_read_2 <= host_req_1 && !host_we_1;
      host_rvalid <= host_read_2;
    end
  end

  always_ff @(posedge clk) begin
    host_we_1 <= host_we;
    host_qubit_1 <= host_qubit;
    host_row_1 <= host_row;
    host_wdata_1 <= host_wdata;
    host_qubit_2 <= host_qubit_1;
    if (host_read_2) host_rdata <= ram_rdata[host_qubit_2];
  end

  // RESTART
  // Any change of the tone settings or the window length, a weight write or an early
  // window close drops everything fetched and starts again from the rotations.
  logic                             booting;
  logic [        NQ-1:0][NCO_W-1:0] ftw_seen;
  logic [        NQ-1:0][NCO_W-1:0] phase_seen;
  logic [RO_BEATS_W-1:0]            beats_seen;
  logic                             restart;

  assign restart = booting || realign || (host_req_1 && host_we_1) || ftw != ftw_seen
      || phase != phase_seen || beats != beats_seen;
  assign restarting = restart;

  always_ff @(posedge clk) begin
    if (!rst_n) booting <= 1'b1;
    else booting <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      ftw_seen   <= ftw;
      phase_seen <= phase;
      beats_seen <= beats;
    end
  end

  // PHASE SEQUENCE
  logic [      NQ-1:0][NCO_W-1:0] ftw_six;
  logic [      NQ-1:0][NCO_W-1:0] phase_next;
  logic [  BEAT_W-1:0]            beat_last;
  logic                           fetch_rot;
  logic [         2:0]            rot_lane;
  logic [  BEAT_W-1:0]            beat_n;
  logic                           row_stale;
  logic [CREDIT_W-1:0]            credits_used;
  logic                           issue_rot;
  logic                           issue_beat;

  // The six-lane step is taken from ftw_seen, a cycle behind the port, so that its
  // carry chain starts at a register and not behind the port's input budget.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) ftw_six[q] <= (ftw_seen[q] << 2) + (ftw_seen[q] << 1);
    beat_last <= BEAT_W'(beats - 1'b1);
  end

  assign issue_rot = fetch_rot && !restart;
  // A pop returns its credit in the same cycle, which keeps a depth of eight ahead of
  // the seven-cycle fetch latency.
  assign issue_beat = !fetch_rot && !restart && !host_req
      && (credits_used < CREDIT_W'(DEPTH) || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_rot <= 1'b1;
      rot_lane  <= 3'd1;
      beat_n    <= '0;
      row_stale <= 1'b1;
    end else if (restart) begin
      fetch_rot <= 1'b1;
      rot_lane  <= 3'd1;
      beat_n    <= '0;
      row_stale <= 1'b1;
    end else if (issue_rot) begin
      rot_lane <= rot_lane + 3'd1;
      if (rot_lane == 3'(NLANE - 1)) fetch_rot <= 1'b0;
    end else begin
      if (issue_beat) begin
        beat_n <= beat_n == beat_last ? '0 : beat_n + 1'b1;
        row_stale <= 1'b0;
      end
      if (host_req) row_stale <= 1'b1;
    end
  end

  // The phase step is chosen a cycle ahead, because selecting it in front of the
  // adder put the fetch state and its fanout ahead of a 32-bit carry chain. Any
  // tone change restarts the rotations, which take longer than ftw_six to settle.
  logic [NQ-1:0][NCO_W-1:0] phase_step;
  logic                     rot_next;

  assign rot_next = restart || (fetch_rot && !(issue_rot && rot_lane == 3'(NLANE - 1)));

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) phase_step[q] <= rot_next ? ftw[q] : ftw_six[q];
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (restart) phase_next[q] <= ftw[q];
      else if (issue_rot)
        phase_next[q] <= rot_lane == 3'(NLANE - 1) ? phase[q] : phase_next[q] + phase_step[q];
      else if (issue_beat)
        phase_next[q] <= beat_n == beat_last ? phase[q] : phase_next[q] + phase_step[q];
    end
  end

  // ISSUE STAGE
  logic                         valid_0;
  logic                         rot_0;
  logic                         read_0;
  logic [       2:0]            lane_0;
  logic [ROW_AW-1:0]            row_0;
  logic [WORD_W-1:0]            word_0;
  logic [    NQ-1:0][NCO_W-1:0] phase_0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      read_0  <= 1'b0;
    end else begin
      valid_0 <= issue_rot || issue_beat;
      read_0  <= issue_beat && (beat_n[WORD_W-1:0] == '0 || row_stale);
    end
  end

  always_ff @(posedge clk) begin
    rot_0   <= issue_rot;
    lane_0  <= rot_lane;
    row_0   <= beat_n[BEAT_W-1:WORD_W];
    word_0  <= beat_n[WORD_W-1:0];
    phase_0 <= phase_next;
  end

  // WEIGHT MEMORIES
  for (genvar q = 0; q < NQ; q++) begin : g_ram
    logic ram_en;
    logic [ROW_AW-1:0] ram_addr;

    assign ram_en   = host_req_1 ? host_qubit_1 == QW'(q) : read_0;
    assign ram_addr = host_req_1 ? host_row_1 : row_0;

    jrb_ram_sp #(
        .DEPTH(WROW_DEPTH),
        .WIDTH(WROW_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (host_req_1 && host_we_1),
        .addr (ram_addr),
        .wdata(host_wdata_1),
        .rdata(ram_rdata[q])
    );
  end

  // PIPELINE CONTROL
  logic [       4:1] valid_s;
  logic [       4:1] rot_s;
  logic [       2:0] lane_s  [4:1];
  logic [WORD_W-1:0] word_1;
  logic              valid_5;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      valid_s <= '0;
      valid_5 <= 1'b0;
    end else begin
      valid_s <= {valid_s[3:1], valid_0};
      valid_5 <= valid_s[4] && !rot_s[4];
    end
  end

  always_ff @(posedge clk) begin
    rot_s <= {rot_s[3:1], rot_0};
    lane_s[1] <= lane_0;
    for (int s = 2; s <= 4; s++) lane_s[s] <= lane_s[s-1];
    word_1 <= word_0;
  end

  // PHASORS AND WEIGHTS
  logic signed [ROT_W-1:0] phasor_re[NQ];
  logic signed [ROT_W-1:0] phasor_im[NQ];
  logic signed [WEIGHT_W-1:0] wi_s[NQ][4:2];
  logic signed [WEIGHT_W-1:0] wq_s[NQ][4:2];

  for (genvar q = 0; q < NQ; q++) begin : g_phasor
    jrb_demod_phasor #(
        .OUT_W(ROT_W)
    ) u_phasor (
        .clk  (clk),
        .phase(phase_0[q]),
        .re   (phasor_re[q]),
        .im   (phasor_im[q])
    );
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      {wq_s[q][2], wi_s[q][2]} <= ram_rdata[q][2*WEIGHT_W*word_1+:2*WEIGHT_W];
      for (int s = 3; s <= 4; s++) begin
        wi_s[q][s] <= wi_s[q][s-1];
        wq_s[q][s] <= wq_s[q][s-1];
      end
    end
  end

  // LANE ROTATIONS
  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      for (int k = 1; k < NLANE; k++) begin
        if (valid_s[4] && rot_s[4] && lane_s[4] == 3'(k) && !restart) begin
          rot_re[q][k] <= phasor_re[q];
          rot_im[q][k] <= phasor_im[q];
        end
      end
    end
  end

  // COMBINED WEIGHT
  // Both operands are split in halves, so each product is four partial products,
  // summed with the rounding. Index 0 to 3 are wi x re, wq x im, wi x im and wq x re.
  logic signed [             WEIGHT_W-1:0] weight_op[NQ] [4];
  logic signed [                ROT_W-1:0] phasor_op[NQ] [4];
  logic signed [           WEIGHT_LOW_W:0] weight_lo[NQ] [4];
  logic signed [WEIGHT_W-WEIGHT_LOW_W-1:0] weight_hi[NQ] [4];
  logic signed [           PHASOR_LOW_W:0] phasor_lo[NQ] [4];
  logic signed [   ROT_W-PHASOR_LOW_W-1:0] phasor_hi[NQ] [4];
  logic signed [              WPART_W-1:0] wpart_ll [NQ] [4];
  logic signed [              WPART_W-1:0] wpart_lh [NQ] [4];
  logic signed [              WPART_W-1:0] wpart_hl [NQ] [4];
  logic signed [              WPART_W-1:0] wpart_hh [NQ] [4];
  logic signed [               WSUM_W-1:0] wprod    [NQ] [4];
  logic signed [               WSUM_W-1:0] comb_re  [NQ];
  logic signed [               WSUM_W-1:0] comb_im  [NQ];

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      weight_op[q] = '{wi_s[q][4], wq_s[q][4], wi_s[q][4], wq_s[q][4]};
      phasor_op[q] = '{phasor_re[q], phasor_im[q], phasor_im[q], phasor_re[q]};
      for (int p = 0; p < 4; p++) begin
        weight_lo[q][p] = {1'b0, weight_op[q][p][WEIGHT_LOW_W-1:0]};
        weight_hi[q][p] = weight_op[q][p][WEIGHT_W-1:WEIGHT_LOW_W];
        phasor_lo[q][p] = {1'b0, phasor_op[q][p][PHASOR_LOW_W-1:0]};
        phasor_hi[q][p] = phasor_op[q][p][ROT_W-1:PHASOR_LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      for (int p = 0; p < 4; p++) begin
        wpart_ll[q][p] <= WPART_W'(weight_lo[q][p]) * WPART_W'(phasor_lo[q][p]);
        wpart_lh[q][p] <= WPART_W'(weight_lo[q][p]) * WPART_W'(phasor_hi[q][p]);
        wpart_hl[q][p] <= WPART_W'(weight_hi[q][p]) * WPART_W'(phasor_lo[q][p]);
        wpart_hh[q][p] <= WPART_W'(weight_hi[q][p]) * WPART_W'(phasor_hi[q][p]);
      end
    end
  end

  // Written as one sum so that synthesis builds a single carry chain.
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      for (int p = 0; p < 4; p++) begin
        wprod[q][p] = (WSUM_W'(wpart_hh[q][p]) <<< (WEIGHT_LOW_W + PHASOR_LOW_W))
            + (WSUM_W'(wpart_hl[q][p]) <<< WEIGHT_LOW_W) + (WSUM_W'(wpart_lh[q][p]) <<< PHASOR_LOW_W)
            + WSUM_W'(wpart_ll[q][p]);
      end
      comb_re[q] = wprod[q][0] - wprod[q][1] + (WSUM_W'(1) <<< (WSHIFT - 1));
      comb_im[q] = wprod[q][2] + wprod[q][3] + (WSUM_W'(1) <<< (WSHIFT - 1));
    end
  end

  // PREFETCH BUFFER
  logic signed [   VEC_W-1:0] buf_re [DEPTH][NQ];
  logic signed [   VEC_W-1:0] buf_im [DEPTH][NQ];
  logic        [   PTR_W-1:0] wr_ptr;
  logic        [   PTR_W-1:0] rd_ptr;
  logic        [CREDIT_W-1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count <= '0;
      credits_used <= '0;
    end else begin
      if (valid_5) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CREDIT_W'(valid_5) - CREDIT_W'(pop);
      credits_used <= credits_used + CREDIT_W'(issue_beat) - CREDIT_W'(pop);
    end
  end

  // READINESS
  // Once the first beat of a pass has been issued for four cycles, every later beat
  // reaches the buffer before the samples need it, because issues only stop for
  // credits or host accesses. A host access therefore restarts the count unless the
  // buffer is already full.
  logic [3:0] issue_age;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || host_req) issue_age <= '0;
    else issue_age <= {issue_age[2:0], issue_age[0] || issue_beat};
  end

  assign primed = issue_age[3] || count == CREDIT_W'(DEPTH);

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (valid_5) begin
        buf_re[wr_ptr][q] <= VEC_W'(comb_re[q] >>> WSHIFT);
        buf_im[wr_ptr][q] <= VEC_W'(comb_im[q] >>> WSHIFT);
      end
      if (pop) begin
        vec_re[q] <= buf_re[rd_ptr][q];
        vec_im[q] <= buf_im[rd_ptr][q];
      end
    end
  end

endmodule
