// Two-qubit tableau types and the Pauli image arithmetic shared by the algebra stages.
package jrb_cliff2_pkg;

  // SIZES
  localparam int unsigned NGEN = 4;  // generators X1, Z1, X2, Z2
  localparam int unsigned PAULI_W = 4;  // {z2, x2, z1, x1}
  localparam int unsigned NPAULI = 16;
  localparam int unsigned RANK_W = 10;  // symplectic rank s

  // LATENCIES
  localparam int unsigned TO_TAB_LATENCY = 4;
  localparam int unsigned TO_IDX_LATENCY = 2;
  localparam int unsigned MUL_LATENCY = 1;
  localparam int unsigned INV_LATENCY = 1;

  typedef logic [PAULI_W-1:0] pauli_t;

  // Packed like the reference model: columns in [15:0] with c1 lowest, signs in [19:16].
  typedef struct packed {
    logic [NGEN-1:0]   sign;
    pauli_t [NGEN-1:0] col;
  } tab_t;

  typedef struct packed {
    logic   sign;
    pauli_t vec;
  } image_t;

  typedef image_t [NPAULI-1:0] conj_t;  // image of every P(v) under one Clifford

  localparam tab_t TAB_IDENTITY = '{sign: '0, col: {4'b1000, 4'b0100, 4'b0010, 4'b0001}};

  // SYMPLECTIC PRODUCT
  function automatic logic symp(pauli_t u, pauli_t v);
    return (u[0] & v[1]) ^ (u[1] & v[0]) ^ (u[2] & v[3]) ^ (u[3] & v[2]);
  endfunction

  // One qubit of P(a) P(b) = i^g P(a + b) as a power of i modulo 4, each operand {z, x}.
  function automatic logic [1:0] qubit_phase(logic [1:0] a, logic [1:0] b);
    unique case (a)
      2'b00:   return 2'd0;
      2'b01:   return b[1] ? (b[0] ? 2'd1 : 2'd3) : 2'd0;
      2'b10:   return b[0] ? (b[1] ? 2'd3 : 2'd1) : 2'd0;
      default: return 2'(b[1]) - 2'(b[0]);
    endcase
  endfunction

  function automatic logic [1:0] pauli_phase(pauli_t a, pauli_t b);
    return qubit_phase(a[1:0], b[1:0]) + qubit_phase(a[3:2], b[3:2]);
  endfunction

  // IMAGE OF ONE PAULI
  // The generator images are multiplied in the order X1, Z1, X2, Z2, starting from the
  // i^(x1 z1 + x2 z2) of the Hermitian P(v). The power of i always ends even, so its upper
  // bit is the sign.
  function automatic image_t image(tab_t a, pauli_t v);
    pauli_t       acc;
    logic   [1:0] power;
    acc   = '0;
    power = 2'(v[0] & v[1]) + 2'(v[2] & v[3]);
    for (int k = 0; k < NGEN; k++) begin
      if (v[k]) begin
        power = power + pauli_phase(acc, a.col[k]);
        acc   = acc ^ a.col[k];
      end
    end
    return '{sign: power[1] ^ (^(a.sign & v)), vec: acc};
  endfunction

  function automatic conj_t conj_table(tab_t a);
    conj_t images;
    for (int v = 0; v < NPAULI; v++) images[v] = image(a, PAULI_W'(v));
    return images;
  endfunction

  // COMPOSITION, B applied first
  function automatic tab_t compose(tab_t a, tab_t b);
    tab_t   c;
    image_t e;
    for (int j = 0; j < NGEN; j++) begin
      e = image(a, b.col[j]);
      c.col[j] = e.vec;
      c.sign[j] = e.sign ^ b.sign[j];
    end
    return c;
  endfunction

  // Composition with A given by its image table: a lookup per column.
  function automatic tab_t compose_table(conj_t a, tab_t b);
    tab_t c;
    for (int j = 0; j < NGEN; j++) begin
      c.col[j]  = a[b.col[j]].vec;
      c.sign[j] = a[b.col[j]].sign ^ b.sign[j];
    end
    return c;
  endfunction

endpackage
