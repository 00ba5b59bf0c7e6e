// Register file, refusals, error and interrupt state behind the AXI4-Lite port.
module jrb_host_regs
  import jrb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WRITE REQUEST
    input  logic                 wr_valid,
    input  logic [  AXIL_AW-3:0] wr_addr,   // word address
    input  logic [  AXIL_DW-1:0] wr_data,
    input  logic [AXIL_DW/8-1:0] wr_strb,
    output logic                 wr_done,
    output logic                 wr_error,

    // READ REQUEST
    input  logic               rd_valid,
    input  logic [AXIL_AW-3:0] rd_addr,   // word address
    output logic               rd_done,
    output logic [AXIL_DW-1:0] rd_data,
    output logic               rd_error,

    // JOB QUEUE
    output job_t                        staged,
    input  logic                        desc_ok,
    input  logic [$clog2(JOBQ_DEPTH):0] queue_count,
    input  logic                        engine_busy,
    input  logic                        engine_aborting,
    input  logic                        retire,
    input  logic                        retire_aborted,
    output logic                        push,
    output logic                        abort,

    // WEIGHT WINDOW
    output logic               wt_start,
    output logic               wt_write,
    output logic [AXIL_AW-3:0] wt_addr,
    input  logic               wt_active,
    input  logic               wt_done,
    input  logic [AXIL_DW-1:0] wt_rdata,

    jrb_status_if.host status,

    output cfg_t cfg,
    output logic irq
);

  // ADDRESS MAP, WORDS BELOW 0x400
  localparam logic [7:0] REG_ID = 8'(16'h0000 >> 2);
  localparam logic [7:0] REG_VERSION = 8'(16'h0004 >> 2);
  localparam logic [7:0] REG_CTRL = 8'(16'h0008 >> 2);
  localparam logic [7:0] REG_STATUS = 8'(16'h000C >> 2);
  localparam logic [7:0] REG_ERR = 8'(16'h0010 >> 2);
  localparam logic [7:0] REG_IRQ_STATUS = 8'(16'h0014 >> 2);
  localparam logic [7:0] REG_IRQ_MASK = 8'(16'h0018 >> 2);
  localparam logic [7:0] REG_JOB_MODE = 8'(16'h0020 >> 2);
  localparam logic [7:0] REG_JOB_ILV = 8'(16'h0024 >> 2);
  localparam logic [7:0] REG_JOB_QMAP = 8'(16'h0028 >> 2);
  localparam logic [7:0] REG_JOB_NLEN = 8'(16'h002C >> 2);
  localparam logic [7:0] REG_JOB_NSEQ = 8'(16'h0030 >> 2);
  localparam logic [7:0] REG_JOB_SHOTS = 8'(16'h0034 >> 2);
  localparam logic [7:0] REG_JOB_SEED_LO = 8'(16'h0038 >> 2);
  localparam logic [7:0] REG_JOB_SEED_HI = 8'(16'h003C >> 2);
  localparam logic [7:0] REG_JOB_LEN = 8'(16'h0040 >> 2);
  localparam logic [7:0] REG_DUR_X90 = 8'(16'h0100 >> 2);
  localparam logic [7:0] REG_DUR_X180 = 8'(16'h0104 >> 2);
  localparam logic [7:0] REG_DUR_CZ = 8'(16'h0108 >> 2);
  localparam logic [7:0] REG_RO_DELAY = 8'(16'h010C >> 2);
  localparam logic [7:0] REG_RO_BEATS = 8'(16'h0110 >> 2);
  localparam logic [7:0] REG_REP_DELAY = 8'(16'h0114 >> 2);
  localparam logic [7:0] REG_SETTLE = 8'(16'h0118 >> 2);
  localparam logic [7:0] REG_NCO_FTW = 8'(16'h0120 >> 2);
  localparam logic [7:0] REG_NCO_PHASE = 8'(16'h0140 >> 2);
  localparam logic [7:0] REG_DISC_COEF = 8'(16'h0160 >> 2);
  localparam logic [7:0] REG_DISC_THRESH = 8'(16'h0180 >> 2);
  localparam logic [7:0] REG_LATE_OPS = 8'(16'h0200 >> 2);
  localparam logic [7:0] REG_AWG_STALLS = 8'(16'h0204 >> 2);
  localparam logic [7:0] REG_ADC_MISSING = 8'(16'h0208 >> 2);
  localparam logic [7:0] REG_MISSED_READOUTS = 8'(16'h020C >> 2);
  localparam logic [7:0] REG_RO_IQ = 8'(16'h0280 >> 2);

  localparam logic [AXIL_DW-1:0] BLOCK_ID = 32'h4A52_4231;
  localparam logic [AXIL_DW-1:0] BLOCK_VERSION = 32'h0001_0000;

  // ERR BITS
  localparam int unsigned ERR_DESC = 0;
  localparam int unsigned ERR_OVERFLOW = 1;
  localparam int unsigned ERR_BUSY = 2;
  localparam int unsigned ERR_RANGE = 3;
  localparam int unsigned ERR_ADDR = 4;
  localparam int unsigned ERR_LATE = 5;
  localparam int unsigned ERR_MISSED = 6;
  localparam int unsigned ERR_SATURATE = 7;
  localparam int unsigned ERR_ADC = 8;
  localparam int unsigned ERR_W = 9;

  // IRQ BITS
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ABORTED = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_W = 3;

  localparam int unsigned WORD_W = AXIL_AW - 2;
  localparam int unsigned NREGION = 8;  // 32-word regions below 0x400

  typedef enum logic [1:0] {
    W_IDLE,
    W_EXEC,
    W_WEIGHT
  } wr_state_e;

  typedef enum logic [1:0] {
    R_IDLE,
    R_EXEC,
    R_WEIGHT
  } rd_state_e;

  function automatic logic [AXIL_DW-1:0] merge_bytes(
      logic [AXIL_DW-1:0] current, logic [AXIL_DW-1:0] data, logic [AXIL_DW/8-1:0] strb);
    logic [AXIL_DW-1:0] merged;
    for (int b = 0; b < AXIL_DW / 8; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic is_weight(logic [WORD_W-1:0] word);
    return word[WORD_W-1];
  endfunction

  function automatic logic is_mapped(logic [WORD_W-1:0] word);
    logic [4:0] slot;
    slot = word[4:0];
    if (is_weight(word)) return 1'b1;
    if (word[WORD_W-2:8] != '0) return 1'b0;
    unique case (word[7:5])
      3'd0, 3'd2: return slot != 5'd7;
      3'd3: return slot < 5'd8;
      3'd4: return slot < 5'd4;
      3'd5: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_calibration(logic [WORD_W-1:0] word);
    return is_mapped(word) && !is_weight(word) && (word[7:5] == 3'd2 || word[7:5] == 3'd3);
  endfunction

  // STATE
  cfg_t               cal;
  logic [  ERR_W-1:0] err;
  logic [  IRQ_W-1:0] irq_status;
  logic [  IRQ_W-1:0] irq_mask;
  logic               busy_q;
  logic               aborting_q;
  logic [AXIL_DW-1:0] late_ops;
  logic [AXIL_DW-1:0] awg_stalls;
  logic [AXIL_DW-1:0] adc_missing;
  logic [AXIL_DW-1:0] missed_readouts;
  logic [  ERR_W-1:0] status_events;
  logic               busy;
  logic               queue_full;

  assign busy       = queue_count != '0 || busy_q;
  assign queue_full = queue_count == ($clog2(JOBQ_DEPTH) + 1)'(JOBQ_DEPTH);
  assign cfg        = cal;

  // REGISTER IMAGES
  logic [AXIL_DW-1:0] image_status;
  logic [AXIL_DW-1:0] image_job_mode;
  logic [AXIL_DW-1:0] image_coef     [  NQ];
  logic [AXIL_DW-1:0] image_ro       [4*NQ];

  assign image_status = AXIL_DW'({aborting_q, queue_count, busy});
  assign image_job_mode = {
    8'h00, staged.mask, staged.job_id, 4'h0, staged.reset_en, staged.ilv_en, staged.mode
  };

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      image_coef[q]   = {cal.coef_q[q], cal.coef_i[q]};
      image_ro[4*q]   = status.last_i[q][31:0];
      image_ro[4*q+1] = AXIL_DW'($signed(status.last_i[q][ACC_W-1:32]));
      image_ro[4*q+2] = status.last_q[q][31:0];
      image_ro[4*q+3] = AXIL_DW'($signed(status.last_q[q][ACC_W-1:32]));
    end
  end

  // READ MUX, FIRST STAGE
  // Each 32-word region is selected by word in the cycle after AR; the region pick is the
  // second stage, so a read returns three cycles after its AR handshake.
  logic [AXIL_DW-1:0] low_word[NREGION*32];

  always_comb begin
    for (int w = 0; w < NREGION * 32; w++) low_word[w] = '0;

    low_word[REG_ID]          = BLOCK_ID;
    low_word[REG_VERSION]     = BLOCK_VERSION;
    low_word[REG_STATUS]      = image_status;
    low_word[REG_ERR]         = AXIL_DW'(err);
    low_word[REG_IRQ_STATUS]  = AXIL_DW'(irq_status);
    low_word[REG_IRQ_MASK]    = AXIL_DW'(irq_mask);
    low_word[REG_JOB_MODE]    = image_job_mode;
    low_word[REG_JOB_ILV]     = AXIL_DW'(staged.ilv_idx);
    low_word[REG_JOB_QMAP]    = AXIL_DW'(staged.qmap);
    low_word[REG_JOB_NLEN]    = AXIL_DW'(staged.nlen);
    low_word[REG_JOB_NSEQ]    = AXIL_DW'(staged.nseq);
    low_word[REG_JOB_SHOTS]   = AXIL_DW'(staged.shots);
    low_word[REG_JOB_SEED_LO] = staged.seed[31:0];
    low_word[REG_JOB_SEED_HI] = staged.seed[63:32];
    for (int i = 0; i < NLEN_MAX; i++) low_word[REG_JOB_LEN+8'(i)] = AXIL_DW'(staged.len[i]);

    low_word[REG_DUR_X90]   = AXIL_DW'(cal.dur_x90);
    low_word[REG_DUR_X180]  = AXIL_DW'(cal.dur_x180);
    low_word[REG_DUR_CZ]    = AXIL_DW'(cal.dur_cz);
    low_word[REG_RO_DELAY]  = AXIL_DW'(cal.ro_delay);
    low_word[REG_RO_BEATS]  = AXIL_DW'(cal.ro_beats);
    low_word[REG_REP_DELAY] = cal.rep_delay;
    low_word[REG_SETTLE]    = AXIL_DW'(cal.settle);
    for (int q = 0; q < NQ; q++) begin
      low_word[REG_NCO_FTW+8'(q)]     = cal.ftw[q];
      low_word[REG_NCO_PHASE+8'(q)]   = cal.phase[q];
      low_word[REG_DISC_COEF+8'(q)]   = image_coef[q];
      low_word[REG_DISC_THRESH+8'(q)] = cal.thresh[q];
    end

    low_word[REG_LATE_OPS]        = late_ops;
    low_word[REG_AWG_STALLS]      = awg_stalls;
    low_word[REG_ADC_MISSING]     = adc_missing;
    low_word[REG_MISSED_READOUTS] = missed_readouts;
    for (int w = 0; w < 4 * NQ; w++) low_word[REG_RO_IQ+8'(w)] = image_ro[w];
  end

  // READ PIPELINE
  rd_state_e               rd_state;
  logic      [AXIL_DW-1:0] rd_region_value[NREGION];
  logic      [        2:0] rd_region;
  logic                    rd_mapped;
  logic                    rd_weight;
  logic                    rd_start;
  logic                    rd_event_busy;
  logic                    rd_event_addr;
  logic                    wr_claim;

  always_ff @(posedge clk) begin
    if (rd_state == R_IDLE && rd_valid) begin
      for (int r = 0; r < NREGION; r++) rd_region_value[r] <= low_word[{3'(r), rd_addr[4:0]}];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state  <= R_IDLE;
      rd_region <= '0;
      rd_mapped <= 1'b0;
      rd_weight <= 1'b0;
    end else begin
      unique case (rd_state)
        R_IDLE: begin
          if (rd_valid) begin
            rd_region <= rd_addr[7:5];
            rd_mapped <= is_mapped(rd_addr);
            rd_weight <= is_weight(rd_addr);
            rd_state  <= R_EXEC;
          end
        end
        R_EXEC: begin
          if (rd_done) rd_state <= R_IDLE;
          else if (rd_start) rd_state <= R_WEIGHT;
        end
        R_WEIGHT: begin
          if (wt_done) rd_state <= R_IDLE;
        end
        default: rd_state <= R_IDLE;
      endcase
    end
  end

  always_comb begin
    rd_done       = 1'b0;
    rd_error      = 1'b0;
    rd_data       = rd_region_value[rd_region];
    rd_start      = 1'b0;
    rd_event_busy = 1'b0;
    rd_event_addr = 1'b0;
    unique case (rd_state)
      R_EXEC: begin
        if (!rd_weight) begin
          rd_done       = 1'b1;
          rd_error      = !rd_mapped;
          rd_event_addr = !rd_mapped;
        end else if (busy) begin
          rd_done       = 1'b1;
          rd_error      = 1'b1;
          rd_event_busy = 1'b1;
        end else if (!wt_active && !wr_claim) begin
          rd_start = 1'b1;
        end
      end
      R_WEIGHT: begin
        rd_done = wt_done;
        rd_data = wt_rdata;
      end
      default: ;
    endcase
  end

  // WRITE DECODE
  logic      [        7:0] wr_word;
  wr_state_e               wr_state;
  logic                    wd_mapped;
  logic                    wd_weight;
  logic                    wd_calibration;
  logic                    wd_range_bad;
  logic                    wd_push;
  logic                    wd_abort;
  logic                    range_bad;
  logic      [AXIL_DW-1:0] merged_duration;
  logic      [AXIL_DW-1:0] merged_ro_beats;

  assign wr_word = wr_addr[7:0];

  always_comb begin
    unique case (wr_word)
      REG_DUR_X90: merged_duration = merge_bytes(AXIL_DW'(cal.dur_x90), wr_data, wr_strb);
      REG_DUR_X180: merged_duration = merge_bytes(AXIL_DW'(cal.dur_x180), wr_data, wr_strb);
      default: merged_duration = merge_bytes(AXIL_DW'(cal.dur_cz), wr_data, wr_strb);
    endcase
    merged_ro_beats = merge_bytes(AXIL_DW'(cal.ro_beats), wr_data, wr_strb);

    range_bad = 1'b0;
    if (wr_word == REG_DUR_X90 || wr_word == REG_DUR_X180 || wr_word == REG_DUR_CZ) begin
      range_bad = merged_duration < AXIL_DW'(DUR_MIN) || merged_duration > AXIL_DW'(2 ** DUR_W - 1);
    end
    if (wr_word == REG_RO_BEATS) begin
      range_bad = merged_ro_beats == '0 || merged_ro_beats > AXIL_DW'(WEIGHT_DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wd_mapped      <= 1'b0;
      wd_weight      <= 1'b0;
      wd_calibration <= 1'b0;
      wd_range_bad   <= 1'b0;
      wd_push        <= 1'b0;
      wd_abort       <= 1'b0;
    end else if (wr_state == W_IDLE && wr_valid) begin
      wd_mapped      <= is_mapped(wr_addr);
      wd_weight      <= is_weight(wr_addr);
      wd_calibration <= is_calibration(wr_addr);
      wd_range_bad   <= range_bad;
      wd_push        <= !is_weight(wr_addr) && wr_word == REG_CTRL && wr_strb[0] && wr_data[0];
      wd_abort       <= !is_weight(wr_addr) && wr_word == REG_CTRL && wr_strb[0] && wr_data[1];
    end
  end

  // WRITE EXECUTION
  logic             wr_apply;
  logic             wr_start;
  logic [ERR_W-1:0] wr_events;

  // A PUSH waits for a weight read in flight, so that the engine never turns busy under it.
  assign wr_claim = wr_state == W_EXEC && wd_mapped && (wd_weight || wd_push);

  always_comb begin
    wr_done   = 1'b0;
    wr_error  = 1'b0;
    wr_apply  = 1'b0;
    wr_start  = 1'b0;
    wr_events = '0;
    push      = 1'b0;
    unique case (wr_state)
      W_EXEC: begin
        if (!wd_mapped) begin
          wr_done             = 1'b1;
          wr_error            = 1'b1;
          wr_events[ERR_ADDR] = 1'b1;
        end else if ((wd_weight || wd_push) && wt_active) begin
          wr_done = 1'b0;
        end else if ((wd_calibration || wd_weight) && busy) begin
          wr_done             = 1'b1;
          wr_error            = 1'b1;
          wr_events[ERR_BUSY] = 1'b1;
        end else if (wd_calibration && wd_range_bad) begin
          wr_done              = 1'b1;
          wr_error             = 1'b1;
          wr_events[ERR_RANGE] = 1'b1;
        end else if (wd_push && (queue_full || !desc_ok)) begin
          wr_done                 = 1'b1;
          wr_error                = 1'b1;
          wr_events[ERR_OVERFLOW] = queue_full;
          wr_events[ERR_DESC]     = !desc_ok;
        end else if (wd_weight) begin
          wr_start = 1'b1;
        end else begin
          wr_done  = 1'b1;
          wr_apply = 1'b1;
          push     = wd_push;
        end
      end
      W_WEIGHT: wr_done = wt_done;
      default:  ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= W_IDLE;
      abort    <= 1'b0;
    end else begin
      abort <= wr_apply && wd_abort;
      unique case (wr_state)
        W_IDLE:   if (wr_valid) wr_state <= W_EXEC;
        W_EXEC: begin
          if (wr_done) wr_state <= W_IDLE;
          else if (wr_start) wr_state <= W_WEIGHT;
        end
        W_WEIGHT: if (wt_done) wr_state <= W_IDLE;
        default:  wr_state <= W_IDLE;
      endcase
    end
  end

  // WEIGHT ENGINE REQUEST
  assign wt_start = wr_start || rd_start;
  assign wt_write = wr_start;
  assign wt_addr  = wr_start ? wr_addr : rd_addr;

  // WRITABLE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= '0;
      for (int g = 0; g < NQ; g++) staged.qmap[g] <= QW'(g);
      cal.dur_x90   <= DUR_W'(8);
      cal.dur_x180  <= DUR_W'(8);
      cal.dur_cz    <= DUR_W'(16);
      cal.ro_delay  <= RO_DELAY_W'(64);
      cal.ro_beats  <= RO_BEATS_W'(600);
      cal.rep_delay <= REP_W'(166667);
      cal.settle    <= SETTLE_W'(100);
      cal.ftw       <= '0;
      cal.phase     <= '0;
      cal.coef_i    <= '0;
      cal.coef_q    <= '0;
      cal.thresh    <= '0;
      irq_mask      <= '0;
    end else if (wr_apply) begin
      // staging
      if (wr_word == REG_JOB_MODE) begin
        if (wr_strb[0]) begin
          staged.mode     <= mode_e'(wr_data[1:0]);
          staged.ilv_en   <= wr_data[2];
          staged.reset_en <= wr_data[3];
        end
        if (wr_strb[1]) staged.job_id <= wr_data[15:8];
        if (wr_strb[2]) staged.mask <= wr_data[23:16];
      end
      if (wr_word == REG_JOB_ILV) begin
        staged.ilv_idx <= CIDX_W'(merge_bytes(AXIL_DW'(staged.ilv_idx), wr_data, wr_strb));
      end
      if (wr_word == REG_JOB_QMAP) begin
        staged.qmap <= (NQ * QW)'(merge_bytes(AXIL_DW'(staged.qmap), wr_data, wr_strb));
      end
      if (wr_word == REG_JOB_NLEN) begin
        staged.nlen <= (LENIDX_W + 1)'(merge_bytes(AXIL_DW'(staged.nlen), wr_data, wr_strb));
      end
      if (wr_word == REG_JOB_NSEQ) begin
        staged.nseq <= NSEQ_W'(merge_bytes(AXIL_DW'(staged.nseq), wr_data, wr_strb));
      end
      if (wr_word == REG_JOB_SHOTS) begin
        staged.shots <= SHOT_W'(merge_bytes(AXIL_DW'(staged.shots), wr_data, wr_strb));
      end
      if (wr_word == REG_JOB_SEED_LO) begin
        staged.seed[31:0] <= merge_bytes(staged.seed[31:0], wr_data, wr_strb);
      end
      if (wr_word == REG_JOB_SEED_HI) begin
        staged.seed[63:32] <= merge_bytes(staged.seed[63:32], wr_data, wr_strb);
      end
      for (int i = 0; i < NLEN_MAX; i++) begin
        if (wr_word == REG_JOB_LEN + 8'(i)) begin
          staged.len[i] <= LEN_W'(merge_bytes(AXIL_DW'(staged.len[i]), wr_data, wr_strb));
        end
      end

      // calibration
      if (wr_word == REG_DUR_X90) cal.dur_x90 <= DUR_W'(merged_duration);
      if (wr_word == REG_DUR_X180) cal.dur_x180 <= DUR_W'(merged_duration);
      if (wr_word == REG_DUR_CZ) cal.dur_cz <= DUR_W'(merged_duration);
      if (wr_word == REG_RO_DELAY) begin
        cal.ro_delay <= RO_DELAY_W'(merge_bytes(AXIL_DW'(cal.ro_delay), wr_data, wr_strb));
      end
      if (wr_word == REG_RO_BEATS) cal.ro_beats <= RO_BEATS_W'(merged_ro_beats);
      if (wr_word == REG_REP_DELAY) begin
        cal.rep_delay <= merge_bytes(cal.rep_delay, wr_data, wr_strb);
      end
      if (wr_word == REG_SETTLE) begin
        cal.settle <= SETTLE_W'(merge_bytes(AXIL_DW'(cal.settle), wr_data, wr_strb));
      end
      for (int q = 0; q < NQ; q++) begin
        if (wr_word == REG_NCO_FTW + 8'(q)) begin
          cal.ftw[q] <= merge_bytes(cal.ftw[q], wr_data, wr_strb);
        end
        if (wr_word == REG_NCO_PHASE + 8'(q)) begin
          cal.phase[q] <= merge_bytes(cal.phase[q], wr_data, wr_strb);
        end
        if (wr_word == REG_DISC_COEF + 8'(q)) begin
          {cal.coef_q[q], cal.coef_i[q]} <= merge_bytes(image_coef[q], wr_data, wr_strb);
        end
        if (wr_word == REG_DISC_THRESH + 8'(q)) begin
          cal.thresh[q] <= merge_bytes(cal.thresh[q], wr_data, wr_strb);
        end
      end

      // interrupt enables
      if (wr_word == REG_IRQ_MASK) begin
        irq_mask <= IRQ_W'(merge_bytes(AXIL_DW'(irq_mask), wr_data, wr_strb));
      end
    end
  end

  // STATUS INPUTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      aborting_q      <= 1'b0;
      late_ops        <= '0;
      awg_stalls      <= '0;
      adc_missing     <= '0;
      missed_readouts <= '0;
      status_events   <= '0;
    end else begin
      busy_q                      <= engine_busy;
      aborting_q                  <= engine_aborting;
      late_ops                    <= status.late_ops;
      awg_stalls                  <= status.awg_stalls;
      adc_missing                 <= status.adc_missing;
      missed_readouts             <= status.missed_readouts;

      status_events               <= '0;
      status_events[ERR_LATE]     <= status.late_ops != late_ops;
      status_events[ERR_MISSED]   <= status.missed_readouts != missed_readouts;
      status_events[ERR_SATURATE] <= status.acc_saturated;
      status_events[ERR_ADC]      <= status.adc_missing != adc_missing;
    end
  end

  // ERROR AND INTERRUPT STATE
  // A set and a W1C clear of the same bit in one cycle leave it set, so no event is lost.
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [ERR_W-1:0] clear_bits;

  always_comb begin
    for (int i = 0; i < ERR_W; i++) clear_bits[i] = wr_strb[i/8] && wr_data[i];

    err_set              = wr_events | status_events;
    err_set[ERR_BUSY]    = err_set[ERR_BUSY] || rd_event_busy;
    err_set[ERR_ADDR]    = err_set[ERR_ADDR] || rd_event_addr;
    err_clear            = wr_apply && wr_word == REG_ERR ? clear_bits : '0;

    irq_set              = '0;
    irq_set[IRQ_DONE]    = retire && !retire_aborted;
    irq_set[IRQ_ABORTED] = retire && retire_aborted;
    irq_set[IRQ_ERROR]   = err_set != '0;
    irq_clear            = wr_apply && wr_word == REG_IRQ_STATUS ? IRQ_W'(clear_bits) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err        <= '0;
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      err        <= (err & ~err_clear) | err_set;
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq        <= (irq_status & irq_mask) != '0;
    end
  end

endmodule
