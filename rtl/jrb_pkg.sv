// Shared widths, codes, records and configuration of the engine.
package jrb_pkg;

  // SIZES
  localparam int unsigned NQ = 8;  // physical qubits, tones, groups
  localparam int unsigned NPAIR = 4;  // two-qubit groups
  localparam int unsigned QW = 3;  // qubit number
  localparam int unsigned NLANE = 6;  // ADC samples a beat
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned ADC_W = NLANE * SAMPLE_W;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned ACC_FRAC = 15;  // accumulator LSB is 2^-15 sample LSB
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned WEIGHT_DEPTH = 1024;
  localparam int unsigned WROW_DEPTH = 256;
  localparam int unsigned WROW_W = 128;  // four beats of {wq, wi}
  localparam int unsigned NCO_W = 32;

  // AXI
  localparam int unsigned AXIL_AW = 16;
  localparam int unsigned AXIL_DW = 32;
  localparam int unsigned AXIS_DW = 64;

  // JOBS
  localparam int unsigned JOBQ_DEPTH = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned JOBID_W = 8;
  localparam int unsigned NLEN_MAX = 16;
  localparam int unsigned LENIDX_W = 4;
  localparam int unsigned LEN_W = 13;  // 1 .. 4096
  localparam int unsigned LEN_MAX = 4096;
  localparam int unsigned SEQ_W = 8;  // sequence index 0 .. 255
  localparam int unsigned NSEQ_W = 9;  // sequence count 1 .. 256
  localparam int unsigned SHOT_W = 16;  // shots per block 1 .. 65535
  localparam int unsigned SHOTID_W = 3;  // internal shot number, wraps
  localparam int unsigned SEED_W = 64;
  localparam int unsigned JOBSHOT_W = 32;  // shots started in a job

  // CLIFFORDS
  localparam int unsigned NC1 = 24;
  localparam int unsigned C1_W = 5;
  localparam int unsigned NC2 = 11520;
  localparam int unsigned NSYMP = 720;
  localparam int unsigned C2_W = 14;
  localparam int unsigned SYMP_W = 10;
  localparam int unsigned CIDX_W = 14;  // index in either mode

  // PRNG
  localparam int unsigned PRNG_W = 128;  // xoshiro128** state
  localparam int unsigned PRNG_OUT_W = 32;

  // TIMELINE
  localparam int unsigned DUR_W = 8;
  localparam int unsigned DUR_MIN = 4;
  localparam int unsigned RO_DELAY_W = 16;
  localparam int unsigned RO_BEATS_W = 11;  // 1 .. 1024
  localparam int unsigned REP_W = 32;
  localparam int unsigned SETTLE_W = 16;
  localparam int unsigned FB_LATENCY = 24;  // last window beat to reset beat, cycles
  localparam int unsigned DEMOD_LATENCY_MAX = 14;  // last window beat to I/Q valid
  localparam int unsigned DEMOD_LATENCY = 10;
  localparam int unsigned DISC_LATENCY_MAX = 6;  // I/Q valid to state valid
  localparam int unsigned OPQ_DEPTH = 16;
  localparam int unsigned EMIT_IN_DEPTH = 8;  // Clifford credits per group, a power of two

  // RESULTS
  localparam int unsigned RESQ_DEPTH = 64;
  localparam int unsigned RESQ_CNT_W = 7;
  localparam int unsigned RES_BEATS_W = 7;
  localparam int unsigned REC_BLOCK_BEATS = 2;
  localparam int unsigned REC_ASSIGN1_BEATS = 3;
  localparam int unsigned REC_ASSIGN2_BEATS = 7;
  localparam int unsigned COUNT_W = 24;  // assignment matrix count
  localparam int unsigned NBANK = 2;  // assignment matrix banks
  localparam int unsigned BANK_W = 1;

  // MODES
  typedef enum logic [1:0] {
    MODE_RB1     = 2'd0,
    MODE_RB2     = 2'd1,
    MODE_ASSIGN1 = 2'd2,
    MODE_ASSIGN2 = 2'd3
  } mode_e;

  // AWG OPS
  typedef enum logic [2:0] {
    OP_NOP  = 3'd0,
    OP_X90  = 3'd1,
    OP_Y90  = 3'd2,
    OP_X180 = 3'd3,
    OP_CZ   = 3'd4,
    OP_MEAS = 3'd5
  } op_e;

  // one 8-bit slot of an AWG beat: {partner, vz, op}
  typedef struct packed {
    logic [QW-1:0] partner;
    logic [1:0]    vz;       // quarter turns, applied before the op
    op_e           op;
  } slot_t;

  typedef slot_t [NQ-1:0] beat_t;

  // RECORDS
  typedef enum logic [3:0] {
    REC_BLOCK   = 4'd1,
    REC_ASSIGN  = 4'd2,
    REC_JOB_END = 4'd3
  } rec_type_e;

  typedef enum logic [3:0] {
    JOB_DONE    = 4'd0,
    JOB_ABORTED = 4'd1
  } job_status_e;

  // JOB DESCRIPTOR
  typedef struct packed {
    mode_e                          mode;
    logic                           ilv_en;
    logic [CIDX_W-1:0]              ilv_idx;
    logic                           reset_en;  // active reset
    logic [JOBID_W-1:0]             job_id;
    logic [NQ-1:0]                  mask;      // groups
    logic [NQ-1:0][QW-1:0]          qmap;
    logic [LENIDX_W:0]              nlen;      // 1 .. 16
    logic [NLEN_MAX-1:0][LEN_W-1:0] len;
    logic [NSEQ_W-1:0]              nseq;      // 1 .. 256
    logic [SHOT_W-1:0]              shots;
    logic [SEED_W-1:0]              seed;
  } job_t;

  // READOUT TAG, carried from the measure beat to the result records
  typedef struct packed {
    logic [SHOTID_W-1:0]   shot_id;
    logic [SLOT_W-1:0]     slot;      // job queue entry
    logic [JOBID_W-1:0]    job_id;
    mode_e                 mode;
    logic [NQ-1:0]         mask;      // groups
    logic [NQ-1:0][QW-1:0] qmap;
    logic [SEQ_W-1:0]      seq_idx;   // round in assignment jobs
    logic [LENIDX_W-1:0]   len_idx;   // prepared state in assignment jobs
    logic [LEN_W-1:0]      length;
    logic [SHOT_W-1:0]     shot;      // shot within the block
    logic                  last_blk;
    logic                  last_job;
  } tag_t;

  // SHOT DESCRIPTOR, ctrl to emitter
  typedef struct packed {
    tag_t              tag;
    logic              ilv_en;
    logic [CIDX_W-1:0] ilv_idx;
    logic              reset_en;
    logic [6:0]        res_beats;  // worst-case result beats of this shot
  } shot_t;

  // SHOT COMMAND, ctrl to randomizer
  typedef struct packed {
    logic [SHOTID_W-1:0] shot_id;
    logic                new_block;  // derive a new start state first
    mode_e               mode;
    logic [NQ-1:0]       mask;
    logic [SEED_W-1:0]   seed;
    logic [SEQ_W-1:0]    seq_idx;
    logic [LENIDX_W-1:0] len_idx;
    logic [LEN_W-1:0]    length;
    logic                ilv_en;
    logic [CIDX_W-1:0]   ilv_idx;
  } rcmd_t;

  // CLIFFORD to the emitter
  typedef struct packed {
    logic [SHOTID_W-1:0] shot_id;
    logic [CIDX_W-1:0]   idx;
    logic                ilv;      // play the interleaved gate after it
    logic                last;     // recovery gate, closes the sequence
  } cliff_t;

  // JOB-END TOKEN, ctrl to statistics
  typedef struct packed {
    logic [JOBID_W-1:0]   job_id;
    mode_e                mode;
    logic [NQ-1:0]        mask;
    job_status_e          status;
    logic [JOBSHOT_W-1:0] shots_started;
  } jobend_t;

  // CALIBRATION, static while a job runs
  typedef struct packed {
    logic [DUR_W-1:0]         dur_x90;    // X90 and Y90
    logic [DUR_W-1:0]         dur_x180;
    logic [DUR_W-1:0]         dur_cz;
    logic [RO_DELAY_W-1:0]    ro_delay;
    logic [RO_BEATS_W-1:0]    ro_beats;
    logic [REP_W-1:0]         rep_delay;
    logic [SETTLE_W-1:0]      settle;
    logic [NQ-1:0][NCO_W-1:0] ftw;
    logic [NQ-1:0][NCO_W-1:0] phase;
    logic [NQ-1:0][15:0]      coef_i;
    logic [NQ-1:0][15:0]      coef_q;
    logic [NQ-1:0][31:0]      thresh;
  } cfg_t;

  // HELPERS
  // a flush keeps only the named started shot
  function automatic logic shot_kept(logic keep_valid, logic [SHOTID_W-1:0] keep_id,
                                     logic [SHOTID_W-1:0] shot);
    return keep_valid && shot == keep_id;
  endfunction

  function automatic logic [6:0] result_beats(mode_e mode, logic [NQ-1:0] mask);
    logic [3:0] groups;
    logic [6:0] per_group;
    groups = 4'($countones(mask));
    unique case (mode)
      MODE_RB1, MODE_RB2: per_group = 7'(REC_BLOCK_BEATS);
      MODE_ASSIGN1:       per_group = 7'(REC_ASSIGN1_BEATS);
      default:            per_group = 7'(REC_ASSIGN2_BEATS);
    endcase
    return 7'(groups * per_group + 7'd1);
  endfunction

endpackage
