package jrb_qec_tb_pkg;
  import jrb_qec_pkg::*;

  typedef bit [NQ-1:0] mask_t;

  // STABILIZER TABLEAU
  // Aaronson-Gottesman tableau over the 64 frame qubits: rows 0..63 destabilizers, 64..127
  // stabilizers, 128 scratch. A row with both bits of a qubit set holds Y there.
  class qec_tableau;
    mask_t x[2*NQ+1];
    mask_t z[2*NQ+1];
    bit    r[2*NQ+1];

    function new();
      clear();
    endfunction

    function void clear();
      for (int i = 0; i < 2 * NQ + 1; i++) begin
        x[i] = '0;
        z[i] = '0;
        r[i] = 0;
      end
      for (int i = 0; i < NQ; i++) begin
        x[i][i]    = 1;
        z[NQ+i][i] = 1;
      end
    endfunction

    function void copy_from(qec_tableau other);
      x = other.x;
      z = other.z;
      r = other.r;
    endfunction

    // row h := row h * row i, with the phase of the product
    function void rowsum(int h, int i);
      mask_t x1, z1, x2, z2, pos, neg;
      int e;
      x1  = x[i];
      z1  = z[i];
      x2  = x[h];
      z2  = z[h];
      pos = (x1 & z1 & z2 & ~x2) | (x1 & ~z1 & z2 & x2) | (~x1 & z1 & x2 & ~z2);
      neg = (x1 & z1 & x2 & ~z2) | (x1 & ~z1 & z2 & ~x2) | (~x1 & z1 & x2 & z2);
      e   = 2 * int'(r[h]) + 2 * int'(r[i]) + $countones(pos) - $countones(neg);
      e   = ((e % 4) + 4) % 4;
      r[h] = (e == 2);
      x[h] = x2 ^ x1;
      z[h] = z2 ^ z1;
    endfunction

    // GATES
    function void h(int a);
      bit xa, za;
      for (int i = 0; i < 2 * NQ; i++) begin
        xa = x[i][a];
        za = z[i][a];
        r[i] ^= xa & za;
        x[i][a] = za;
        z[i][a] = xa;
      end
    endfunction

    function void s(int a);
      for (int i = 0; i < 2 * NQ; i++) begin
        r[i] ^= x[i][a] & z[i][a];
        z[i][a] ^= x[i][a];
      end
    endfunction

    function void cnot(int a, int b);
      for (int i = 0; i < 2 * NQ; i++) begin
        r[i] ^= x[i][a] & z[i][b] & (x[i][b] ^ z[i][a] ^ 1'b1);
        x[i][b] ^= x[i][a];
        z[i][a] ^= z[i][b];
      end
    endfunction

    function void pauli(int a, bit px, bit pz);
      for (int i = 0; i < 2 * NQ; i++) r[i] ^= (px & z[i][a]) ^ (pz & x[i][a]);
    endfunction

    function void pauli_mask(mask_t px, mask_t pz);
      for (int i = 0; i < 2 * NQ; i++)
        r[i] ^= ($countones(px & z[i]) + $countones(pz & x[i])) % 2;
    endfunction

    function void sdg(int a);
      s(a);
      s(a);
      s(a);
    endfunction

    function void sx(int a);
      h(a);
      s(a);
      h(a);
    endfunction

    function void sxdg(int a);
      h(a);
      sdg(a);
      h(a);
    endfunction

    function void cz(int a, int b);
      h(b);
      cnot(a, b);
      h(b);
    endfunction

    function void swap(int a, int b);
      cnot(a, b);
      cnot(b, a);
      cnot(a, b);
    endfunction

    // MEASUREMENT OF A PAULI PRODUCT
    // A random outcome takes forced_value when forced is set, else a coin. random tells which.
    function bit measure(mask_t px, mask_t pz, bit forced, bit forced_value, output bit random);
      int p;
      bit outcome;
      p = -1;
      for (int i = NQ; i < 2 * NQ; i++) begin
        if ((($countones(x[i] & pz) + $countones(z[i] & px)) % 2) == 1) begin
          p = i;
          break;
        end
      end
      if (p >= 0) begin
        random  = 1;
        outcome = forced ? forced_value : 1'($urandom_range(0, 1));
        for (int i = 0; i < 2 * NQ; i++) begin
          if (i != p && (($countones(x[i] & pz) + $countones(z[i] & px)) % 2) == 1) rowsum(i, p);
        end
        x[p-NQ] = x[p];
        z[p-NQ] = z[p];
        r[p-NQ] = r[p];
        x[p] = px;
        z[p] = pz;
        r[p] = outcome;
        return outcome;
      end
      random = 0;
      x[2*NQ] = '0;
      z[2*NQ] = '0;
      r[2*NQ] = 0;
      for (int i = 0; i < NQ; i++) begin
        if ((($countones(x[i] & pz) + $countones(z[i] & px)) % 2) == 1) rowsum(2 * NQ, i + NQ);
      end
      if (x[2*NQ] != px || z[2*NQ] != pz) $error("tableau: deterministic product is not the Pauli");
      return r[2*NQ];
    endfunction

    function bit measure_z(int a, bit forced, bit forced_value, output bit random);
      mask_t m;
      m = '0;
      m[a] = 1;
      return measure('0, m, forced, forced_value, random);
    endfunction

    function bit measure_x(int a, bit forced, bit forced_value, output bit random);
      mask_t m;
      m = '0;
      m[a] = 1;
      return measure(m, '0, forced, forced_value, random);
    endfunction

    // A reset measures Z and flips a 1; the measurement may be forced like any other.
    function bit reset_qubit(int a, bit forced = 0, bit forced_value = 0);
      bit random, outcome;
      outcome = measure_z(a, forced, forced_value, random);
      if (outcome) pauli(a, 1, 0);
      return outcome;
    endfunction

    // One op of the op format; rotations are left out, because both simulators skip them.
    function bit apply_op(logic [OP_W-1:0] op, bit forced, bit forced_value, output bit random);
      int a, b;
      logic [OP_CODE_W-1:0] code;
      code   = op[OP_CODE_LSB+:OP_CODE_W];
      a      = int'(op[OP_QA_LSB+:QUBIT_W]);
      b      = int'(op[OP_QB_LSB+:QUBIT_W]);
      random = 0;
      case (code)
        OPC_X: pauli(a, 1, 0);
        OPC_Y: pauli(a, 1, 1);
        OPC_Z: pauli(a, 0, 1);
        OPC_H: h(a);
        OPC_S: s(a);
        OPC_SDG: sdg(a);
        OPC_SX: sx(a);
        OPC_SXDG: sxdg(a);
        OPC_CNOT: cnot(a, b);
        OPC_CZ: cz(a, b);
        OPC_SWAP: swap(a, b);
        OPC_MZ: return measure_z(a, forced, forced_value, random);
        OPC_MX: return measure_x(a, forced, forced_value, random);
        OPC_RESET: return reset_qubit(a, forced, forced_value);
        default: ;
      endcase
      return 0;
    endfunction
  endclass

  // PAULI FRAME
  // Own implementation of the frame rules of the specification, for the plant's coupling of
  // random outcomes and for the frame read back.
  class qec_frame;
    mask_t fx;
    mask_t fz;

    function new();
      fx = '0;
      fz = '0;
    endfunction

    function void apply_op(logic [OP_W-1:0] op);
      int a, b;
      bit t;
      logic [OP_CODE_W-1:0] code;
      code = op[OP_CODE_LSB+:OP_CODE_W];
      a    = int'(op[OP_QA_LSB+:QUBIT_W]);
      b    = int'(op[OP_QB_LSB+:QUBIT_W]);
      case (code)
        OPC_X: fx[a] ^= 1;
        OPC_Y: begin
          fx[a] ^= 1;
          fz[a] ^= 1;
        end
        OPC_Z: fz[a] ^= 1;
        OPC_H: begin
          t = fx[a];
          fx[a] = fz[a];
          fz[a] = t;
        end
        OPC_S, OPC_SDG: fz[a] ^= fx[a];
        OPC_SX, OPC_SXDG: fx[a] ^= fz[a];
        OPC_CNOT: begin
          fx[b] ^= fx[a];
          fz[a] ^= fz[b];
        end
        OPC_CZ: begin
          t = fz[a] ^ fx[b];
          fz[b] ^= fx[a];
          fz[a] = t;
        end
        OPC_SWAP: begin
          t = fx[a];
          fx[a] = fx[b];
          fx[b] = t;
          t = fz[a];
          fz[a] = fz[b];
          fz[b] = t;
        end
        OPC_T, OPC_TDG, OPC_PHASE: fx[a] = 0;
        OPC_RESET: begin
          fx[a] = 0;
          fz[a] = 0;
        end
        default: ;
      endcase
    endfunction
  endclass

  function automatic bit op_is_bad(logic [OP_W-1:0] op);
      opclass_e cls;
      cls = qec_op_class(op[OP_CODE_LSB+:OP_CODE_W]);
      if (cls == OPCLASS_BAD) return 1;
      return cls == OPCLASS_CLIFFORD2 && op[OP_QA_LSB+:QUBIT_W] == op[OP_QB_LSB+:QUBIT_W];
  endfunction

  function automatic logic [OP_W-1:0] make_op(logic [OP_CODE_W-1:0] code, int a, int b = 0,
                                               logic [ROUND_W-1:0] stamp = 0, int param = 0);
    op_t op;
    op = '0;
    op.stamp = stamp;
    op.code = code;
    op.qubit_a = QUBIT_W'(a);
    op.qubit_b = QUBIT_W'(b);
    op.param = OP_PARAM_W'(param);
    return op;
  endfunction

  function automatic string op_text(logic [OP_W-1:0] op);
    return $sformatf("op %02h a %0d b %0d stamp %0d (%016h)", op[OP_CODE_LSB+:OP_CODE_W],
                     op[OP_QA_LSB+:QUBIT_W], op[OP_QB_LSB+:QUBIT_W], op[31:0], op);
  endfunction

  `include "jrb_qec_tb_plant.svh"

endpackage
