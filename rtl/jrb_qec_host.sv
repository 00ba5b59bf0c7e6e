// Register unit of the syndrome decoder block behind its AXI4-Lite port.
module jrb_qec_host
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D = 5
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    output logic irq,

    jrb_qec_ctl_if.host      ctl,
    jrb_qec_dec_stat_if.host stat_x,
    jrb_qec_dec_stat_if.host stat_z
);

  localparam int unsigned NIMAGE = 128;  // words below 0x200
  localparam int unsigned IMAGE_W = $clog2(NIMAGE);
  localparam int unsigned NTREG = 6;
  localparam int unsigned IRQ_STREAM_DONE = 16;  // IRQ_MASK bit of EVENT.STREAM_DONE
  localparam int unsigned CLOSEQ_DEPTH = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [NTYPE-1:0] CONFIG_RESET = 2'b01;

  typedef logic [IMAGE_W-1:0] word_t;

  // WORD ADDRESSES
  localparam word_t W_ID = REG_ID[IMAGE_W+1:2];
  localparam word_t W_CTRL = REG_CTRL[IMAGE_W+1:2];
  localparam word_t W_CONFIG = REG_CONFIG[IMAGE_W+1:2];
  localparam word_t W_STATUS = REG_STATUS[IMAGE_W+1:2];
  localparam word_t W_ERR = REG_ERR[IMAGE_W+1:2];
  localparam word_t W_EVENT = REG_EVENT[IMAGE_W+1:2];
  localparam word_t W_IRQ_MASK = REG_IRQ_MASK[IMAGE_W+1:2];
  localparam word_t W_ROUND = REG_ROUND[IMAGE_W+1:2];
  localparam word_t W_OPQ_LEVEL = REG_OPQ_LEVEL[IMAGE_W+1:2];
  localparam word_t W_FLIPQ_LEVEL = REG_FLIPQ_LEVEL[IMAGE_W+1:2];
  localparam word_t W_OUTQ_LEVEL = REG_OUTQ_LEVEL[IMAGE_W+1:2];
  localparam word_t W_ERR_COUNT = REG_ERR_COUNT[IMAGE_W+1:2];
  localparam word_t W_DISCARDS = REG_DISCARDS[IMAGE_W+1:2];
  localparam word_t W_ROUNDS = REG_ROUNDS[IMAGE_W+1:2];
  localparam word_t W_TYPE_X = REG_TYPE_X[IMAGE_W+1:2];
  localparam word_t W_TYPE_Z = REG_TYPE_Z[IMAGE_W+1:2];
  localparam word_t W_FRAME_X_LO = REG_FRAME_X_LO[IMAGE_W+1:2];
  localparam word_t W_FRAME_X_HI = REG_FRAME_X_HI[IMAGE_W+1:2];
  localparam word_t W_FRAME_Z_LO = REG_FRAME_Z_LO[IMAGE_W+1:2];
  localparam word_t W_FRAME_Z_HI = REG_FRAME_Z_HI[IMAGE_W+1:2];

  function automatic logic is_mapped(word_t word);
    if (word >= W_ERR_COUNT && word < W_ERR_COUNT + word_t'(NERR)) return 1'b1;
    if (word >= W_TYPE_X && word < W_TYPE_X + word_t'(NTREG)) return 1'b1;
    if (word >= W_TYPE_Z && word < W_TYPE_Z + word_t'(NTREG)) return 1'b1;
    return word inside {W_ID, W_CTRL, W_CONFIG, W_STATUS, W_ERR, W_EVENT, W_IRQ_MASK, W_ROUND,
                        W_OPQ_LEVEL, W_FLIPQ_LEVEL, W_OUTQ_LEVEL, W_DISCARDS, W_ROUNDS,
                        W_FRAME_X_LO, W_FRAME_X_HI, W_FRAME_Z_LO, W_FRAME_Z_HI};
  endfunction

  function automatic logic is_writable(word_t word);
    return word inside {W_CTRL, W_CONFIG, W_ERR, W_EVENT, W_IRQ_MASK};
  endfunction

  // STATE
  logic [  NTYPE-1:0] config_q;
  logic [   NERR-1:0] err_q;
  logic               stream_done_q;  // EVENT.STREAM_DONE
  logic [   NERR-1:0] irq_mask_err;
  logic               irq_mask_done;
  logic               clear_q;
  logic               counters_q;
  logic [AXIL_DW-1:0] capture_x_hi;
  logic [     NQ-1:0] capture_z;
  logic [  CNT_W-1:0] err_count                           [ NERR];
  logic [  CNT_W-1:0] discards;
  logic [  CNT_W-1:0] rounds;
  logic [  CNT_W-1:0] windows                             [NTYPE];
  logic [  CNT_W-1:0] defects                             [NTYPE];
  logic [  CNT_W-1:0] weight                              [NTYPE];
  logic [  CNT_W-1:0] stalls                              [NTYPE];
  logic [WTIME_W-1:0] window_max                          [NTYPE];
  logic [   NERR-1:0] err_set;
  logic               stream_done_set;
  logic               irq_q;

  assign ctl.clear        = clear_q;
  assign irq              = rst_n && irq_q;
  assign ctl.random_first = config_q;

  // WRITE CHANNELS
  // Readies, valids and irq are gated by rst_n, so nothing is offered from
  // pre-reset flop state.
  logic                  aw_held;
  logic                  w_held;
  logic                  aw_hs;
  logic                  w_hs;
  logic                  bvalid_q;
  logic  [  AXIL_AW-1:0] aw_addr_q;
  logic  [  AXIL_DW-1:0] w_data_q;
  logic  [AXIL_DW/8-1:0] w_strb_q;
  logic                  wr_fire;
  logic  [  AXIL_AW-1:0] wr_addr;
  logic  [  AXIL_DW-1:0] wr_data;
  logic  [AXIL_DW/8-1:0] wr_strb;
  word_t                 wr_word;
  logic                  wr_in_image;
  logic                  wr_ok;
  logic                  wr_apply;

  assign s_axil_awready = rst_n && !bvalid_q && !aw_held;
  assign s_axil_wready  = rst_n && !bvalid_q && !w_held;
  assign s_axil_bvalid  = rst_n && bvalid_q;

  assign aw_hs          = s_axil_awvalid && s_axil_awready;
  assign w_hs           = s_axil_wvalid && s_axil_wready;
  assign wr_fire        = (aw_hs || aw_held) && (w_hs || w_held);
  assign wr_addr        = aw_held ? aw_addr_q : s_axil_awaddr;
  assign wr_data        = w_held ? w_data_q : s_axil_wdata;
  assign wr_strb        = w_held ? w_strb_q : s_axil_wstrb;
  assign wr_word        = wr_addr[IMAGE_W+1:2];
  assign wr_in_image    = wr_addr[AXIL_AW-1:IMAGE_W+2] == '0;
  assign wr_ok          = &wr_strb && wr_in_image && is_writable(wr_word);
  assign wr_apply       = wr_fire && wr_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held      <= 1'b0;
      w_held       <= 1'b0;
      bvalid_q     <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      aw_held <= (aw_held || aw_hs) && !wr_fire;
      w_held  <= (w_held || w_hs) && !wr_fire;
      if (wr_fire) begin
        bvalid_q     <= 1'b1;
        s_axil_bresp <= wr_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) aw_addr_q <= s_axil_awaddr;
    if (w_hs) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // WRITABLE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_q      <= CONFIG_RESET;
      irq_mask_err  <= '0;
      irq_mask_done <= 1'b0;
      clear_q       <= 1'b0;
      counters_q    <= 1'b0;
    end else begin
      clear_q    <= wr_apply && wr_word == W_CTRL && wr_data[0];
      counters_q <= wr_apply && wr_word == W_CTRL && wr_data[1];
      if (wr_apply && wr_word == W_CONFIG) config_q <= wr_data[NTYPE-1:0];
      if (wr_apply && wr_word == W_IRQ_MASK) begin
        irq_mask_err  <= wr_data[NERR-1:0];
        irq_mask_done <= wr_data[IRQ_STREAM_DONE];
      end
    end
  end

  // ERRORS AND EVENT
  // A case and a write of 1 to its bit in one cycle leave the bit set.
  logic [NERR-1:0] err_clear;
  logic            stream_done_clear;

  always_comb begin
    err_set                = '0;
    err_set[ERR_NO_STREAM] = ctl.err_no_stream;
    err_set[ERR_PERFECT]   = ctl.err_perfect;
    err_set[ERR_FIRST]     = ctl.err_first;
    err_set[ERR_BAD_OP]    = ctl.err_bad_op;
    err_set[ERR_LATE]      = ctl.err_late;
    err_set[ERR_STAMP]     = ctl.err_stamp;
    err_set[ERR_UNPAIRED]  = ctl.err_unpaired;
  end

  assign err_clear = wr_apply && wr_word == W_ERR ? wr_data[NERR-1:0] : '0;
  assign stream_done_clear = wr_apply && wr_word == W_EVENT && wr_data[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q         <= '0;
      stream_done_q <= 1'b0;
      irq_q         <= 1'b0;
    end else begin
      err_q         <= (err_q & ~err_clear) | err_set;
      stream_done_q <= (stream_done_q && !stream_done_clear) || stream_done_set;
      irq_q         <= (err_q & irq_mask_err) != '0 || (stream_done_q && irq_mask_done);
    end
  end

  // STREAM CLOSES
  // Closing rounds wait, oldest first, until both frontiers have reached them.
  // When more streams than entries wait, the newest entry takes the later
  // round, so that stream's end is reported with the one after it.
  logic [     ROUND_W-1:0] close_target     [CLOSEQ_DEPTH];
  logic [CLOSEQ_DEPTH-1:0] close_valid;
  logic [     ROUND_W-1:0] close_target_next[CLOSEQ_DEPTH];
  logic [CLOSEQ_DEPTH-1:0] close_valid_next;
  logic                    close_placed;

  assign stream_done_set = close_valid[0] && !round_before(
      stat_x.frontier, close_target[0]
  ) && !round_before(
      stat_z.frontier, close_target[0]
  );

  always_comb begin
    close_target_next = close_target;
    close_valid_next  = close_valid;
    close_placed      = 1'b0;

    if (stream_done_set) begin
      for (int i = 0; i < CLOSEQ_DEPTH - 1; i++) begin
        close_target_next[i] = close_target[i+1];
        close_valid_next[i]  = close_valid[i+1];
      end
      close_valid_next[CLOSEQ_DEPTH-1] = 1'b0;
    end

    if (ctl.stream_close) begin
      for (int i = 0; i < CLOSEQ_DEPTH; i++) begin
        if (!close_valid_next[i] && !close_placed) begin
          close_target_next[i] = ctl.close_round;
          close_valid_next[i]  = 1'b1;
          close_placed         = 1'b1;
        end
      end
      if (!close_placed) close_target_next[CLOSEQ_DEPTH-1] = ctl.close_round;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) close_valid <= '0;
    else close_valid <= close_valid_next;
  end

  always_ff @(posedge clk) begin
    close_target <= close_target_next;
  end

  // COUNTERS
  for (genvar i = 0; i < NERR; i++) begin : g_err_count
    jrb_qec_host_count u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .zero (counters_q),
        .add  (err_set[i]),
        .count(err_count[i])
    );
  end

  jrb_qec_host_count u_discards (
      .clk  (clk),
      .rst_n(rst_n),
      .zero (counters_q),
      .add  (ctl.discard),
      .count(discards)
  );

  jrb_qec_host_count u_rounds (
      .clk  (clk),
      .rst_n(rst_n),
      .zero (counters_q),
      .add  (ctl.round_accepted),
      .count(rounds)
  );

  // PER-TYPE COUNTERS
  logic                     window_done  [NTYPE];
  logic [      WTIME_W-1:0] window_cycles[NTYPE];
  logic [ WEIGHT_ADD_W-1:0] weight_add   [NTYPE];
  logic [DEFECTS_ADD_W-1:0] defects_add  [NTYPE];
  logic [      ROUND_W-1:0] frontier     [NTYPE];
  logic [        NTYPE-1:0] busy;

  assign window_done[TYPE_X]   = stat_x.window_done;
  assign window_done[TYPE_Z]   = stat_z.window_done;
  assign window_cycles[TYPE_X] = stat_x.window_cycles;
  assign window_cycles[TYPE_Z] = stat_z.window_cycles;
  assign weight_add[TYPE_X]    = stat_x.weight_add;
  assign weight_add[TYPE_Z]    = stat_z.weight_add;
  assign defects_add[TYPE_X]   = ctl.defects_add_x;
  assign defects_add[TYPE_Z]   = ctl.defects_add_z;
  assign frontier[TYPE_X]      = stat_x.frontier;
  assign frontier[TYPE_Z]      = stat_z.frontier;
  assign busy[TYPE_X]          = stat_x.busy;
  assign busy[TYPE_Z]          = stat_z.busy;

  for (genvar t = 0; t < NTYPE; t++) begin : g_type
    jrb_qec_host_count u_windows (
        .clk  (clk),
        .rst_n(rst_n),
        .zero (counters_q),
        .add  (window_done[t]),
        .count(windows[t])
    );

    jrb_qec_host_count #(
        .ADD_W(DEFECTS_ADD_W)
    ) u_defects (
        .clk  (clk),
        .rst_n(rst_n),
        .zero (counters_q),
        .add  (defects_add[t]),
        .count(defects[t])
    );

    jrb_qec_host_count #(
        .ADD_W(WEIGHT_ADD_W)
    ) u_weight (
        .clk  (clk),
        .rst_n(rst_n),
        .zero (counters_q),
        .add  (weight_add[t]),
        .count(weight[t])
    );

    jrb_qec_host_count u_stalls (
        .clk  (clk),
        .rst_n(rst_n),
        .zero (counters_q),
        .add  (ctl.stall[t]),
        .count(stalls[t])
    );

    always_ff @(posedge clk) begin
      if (!rst_n || counters_q) window_max[t] <= '0;
      else if (window_done[t] && window_cycles[t] > window_max[t])
        window_max[t] <= window_cycles[t];
    end
  end

  // READ IMAGE
  logic [AXIL_DW-1:0] image    [NIMAGE];
  logic [AXIL_DW-1:0] type_word[ NTYPE] [NTREG];

  always_comb begin
    for (int t = 0; t < NTYPE; t++) begin
      type_word[t][TREG_FRONTIER]   = frontier[t];
      type_word[t][TREG_WINDOWS]    = windows[t];
      type_word[t][TREG_DEFECTS]    = defects[t];
      type_word[t][TREG_WEIGHT]     = weight[t];
      type_word[t][TREG_STALLS]     = stalls[t];
      type_word[t][TREG_WINDOW_MAX] = AXIL_DW'(window_max[t]);
    end
  end

  always_comb begin
    for (int w = 0; w < NIMAGE; w++) image[w] = '0;

    image[W_ID]          = {ID_MAGIC, ID_VERSION, 8'(D)};
    image[W_CONFIG]      = AXIL_DW'(config_q);
    image[W_STATUS]      = AXIL_DW'({busy[TYPE_Z], busy[TYPE_X], ctl.stream_open});
    image[W_ERR]         = AXIL_DW'(err_q);
    image[W_EVENT]       = AXIL_DW'(stream_done_q);
    image[W_IRQ_MASK]    = (AXIL_DW'(irq_mask_done) << IRQ_STREAM_DONE) | AXIL_DW'(irq_mask_err);
    image[W_ROUND]       = ctl.round_next;
    image[W_OPQ_LEVEL]   = AXIL_DW'(ctl.opq_level);
    image[W_FLIPQ_LEVEL] = AXIL_DW'(ctl.flipq_level);
    image[W_OUTQ_LEVEL]  = AXIL_DW'(ctl.outq_level);
    for (int i = 0; i < NERR; i++) image[W_ERR_COUNT+word_t'(i)] = err_count[i];
    image[W_DISCARDS] = discards;
    image[W_ROUNDS]   = rounds;

    for (int t = 0; t < NTYPE; t++) begin
      for (int k = 0; k < NTREG; k++) begin
        image[(t==TYPE_X?W_TYPE_X : W_TYPE_Z)+word_t'(k)] = type_word[t][k];
      end
    end

    image[W_FRAME_X_LO] = ctl.frame_x[AXIL_DW-1:0];
    image[W_FRAME_X_HI] = capture_x_hi;
    image[W_FRAME_Z_LO] = capture_z[AXIL_DW-1:0];
    image[W_FRAME_Z_HI] = capture_z[NQ-1:AXIL_DW];
  end

  // READ CHANNELS
  logic  ar_hs;
  logic  rvalid_q;
  word_t rd_word;
  logic  rd_mapped;

  assign s_axil_arready = rst_n && !rvalid_q;
  assign s_axil_rvalid  = rst_n && rvalid_q;
  assign ar_hs          = s_axil_arvalid && s_axil_arready;
  assign rd_word        = s_axil_araddr[IMAGE_W+1:2];
  assign rd_mapped      = s_axil_araddr[AXIL_AW-1:IMAGE_W+2] == '0 && is_mapped(rd_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q     <= 1'b0;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
    end else if (ar_hs) begin
      rvalid_q     <= 1'b1;
      s_axil_rresp <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
      s_axil_rdata <= rd_mapped ? image[rd_word] : '0;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  // FRAME CAPTURE
  // FRAME_X_LO returns the live low word, equal to what the capture would hold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_x_hi <= '0;
      capture_z    <= '0;
    end else if (ar_hs && rd_mapped && rd_word == W_FRAME_X_LO) begin
      capture_x_hi <= ctl.frame_x[NQ-1:AXIL_DW];
      capture_z    <= ctl.frame_z;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, wr_addr[1:0], s_axil_araddr[1:0], wr_data};

endmodule
