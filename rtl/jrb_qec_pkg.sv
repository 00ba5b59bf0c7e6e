// Shared widths, codes and code geometry of the syndrome decoder block.
package jrb_qec_pkg;

  // SIZES
  localparam int unsigned D_MIN = 3;
  localparam int unsigned D_MAX = 7;
  localparam int unsigned NQ = 64;  // frame qubits
  localparam int unsigned QUBIT_W = 6;
  localparam int unsigned ROUND_W = 32;
  localparam int unsigned OPQ_DEPTH = 64;
  localparam int unsigned FLIPQ_DEPTH = 64;
  localparam int unsigned OUTQ_DEPTH = 64;
  localparam int unsigned CORRQ_DEPTH = 16;  // correction rows a type
  localparam int unsigned SEQ_W = 16;  // corrected outcome sequence number
  localparam int unsigned CNT_W = 32;  // saturating counters
  localparam int unsigned WTIME_W = 16;  // window time in cycles, saturating
  localparam int unsigned DEFECTS_ADD_W = 5;  // detection events of one layer, up to S
  localparam int unsigned WEIGHT_ADD_W = 6;  // corrections of one row, up to D*D
  localparam int unsigned LEVEL_W = 7;  // queue level, 0 to 64

  // AXI
  localparam int unsigned AXIL_AW = 12;
  localparam int unsigned AXIL_DW = 32;
  localparam int unsigned OP_W = 64;
  localparam int unsigned OP_USER_W = 2;
  localparam int unsigned SYN_USER_W = 5;
  localparam int unsigned RAW_W = 8;
  localparam int unsigned MEAS_W = 32;

  // STABILIZER TYPES
  localparam int unsigned NTYPE = 2;
  localparam int unsigned TYPE_X = 0;  // detects Z errors, corrects frame Z bits
  localparam int unsigned TYPE_Z = 1;  // detects X errors, corrects frame X bits

  // SYNDROME BEAT TUSER
  localparam int unsigned SYN_FIRST = 0;
  localparam int unsigned SYN_FINAL = 1;
  localparam int unsigned SYN_PERFECT = 2;
  localparam int unsigned SYN_X_VALID = 3;
  localparam int unsigned SYN_Z_VALID = 4;

  // OP FIELDS
  localparam int unsigned OP_STAMP_LSB = 0;
  localparam int unsigned OP_CODE_LSB = 32;
  localparam int unsigned OP_CODE_W = 8;
  localparam int unsigned OP_QA_LSB = 40;
  localparam int unsigned OP_QB_LSB = 48;
  localparam int unsigned OP_PARAM_LSB = 56;
  localparam int unsigned OP_PARAM_W = 8;

  localparam int unsigned OP_USER_INSERTED = 0;  // X inserted by the frame ahead of a Z rotation
  localparam int unsigned OP_USER_LATE = 1;

  typedef enum logic [OP_CODE_W-1:0] {
    OPC_X     = 8'h01,
    OPC_Y     = 8'h02,
    OPC_Z     = 8'h03,
    OPC_H     = 8'h04,
    OPC_S     = 8'h05,
    OPC_SDG   = 8'h06,
    OPC_SX    = 8'h07,
    OPC_SXDG  = 8'h08,
    OPC_CNOT  = 8'h09,
    OPC_CZ    = 8'h0A,
    OPC_SWAP  = 8'h0B,
    OPC_T     = 8'h0C,
    OPC_TDG   = 8'h0D,
    OPC_PHASE = 8'h0E,
    OPC_MZ    = 8'h0F,
    OPC_MX    = 8'h10,
    OPC_RESET = 8'h11
  } opcode_e;

  typedef enum logic [2:0] {
    OPCLASS_BAD,
    OPCLASS_PAULI,
    OPCLASS_CLIFFORD1,
    OPCLASS_CLIFFORD2,
    OPCLASS_ROTATION,
    OPCLASS_MEASURE,
    OPCLASS_RESET
  } opclass_e;

  typedef struct packed {
    logic [OP_PARAM_W-1:0] param;
    logic [1:0]            pad_b;
    logic [QUBIT_W-1:0]    qubit_b;
    logic [1:0]            pad_a;
    logic [QUBIT_W-1:0]    qubit_a;
    logic [OP_CODE_W-1:0]  code;
    logic [ROUND_W-1:0]    stamp;
  } op_t;

  // CORRECTED OUTCOME FIELDS
  localparam int unsigned MEAS_OUTCOME = 0;
  localparam int unsigned MEAS_RAW = 1;
  localparam int unsigned MEAS_BASIS = 2;  // 0 Z, 1 X
  localparam int unsigned MEAS_FLIP = 3;
  localparam int unsigned MEAS_QUBIT_LSB = 8;
  localparam int unsigned MEAS_SEQ_LSB = 16;

  // ERRORS, in ERR and ERR_COUNT order
  localparam int unsigned NERR = 7;
  localparam int unsigned ERR_NO_STREAM = 0;
  localparam int unsigned ERR_PERFECT = 1;
  localparam int unsigned ERR_FIRST = 2;
  localparam int unsigned ERR_BAD_OP = 3;
  localparam int unsigned ERR_LATE = 4;
  localparam int unsigned ERR_STAMP = 5;
  localparam int unsigned ERR_UNPAIRED = 6;

  // REGISTER MAP, byte addresses
  localparam logic [AXIL_AW-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_AW-1:0] REG_CTRL = 12'h004;
  localparam logic [AXIL_AW-1:0] REG_CONFIG = 12'h008;
  localparam logic [AXIL_AW-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_AW-1:0] REG_ERR = 12'h010;
  localparam logic [AXIL_AW-1:0] REG_EVENT = 12'h014;
  localparam logic [AXIL_AW-1:0] REG_IRQ_MASK = 12'h018;
  localparam logic [AXIL_AW-1:0] REG_ROUND = 12'h01C;
  localparam logic [AXIL_AW-1:0] REG_OPQ_LEVEL = 12'h020;
  localparam logic [AXIL_AW-1:0] REG_FLIPQ_LEVEL = 12'h024;
  localparam logic [AXIL_AW-1:0] REG_OUTQ_LEVEL = 12'h028;
  localparam logic [AXIL_AW-1:0] REG_ERR_COUNT = 12'h040;  // NERR words
  localparam logic [AXIL_AW-1:0] REG_DISCARDS = 12'h060;
  localparam logic [AXIL_AW-1:0] REG_ROUNDS = 12'h064;
  localparam logic [AXIL_AW-1:0] REG_TYPE_X = 12'h080;  // per-type block
  localparam logic [AXIL_AW-1:0] REG_TYPE_Z = 12'h0A0;
  localparam logic [AXIL_AW-1:0] REG_FRAME_X_LO = 12'h100;
  localparam logic [AXIL_AW-1:0] REG_FRAME_X_HI = 12'h104;
  localparam logic [AXIL_AW-1:0] REG_FRAME_Z_LO = 12'h108;
  localparam logic [AXIL_AW-1:0] REG_FRAME_Z_HI = 12'h10C;

  // word offsets inside a per-type block
  localparam int unsigned TREG_FRONTIER = 0;
  localparam int unsigned TREG_WINDOWS = 1;
  localparam int unsigned TREG_DEFECTS = 2;
  localparam int unsigned TREG_WEIGHT = 3;
  localparam int unsigned TREG_STALLS = 4;
  localparam int unsigned TREG_WINDOW_MAX = 5;

  localparam logic [15:0] ID_MAGIC = 16'h5143;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // CODE GEOMETRY
  // Stabilizers sit at the measure positions (2x, 2y), x and y in 0..D, of
  // the rotated layout; data qubit q = i*D + j sits at (2j+1, 2i+1).
  function automatic int unsigned qec_stab_count(input int unsigned d);
    return (d * d - 1) / 2;
  endfunction

  function automatic bit qec_is_stab(input int unsigned d, input int unsigned t,
                                     input int unsigned x, input int unsigned y);
    bit odd;
    odd = ((x + y) % 2) == 1;
    if (t == TYPE_X) return odd && x != 0 && x != d;
    return !odd && y != 0 && y != d;
  endfunction

  // position y*(D+1)+x of stabilizer s of type t, numbered row by row
  function automatic int unsigned qec_stab_pos(input int unsigned d, input int unsigned t,
                                               input int unsigned s);
    int unsigned n;
    int unsigned pos;
    n   = 0;
    pos = 0;
    for (int unsigned y = 0; y <= D_MAX; y++) begin
      for (int unsigned x = 0; x <= D_MAX; x++) begin
        if (y <= d && x <= d && qec_is_stab(d, t, x, y)) begin
          if (n == s) pos = y * (d + 1) + x;
          n++;
        end
      end
    end
    return pos;
  endfunction

  // k-th data qubit of stabilizer s in ascending order, or -1 past its weight
  function automatic int qec_stab_qubit(input int unsigned d, input int unsigned t,
                                        input int unsigned s, input int unsigned k);
    int unsigned pos;
    int x;
    int y;
    int i;
    int j;
    int n;
    int found;
    pos   = qec_stab_pos(d, t, s);
    x     = int'(pos % (d + 1));
    y     = int'(pos / (d + 1));
    n     = 0;
    found = -1;
    for (int corner = 0; corner < 4; corner++) begin
      i = y - 1 + corner / 2;
      j = x - 1 + corner % 2;
      if (i >= 0 && i < int'(d) && j >= 0 && j < int'(d)) begin
        if (n == int'(k)) found = i * int'(d) + j;
        n++;
      end
    end
    return found;
  endfunction

  function automatic int unsigned qec_stab_weight(input int unsigned d, input int unsigned t,
                                                  input int unsigned s);
    int unsigned w;
    w = 0;
    for (int unsigned k = 0; k < 4; k++) if (qec_stab_qubit(d, t, s, k) >= 0) w++;
    return w;
  endfunction

  // k-th stabilizer of type t (ascending) that holds data qubit q, or -1 for the boundary
  function automatic int qec_qubit_stab(input int unsigned d, input int unsigned t,
                                        input int unsigned q, input int unsigned k);
    int n;
    int found;
    n     = 0;
    found = -1;
    for (int unsigned s = 0; s < qec_stab_count(D_MAX); s++) begin
      if (s < qec_stab_count(d)) begin
        for (int unsigned m = 0; m < 4; m++) begin
          if (qec_stab_qubit(d, t, s, m) == int'(q)) begin
            if (n == int'(k)) found = int'(s);
            n++;
          end
        end
      end
    end
    return found;
  endfunction

  // OP CLASSES
  function automatic opclass_e qec_op_class(input logic [OP_CODE_W-1:0] code);
    case (code)
      OPC_X, OPC_Y, OPC_Z: return OPCLASS_PAULI;
      OPC_H, OPC_S, OPC_SDG, OPC_SX, OPC_SXDG: return OPCLASS_CLIFFORD1;
      OPC_CNOT, OPC_CZ, OPC_SWAP: return OPCLASS_CLIFFORD2;
      OPC_T, OPC_TDG, OPC_PHASE: return OPCLASS_ROTATION;
      OPC_MZ, OPC_MX: return OPCLASS_MEASURE;
      OPC_RESET: return OPCLASS_RESET;
      default: return OPCLASS_BAD;
    endcase
  endfunction

  // serial-number order of 32-bit rounds: a before b
  function automatic logic round_before(input logic [ROUND_W-1:0] a, input logic [ROUND_W-1:0] b);
    logic [ROUND_W-1:0] diff;
    diff = a - b;
    return diff[ROUND_W-1];
  endfunction

endpackage
