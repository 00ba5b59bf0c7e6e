package jrb_tb_pkg;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_VERSION = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_ERR = 16'h010;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h014;
  localparam logic [15:0] REG_IRQ_MASK = 16'h018;
  localparam logic [15:0] REG_JOB_MODE = 16'h020;
  localparam logic [15:0] REG_JOB_ILV = 16'h024;
  localparam logic [15:0] REG_JOB_QMAP = 16'h028;
  localparam logic [15:0] REG_JOB_NLEN = 16'h02C;
  localparam logic [15:0] REG_JOB_NSEQ = 16'h030;
  localparam logic [15:0] REG_JOB_SHOTS = 16'h034;
  localparam logic [15:0] REG_JOB_SEED_LO = 16'h038;
  localparam logic [15:0] REG_JOB_SEED_HI = 16'h03C;
  localparam logic [15:0] REG_JOB_LEN0 = 16'h040;
  localparam logic [15:0] REG_DUR_X90 = 16'h100;
  localparam logic [15:0] REG_DUR_X180 = 16'h104;
  localparam logic [15:0] REG_DUR_CZ = 16'h108;
  localparam logic [15:0] REG_RO_DELAY = 16'h10C;
  localparam logic [15:0] REG_RO_BEATS = 16'h110;
  localparam logic [15:0] REG_REP_DELAY = 16'h114;
  localparam logic [15:0] REG_SETTLE = 16'h118;
  localparam logic [15:0] REG_NCO_FTW0 = 16'h120;
  localparam logic [15:0] REG_NCO_PHASE0 = 16'h140;
  localparam logic [15:0] REG_DISC_COEF0 = 16'h160;
  localparam logic [15:0] REG_DISC_THRESH0 = 16'h180;
  localparam logic [15:0] REG_LATE_OPS = 16'h200;
  localparam logic [15:0] REG_AWG_STALLS = 16'h204;
  localparam logic [15:0] REG_ADC_MISSING = 16'h208;
  localparam logic [15:0] REG_MISSED_READOUTS = 16'h20C;
  localparam logic [15:0] REG_RO_I_LO0 = 16'h280;
  localparam logic [15:0] REG_WEIGHT0 = 16'h8000;

  localparam logic [31:0] ID_VALUE = 32'h4A52_4231;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] QMAP_RESET = 32'h00FA_C688;

  // CTRL AND STATUS BITS
  localparam int CTRL_PUSH = 0;
  localparam int CTRL_ABORT = 1;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_ABORTING = 4;

  // ERR BITS
  localparam int ERR_DESC = 0;
  localparam int ERR_OVERFLOW = 1;
  localparam int ERR_BUSY = 2;
  localparam int ERR_RANGE = 3;
  localparam int ERR_ADDR = 4;
  localparam int ERR_LATE = 5;
  localparam int ERR_MISSED = 6;
  localparam int ERR_SATURATE = 7;
  localparam int ERR_ADC = 8;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // JOB MODES
  localparam int MODE_RB1 = 0;
  localparam int MODE_RB2 = 1;
  localparam int MODE_ASSIGN1 = 2;
  localparam int MODE_ASSIGN2 = 3;

  // TESTBENCH COVER POINTS
  localparam int CP_RB1_LEN_1 = 0;
  localparam int CP_RB1_LEN_4096 = 1;
  localparam int CP_RB2_LEN_1 = 2;
  localparam int CP_RB2_LEN_4096 = 3;
  localparam int CP_RB1_ILV_IDENTITY = 4;
  localparam int CP_RB2_ILV_IDENTITY = 5;
  localparam int CP_RESET_MID = 6;  // plus the mode
  localparam int CP_B2B = 10;  // plus 4 x earlier mode + later mode
  localparam int CP_REFUSE_DESC = 26;  // plus the ERR bit, DESC to ADDR
  localparam int CP_REFUSE_OVERFLOW_DESC = 31;
  localparam int CP_JOB_QUEUE_FULL = 32;
  localparam int CP_REC_BLOCK = 33;
  localparam int CP_REC_BLOCK_ABORTED = 34;
  localparam int CP_REC_ASSIGN1 = 35;
  localparam int CP_REC_ASSIGN2 = 36;
  localparam int CP_REC_ASSIGN_ABORTED = 37;
  localparam int CP_REC_JOBEND_DONE = 38;
  localparam int CP_REC_JOBEND_ABORTED = 39;
  localparam int CP_REC_JOBEND_DROPPED = 40;
  localparam int CP_RESET_X180_FIRST = 41;
  localparam int CP_RESET_X180_SECOND = 42;
  localparam int POINTS = 43;

  // JOB DESCRIPTOR AS STAGED
  typedef struct {
    int unsigned mode;
    bit          ilv_en;
    int unsigned ilv_idx;
    bit          reset_en;
    int unsigned job_id;
    int unsigned mask;
    int unsigned qmap;
    int unsigned nlen;
    int unsigned len[16];
    int unsigned nseq;
    int unsigned shots;
    int unsigned seed_lo;
    int unsigned seed_hi;
  } job_desc_t;

  // CALIBRATION SHADOW
  typedef struct {
    int unsigned dur_x90;
    int unsigned dur_x180;
    int unsigned dur_cz;
    int unsigned ro_delay;
    int unsigned ro_beats;
    int unsigned rep_delay;
    int unsigned settle;
  } cal_t;

  function automatic job_desc_t default_job();
    job_desc_t job;
    job.mode = 0;
    job.ilv_en = 0;
    job.ilv_idx = 0;
    job.reset_en = 0;
    job.job_id = 1;
    job.mask = 8'hFF;
    job.qmap = QMAP_RESET;
    job.nlen = 1;
    foreach (job.len[i]) job.len[i] = 0;
    job.len[0] = 2;
    job.nseq = 1;
    job.shots = 1;
    job.seed_lo = 32'h1234_5678;
    job.seed_hi = 32'h9ABC_DEF0;
    return job;
  endfunction

  function automatic int unsigned job_mode_word(job_desc_t job);
    return (job.mode & 3) | (int'(job.ilv_en) << 2) | (int'(job.reset_en) << 3) |
        ((job.job_id & 8'hFF) << 8) | ((job.mask & 8'hFF) << 16);
  endfunction

  function automatic string hex64(longint unsigned value);
    return $sformatf("%016h", value);
  endfunction

endpackage
