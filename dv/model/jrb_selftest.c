#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "jrb_model_int.h"

static const double PI = 3.14159265358979323846;

static int failures;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) {                                        \
      if (failures < 20) {                                \
        printf("model check failed: " __VA_ARGS__);       \
        printf("\n");                                     \
      }                                                   \
      failures++;                                         \
    }                                                     \
  } while (0)

/* small generator for test stimulus, independent of the model's lanes */
static uint64_t stim_state = 0x9e3779b97f4a7c15ull;

static uint32_t stim(void)
{
  stim_state ^= stim_state << 13;
  stim_state ^= stim_state >> 7;
  stim_state ^= stim_state << 17;
  return (uint32_t)(stim_state >> 16);
}

/* COMPLEX MATRICES */

typedef struct {
  double re;
  double im;
} cplx;

typedef struct {
  cplx m[4][4];
} mat4;

static cplx cx(double re, double im)
{
  cplx c = {re, im};
  return c;
}

static cplx cx_mul(cplx a, cplx b)
{
  return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static cplx cx_add(cplx a, cplx b)
{
  return cx(a.re + b.re, a.im + b.im);
}

static mat4 mat_zero(void)
{
  mat4 r;
  memset(&r, 0, sizeof r);
  return r;
}

static mat4 mat_identity(void)
{
  mat4 r = mat_zero();
  for (int i = 0; i < 4; i++)
    r.m[i][i].re = 1;
  return r;
}

static mat4 mat_mul(const mat4 *a, const mat4 *b)
{
  mat4 r = mat_zero();
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++)
      for (int k = 0; k < 4; k++)
        r.m[i][j] = cx_add(r.m[i][j], cx_mul(a->m[i][k], b->m[k][j]));
  return r;
}

static mat4 mat_dagger(const mat4 *a)
{
  mat4 r;
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++)
      r.m[i][j] = cx(a->m[j][i].re, -a->m[j][i].im);
  return r;
}

/* qubit 1 is the high factor of the Kronecker product */
static mat4 kron(const cplx *a, const cplx *b)
{
  mat4 r;
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++)
      r.m[i][j] = cx_mul(a[2 * (i >> 1) + (j >> 1)], b[2 * (i & 1) + (j & 1)]);
  return r;
}

/* 2x2 matrices are row-major arrays of four */
static void pauli_1q(int x, int z, cplx *p)
{
  p[0] = p[1] = p[2] = p[3] = cx(0, 0);
  if (!x && !z) {
    p[0] = p[3] = cx(1, 0);
  } else if (x && !z) {
    p[1] = p[2] = cx(1, 0);
  } else if (!x && z) {
    p[0] = cx(1, 0);
    p[3] = cx(-1, 0);
  } else {
    p[1] = cx(0, -1);
    p[2] = cx(0, 1);
  }
}

static mat4 pauli_2q(int v)
{
  cplx a[4], b[4];
  pauli_1q(v & 1, (v >> 1) & 1, a);
  pauli_1q((v >> 2) & 1, (v >> 3) & 1, b);
  return kron(a, b);
}

static void gate_1q(int op, int vz, cplx *g)
{
  const double c = cos(PI / 4), s = sin(PI / 4);
  g[1] = g[2] = cx(0, 0);
  switch (op) {
  case OP_X90:
    g[0] = g[3] = cx(c, 0);
    g[1] = g[2] = cx(0, -s);
    break;
  case OP_Y90:
    g[0] = g[3] = cx(c, 0);
    g[1] = cx(-s, 0);
    g[2] = cx(s, 0);
    break;
  case OP_X180:
    g[0] = g[3] = cx(0, 0);
    g[1] = g[2] = cx(0, -1);
    break;
  default: /* Rz(vz pi / 2) */
    g[0] = cx(cos(vz * PI / 4), -sin(vz * PI / 4));
    g[3] = cx(cos(vz * PI / 4), sin(vz * PI / 4));
    break;
  }
}

static mat4 gate_on(int op, int vz, int qubit)
{
  cplx g[4], id[4] = {{1, 0}, {0, 0}, {0, 0}, {1, 0}};
  if (op == OP_CZ) {
    mat4 r = mat_identity();
    r.m[3][3].re = -1;
    return r;
  }
  gate_1q(op, vz, g);
  return qubit ? kron(id, g) : kron(g, id);
}

/* tableau of a unitary by conjugating the generators; 0 if an image is not a signed Pauli */
static int tab_of(const mat4 *u, tab_t *t)
{
  mat4 ud = mat_dagger(u);
  t->sign = 0;
  for (int j = 0; j < 4; j++) {
    mat4 g = pauli_2q(1 << j);
    mat4 tmp = mat_mul(u, &g);
    mat4 image = mat_mul(&tmp, &ud);
    int found = 0;
    for (int v = 0; v < 16; v++) {
      mat4 p = pauli_2q(v);
      cplx tr = cx(0, 0);
      for (int a = 0; a < 4; a++)
        for (int b = 0; b < 4; b++)
          tr = cx_add(tr, cx_mul(p.m[a][b], image.m[b][a]));
      tr = cx(tr.re / 4, tr.im / 4);
      if (fabs(fabs(tr.re) - 1) < 1e-9 && fabs(tr.im) < 1e-9) {
        t->col[j] = (uint8_t)v;
        if (tr.re < 0)
          t->sign |= (uint8_t)(1 << j);
        found++;
      }
    }
    if (found != 1)
      return 0;
  }
  return 1;
}

static int tab_of_gate(int op, int vz, int qubit, tab_t *t)
{
  mat4 u = gate_on(op, vz, qubit);
  return tab_of(&u, t);
}

/* apply (vz, op) on one qubit after the product so far */
static void apply(tab_t *acc, int op, int vz, int qubit)
{
  tab_t z = tab_rz(vz, qubit);
  *acc = tab_compose(&z, acc);
  if (op != OP_NOP && op != OP_MEAS) {
    tab_t g = tab_native(op, qubit);
    *acc = tab_compose(&g, acc);
  }
}

/* NATIVE GATES */

static void check_natives(void)
{
  int ops[3] = {OP_X90, OP_Y90, OP_X180};
  tab_t t;

  for (int q = 0; q < 2; q++) {
    for (int i = 0; i < 3; i++) {
      tab_t model = tab_native(ops[i], q);
      CHECK(tab_of_gate(ops[i], 0, q, &t) && tab_equal(&t, &model), "native op %d on qubit %d", ops[i], q);
    }
    for (int v = 0; v < 4; v++) {
      tab_t model = tab_rz(v, q);
      CHECK(tab_of_gate(OP_NOP, v, q, &t) && tab_equal(&t, &model), "Rz(%d) on qubit %d", v, q);
    }
  }
  tab_t cz = tab_native(OP_CZ, 0);
  CHECK(tab_of_gate(OP_CZ, 0, 0, &t) && tab_equal(&t, &cz), "CZ tableau");
}

/* SINGLE-QUBIT CLIFFORDS */

static mat4 c1_unitary(int idx)
{
  mat4 u = gate_on(OP_NOP, idx & 3, 0);
  mat4 x = gate_on(OP_X90, 0, 0), y = gate_on(OP_Y90, 0, 0);
  int reps = 0;
  const mat4 *g = &x;
  switch (idx >> 2) {
  case 1: reps = 2; break;
  case 2: reps = 1; g = &y; break;
  case 3: reps = 3; g = &y; break;
  case 4: reps = 1; break;
  case 5: reps = 3; break;
  default: break;
  }
  for (int i = 0; i < reps; i++)
    u = mat_mul(g, &u);
  return u;
}

static void check_c1(void)
{
  static const int z_image[6][2] = {{2, 0}, {2, 1}, {1, 0}, {1, 1}, {3, 1}, {3, 0}};
  int seen[64] = {0};

  for (int a = 0; a < 24; a++) {
    tab_t ta = tab_c1(a, 0), tu;
    mat4 u = c1_unitary(a);
    CHECK(tab_of(&u, &tu) && tab_equal(&tu, &ta), "C(%d) tableau against its unitary", a);
    int packed = jrb_c1_to_tab(a);
    CHECK(!seen[packed], "C(%d) repeats a tableau", a);
    seen[packed] = 1;
    if ((a & 3) == 0)
      CHECK(ta.col[1] == z_image[a >> 2][0] && (ta.sign >> 1 & 1) == z_image[a >> 2][1], "image of Z of B(%d)", a >> 2);

    /* product and inverse entries */
    for (int b = 0; b < 24; b++) {
      tab_t tb = tab_c1(b, 0), tm = tab_c1(jrb_c1_mul(a, b), 0);
      tab_t p = tab_compose(&ta, &tb);
      CHECK(tab_equal(&p, &tm), "mul(%d, %d)", a, b);
    }
    tab_t ti = tab_c1(jrb_c1_inv(a), 0), id = tab_identity();
    tab_t left = tab_compose(&ti, &ta), right = tab_compose(&ta, &ti);
    CHECK(tab_equal(&left, &id) && tab_equal(&right, &id), "inv(%d)", a);

    /* decomposition played from pending 0 */
    nat_t ops[4];
    int pending = 0;
    int n = c1_expand(a, &pending, ops);
    tab_t acc = tab_identity();
    for (int i = 0; i < n; i++)
      apply(&acc, ops[i].op, ops[i].vz, 0);
    apply(&acc, OP_NOP, pending, 0);
    CHECK(tab_equal(&acc, &ta), "decomposition of C(%d)", a);
    CHECK((a < 4) == (n == 0), "zero-pulse Cliffords are 0 to 3 (C(%d))", a);

    /* a pending vz in front is absorbed */
    for (int p0 = 1; p0 < 4; p0++) {
      pending = p0;
      n = c1_expand(a, &pending, ops);
      acc = tab_identity();
      for (int i = 0; i < n; i++)
        apply(&acc, ops[i].op, ops[i].vz, 0);
      apply(&acc, OP_NOP, pending, 0);
      tab_t want = tab_rz(p0, 0);
      want = tab_compose(&ta, &want);
      CHECK(tab_equal(&acc, &want), "decomposition of C(%d) after pending %d", a, p0);
    }
  }
  CHECK(jrb_c1_to_tab(0) == (1 | 2 << 3), "index 0 is the identity");
  CHECK(jrb_c1_mul(24, 0) == -1 && jrb_c1_inv(-1) == -1, "range checks");
}

/* TWO-QUBIT CLIFFORDS */

/* unitary of the native ops that play index idx */
static mat4 c2_unitary(int idx)
{
  nat_t l1[16], l2[16];
  int n1, n2, pending[2] = {0, 0};
  int i1 = 0, i2 = 0;
  mat4 u = mat_identity();

  c2_expand(idx, pending, l1, &n1, l2, &n2);
  for (;;) {
    while (i1 < n1 && l1[i1].op != OP_CZ) {
      mat4 z = gate_on(OP_NOP, l1[i1].vz, 0), g = gate_on(l1[i1].op, 0, 0);
      u = mat_mul(&z, &u);
      u = mat_mul(&g, &u);
      i1++;
    }
    while (i2 < n2 && l2[i2].op != OP_CZ) {
      mat4 z = gate_on(OP_NOP, l2[i2].vz, 1), g = gate_on(l2[i2].op, 0, 1);
      u = mat_mul(&z, &u);
      u = mat_mul(&g, &u);
      i2++;
    }
    if (i1 == n1 && i2 == n2)
      break;
    mat4 cz = gate_on(OP_CZ, 0, 0);
    u = mat_mul(&cz, &u);
    i1++;
    i2++;
  }
  mat4 z1 = gate_on(OP_NOP, pending[0], 0), z2 = gate_on(OP_NOP, pending[1], 1);
  u = mat_mul(&z1, &u);
  return mat_mul(&z2, &u);
}

/* tableau of the native ops, composed as tableaux */
static int c2_played(int idx, tab_t *out)
{
  nat_t l1[16], l2[16];
  int n1, n2, pending[2] = {0, 0};
  int i1 = 0, i2 = 0, ok = 1;
  tab_t acc = tab_identity();

  c2_expand(idx, pending, l1, &n1, l2, &n2);
  for (;;) {
    while (i1 < n1 && l1[i1].op != OP_CZ) {
      apply(&acc, l1[i1].op, l1[i1].vz, 0);
      i1++;
    }
    while (i2 < n2 && l2[i2].op != OP_CZ) {
      apply(&acc, l2[i2].op, l2[i2].vz, 1);
      i2++;
    }
    if (i1 == n1 && i2 == n2)
      break;
    if (i1 == n1 || i2 == n2 || l1[i1].vz || l2[i2].vz)
      ok = 0;
    tab_t cz = tab_native(OP_CZ, 0);
    acc = tab_compose(&cz, &acc);
    i1++;
    i2++;
  }
  apply(&acc, OP_NOP, pending[0], 0);
  apply(&acc, OP_NOP, pending[1], 1);
  *out = acc;
  return ok && (n1 <= 9) && (n2 <= 9);
}

static void check_c2_index(void)
{
  int seen_s[720] = {0};
  int symplectic = 0;

  for (int m = 0; m < 65536; m++) {
    tab_t t;
    for (int j = 0; j < 4; j++)
      t.col[j] = (uint8_t)((m >> (4 * j)) & 15);
    t.sign = 0;
    if (!tab_symplectic(&t)) {
      CHECK(tab_c2_index(&t) == -1, "non-symplectic matrix %04x gets an index", m);
      continue;
    }
    symplectic++;
    int idx = tab_c2_index(&t);
    CHECK(idx >= 0 && idx < 11520 && (idx & 15) == 0, "index of matrix %04x", m);
    if (idx >= 0 && idx < 11520) {
      CHECK(!seen_s[idx >> 4], "matrix %04x repeats s %d", m, idx >> 4);
      seen_s[idx >> 4] = 1;
    }
  }
  CHECK(symplectic == 720, "symplectic matrices %d, not 720", symplectic);

  for (int i = 0; i < 11520; i++) {
    int tab = jrb_c2_to_tab(i);
    CHECK(jrb_c2_from_tab(tab) == i, "index round trip at %d", i);
  }
  CHECK(jrb_c2_to_tab(0) == (1 | 2 << 4 | 4 << 8 | 8 << 12), "index 0 is the identity");
  CHECK(jrb_c2_to_tab(11520) == -1 && jrb_c2_from_tab(0) == -1, "range checks");
}

static void check_c2_algebra(int samples)
{
  for (int a = 0; a < 11520; a++) {
    int b = jrb_c2_inv(a);
    CHECK(jrb_c2_mul(b, a) == 0 && jrb_c2_mul(a, b) == 0, "inverse of %d", a);
  }
  for (int i = 0; i < samples; i++) {
    int a = (int)(stim() % 11520), b = (int)(stim() % 11520), c = (int)(stim() % 11520);
    CHECK(jrb_c2_mul(jrb_c2_mul(a, b), c) == jrb_c2_mul(a, jrb_c2_mul(b, c)), "associativity %d %d %d", a, b, c);
    CHECK(jrb_c2_mul(a, 0) == a && jrb_c2_mul(0, a) == a, "identity with %d", a);

    /* product against unitaries */
    mat4 ua = c2_unitary(a), ub = c2_unitary(b);
    mat4 uab = mat_mul(&ua, &ub);
    tab_t t;
    CHECK(tab_of(&uab, &t) && tab_c2_index(&t) == jrb_c2_mul(a, b), "mul(%d, %d) against unitaries", a, b);
  }
}

static int tuple_matrix_s(int n, int a1, int b1, int a2, int b2)
{
  tab_t cz = tab_native(OP_CZ, 0), y1 = tab_native(OP_Y90, 0), y2 = tab_native(OP_Y90, 1);
  tab_t e = tab_pair(a1, b1);
  for (int i = 0; i < n; i++) {
    if (i > 0) {
      e = tab_compose(&y1, &e);
      e = tab_compose(&y2, &e);
    }
    e = tab_compose(&cz, &e);
  }
  tab_t outer = tab_pair(a2, b2);
  e = tab_compose(&outer, &e);
  return tab_c2_index(&e) >> 4;
}

static void check_emission(int order_samples)
{
  int per_class[4] = {0, 0, 0, 0};

  for (int s = 0; s < 720; s++) {
    int entry = jrb_c2_emit(s);
    int n = entry & 3;
    int a1 = (entry >> 2) & 31, b1 = (entry >> 7) & 31, a2 = (entry >> 12) & 31, b2 = (entry >> 17) & 31;
    CHECK(entry >= 0 && a1 < 24 && b1 < 24 && a2 < 24 && b2 < 24, "emission entry %d fields", s);
    if (entry < 0 || a1 >= 24 || b1 >= 24 || a2 >= 24 || b2 >= 24)
      continue;
    CHECK(tuple_matrix_s(n, a1, b1, a2, b2) == s, "emission entry %d matrix", s);
    per_class[n]++;

    for (int r = 0; r < 16; r++) {
      int idx = 16 * s + r;
      tab_t played, want = tab_c2(idx);
      CHECK(c2_played(idx, &played) && tab_equal(&played, &want), "played ops of index %d", idx);
      mat4 u = c2_unitary(idx);
      tab_t tu;
      CHECK(tab_of(&u, &tu) && tab_equal(&tu, &want), "unitary of index %d", idx);
    }
  }
  CHECK(per_class[0] == 36 && per_class[1] == 324 && per_class[2] == 324 && per_class[3] == 36,
        "class sizes %d %d %d %d", per_class[0], per_class[1], per_class[2], per_class[3]);

  /* no tuple earlier in the search order reaches the same matrix */
  for (int i = 0; i < order_samples; i++) {
    int s = (int)(stim() % 720);
    int entry = jrb_c2_emit(s);
    if (entry < 0)
      continue;
    int key = ((entry & 3) << 20) | (((entry >> 2) & 31) * 13824 + ((entry >> 7) & 31) * 576 +
                                     ((entry >> 12) & 31) * 24 + ((entry >> 17) & 31));
    int earlier = 0;
    for (int n = 0; n <= (entry & 3); n++)
      for (int t = 0; t < 331776; t++) {
        if (((n << 20) | t) >= key)
          break;
        if (tuple_matrix_s(n, t / 13824, (t / 576) % 24, (t / 24) % 24, t % 24) == s)
          earlier++;
      }
    CHECK(earlier == 0, "emission entry %d is not the first tuple", s);
  }
}

/* RANDOM NUMBERS */

static uint32_t ref_rotl(uint32_t x, int k)
{
  return (x << k) | (x >> (32 - k));
}

static void ref_quarter(uint32_t *a, uint32_t *b, uint32_t *c, uint32_t *d)
{
  *a += *b; *d = ref_rotl(*d ^ *a, 16);
  *c += *d; *b = ref_rotl(*b ^ *c, 12);
  *a += *b; *d = ref_rotl(*d ^ *a, 8);
  *c += *d; *b = ref_rotl(*b ^ *c, 7);
}

static void check_prng(void)
{
  /* quarter round vector of RFC 7539, section 2.1.1 */
  uint32_t a = 0x11111111, b = 0x01020304, c = 0x9b8d6f43, d = 0x01234567;
  ref_quarter(&a, &b, &c, &d);
  CHECK(a == 0xea2a92f4 && b == 0xcb1cf8ce && c == 0x4581472e && d == 0x5881c4bb, "ChaCha quarter round");

  for (int i = 0; i < 64; i++) {
    uint32_t lo = stim(), hi = stim();
    int g = i & 7, l = (i >> 3) & 15, q = (int)(stim() & 255);
    unsigned int s[4];
    jrb_block_state(lo, hi, g, l, q, &s[0], &s[1], &s[2], &s[3]);
    a = lo; b = hi; c = 0x61707865u ^ (uint32_t)(g << 12 | l << 8 | q); d = 0x3320646eu;
    for (int r = 0; r < 8; r++)
      ref_quarter(&a, &b, &c, &d);
    CHECK(s[0] == a && s[1] == b && s[2] == c && s[3] == d, "block state %d", i);
  }

  /* first outputs of xoshiro128** from state 1, 2, 3, 4 */
  unsigned int x[4] = {1, 2, 3, 4};
  static const uint32_t want[4] = {11520, 0, 5927040, 70819200};
  for (int i = 0; i < 4; i++)
    CHECK(jrb_xoshiro_next(&x[0], &x[1], &x[2], &x[3]) == want[i], "xoshiro128** output %d", i);

  /* rejection at the boundary: find words holding 23 and 24, or 11519 and 11520 */
  for (int mode2q = 0; mode2q < 2; mode2q++) {
    int hits = 0;
    for (int tries = 0; tries < 2000000 && hits < 4; tries++) {
      unsigned int s[4] = {stim(), stim(), stim(), stim()}, w[4];
      memcpy(w, s, sizeof w);
      uint32_t word = jrb_xoshiro_next(&w[0], &w[1], &w[2], &w[3]);
      int cand[4], count = mode2q ? 2 : 4, bound = mode2q ? 11520 : 24, edge = 0;
      for (int k = 0; k < count; k++) {
        cand[k] = mode2q ? (int)((word >> (14 * k)) & 0x3fff) : (int)((word >> (5 * k)) & 31);
        edge |= cand[k] == bound || cand[k] == bound - 1;
      }
      if (!edge)
        continue;
      hits++;

      /* expected stream: accepted candidates of this word, then of the next */
      void *lane = jrb_lane_new(mode2q, s[0], s[1], s[2], s[3]);
      int expect[8], ne = 0;
      for (int k = 0; k < count; k++)
        if (cand[k] < bound)
          expect[ne++] = cand[k];
      for (int k = 0; k < ne; k++)
        CHECK(jrb_lane_next(lane) == expect[k], "rejection boundary, mode %d", mode2q);
      CHECK(jrb_lane_words(lane) == 1 || ne == 0, "lane drew past its first word");
      jrb_lane_free(lane);
    }
    CHECK(hits == 4, "no boundary words found in mode %d", mode2q);
  }
}

/* sequence, interleaved gates and recovery compose to the identity */
static void check_recovery(int blocks)
{
  for (int i = 0; i < blocks; i++) {
    int mode2q = i & 1, ilv = (i >> 1) & 1;
    int ilv_idx = mode2q ? (int)(stim() % 11520) : (int)(stim() % 24);
    int length = (i % 7 == 0) ? 1 : 1 + (int)(stim() % 300);
    unsigned int lo = stim(), hi = stim(), s[4];
    int g = (int)(stim() % (mode2q ? 4 : 8)), l = (int)(stim() % 16), q = (int)(stim() % 256);
    int rec = jrb_recovery(mode2q, ilv, ilv_idx, length, lo, hi, g, l, q);

    jrb_block_state(lo, hi, g, l, q, &s[0], &s[1], &s[2], &s[3]);
    void *lane = jrb_lane_new(mode2q, s[0], s[1], s[2], s[3]);
    tab_t acc = tab_identity();
    for (int k = 0; k < length; k++) {
      int c = jrb_lane_next(lane);
      tab_t tc = mode2q ? tab_c2(c) : tab_c1(c, 0);
      acc = tab_compose(&tc, &acc);
      if (ilv) {
        tab_t tg = mode2q ? tab_c2(ilv_idx) : tab_c1(ilv_idx, 0);
        acc = tab_compose(&tg, &acc);
      }
    }
    jrb_lane_free(lane);
    tab_t tr = mode2q ? tab_c2(rec) : tab_c1(rec, 0), id = tab_identity();
    acc = tab_compose(&tr, &acc);
    CHECK(tab_equal(&acc, &id), "recovery of block %d (mode %d, interleave %d, length %d)", i, mode2q, ilv, length);
  }
}

/* READOUT */

static void check_demod(void)
{
  /* zero frequency: I and Q are the weighted sample sums */
  void *dm = jrb_dm_new(0, 0);
  double want_i = 0, want_q = 0;
  for (int n = 0; n < 50; n++) {
    int x[6], sum = 0;
    for (int k = 0; k < 6; k++) {
      x[k] = (int)(stim() % 4096) - 2048;
      sum += x[k];
    }
    int wi = (int)(stim() % 65536) - 32768, wq = (int)(stim() % 65536) - 32768;
    jrb_dm_beat(dm, 1, x[0], x[1], x[2], x[3], x[4], x[5], wi, wq);
    want_i += (double)wi * sum;
    want_q += (double)wq * sum;
  }
  CHECK(fabs(jrb_dm_i(dm) - want_i) < 1e-3 && fabs(jrb_dm_q(dm) - want_q) < 1e-3, "demodulation at zero frequency");
  jrb_dm_free(dm);

  /* full-scale tone at its own frequency, 1,000 beats */
  const double fs = jrb_dm_full_scale();
  CHECK(fs == 32768.0 * 3 * 2047 * 1000 * 32767 / 32768, "full scale");
  uint32_t ftw = 0x40000000u; /* quarter of the sample rate, so the tone is exact */
  dm = jrb_dm_new(ftw, 0);
  for (uint32_t n = 0; n < 1000; n++) {
    int x[6];
    for (int k = 0; k < 6; k++) {
      uint32_t ph = (6u * n + (uint32_t)k) * ftw;
      x[k] = (int)lround(2047.0 * cos(2 * PI * ph / 4294967296.0));
    }
    jrb_dm_beat(dm, 1, x[0], x[1], x[2], x[3], x[4], x[5], 32767, 0);
  }
  double mag = hypot(jrb_dm_i(dm), jrb_dm_q(dm));
  CHECK(fabs(mag - fs) < 1e-9 * fs, "full-scale magnitude %.1f against %.1f", mag, fs);
  CHECK(!jrb_dm_over(dm), "full scale reported as overflow");
  jrb_dm_free(dm);

  /* random beats with missing ones and a phase that wraps inside beats */
  for (int trial = 0; trial < 4; trial++) {
    uint32_t f = stim() | 1u, ph0 = 0xffffffffu - (stim() & 0xffff);
    long double ri = 0, rq = 0;
    dm = jrb_dm_new(f, ph0);
    for (uint32_t n = 0; n < 200; n++) {
      int valid = (stim() % 5) != 0;
      int x[6];
      for (int k = 0; k < 6; k++)
        x[k] = (int)(stim() % 4096) - 2048;
      int wi = (int)(stim() % 65536) - 32768, wq = (int)(stim() % 65536) - 32768;
      jrb_dm_beat(dm, valid, x[0] & 0xfff, x[1] & 0xfff, x[2] & 0xfff, x[3] & 0xfff, x[4] & 0xfff, x[5] & 0xfff,
                  wi & 0xffff, wq & 0xffff);
      if (!valid)
        continue;
      for (int k = 0; k < 6; k++) {
        uint64_t ph = ((uint64_t)ph0 + ((uint64_t)6 * n + (uint64_t)k) * (uint64_t)f) & 0xffffffffull;
        long double th = 2.0L * 3.14159265358979323846264338327950288L * (long double)ph / 4294967296.0L;
        ri += (long double)x[k] * ((long double)wi * cosl(th) + (long double)wq * sinl(th));
        rq += (long double)x[k] * ((long double)wq * cosl(th) - (long double)wi * sinl(th));
      }
    }
    CHECK(fabsl((long double)jrb_dm_i(dm) - ri) < 1e-3L && fabsl((long double)jrb_dm_q(dm) - rq) < 1e-3L,
          "demodulation trial %d", trial);
    jrb_dm_free(dm);
  }
}

static void check_disc(void)
{
  long long one = 1LL << 16;
  CHECK(jrb_disc(5 * one, 0, 1, 0, 0) == 1, "disc positive against 0");
  CHECK(jrb_disc(512 * one, 0, 1, 0, 1) == 1, "disc at the threshold");
  CHECK(jrb_disc(511 * one, 0, 1, 0, 1) == 0, "disc below the threshold");
  CHECK(jrb_disc(one - 1, 0, 1, 0, 0) == 1, "disc truncates toward minus infinity (0)");
  CHECK(jrb_disc(-1, 0, 1, 0, 0) == 0, "disc of -1 LSB is -1");
  CHECK(jrb_disc(0xffffffffffLL, 0, 1, 0, 0) == 0, "disc sign-extends 40 bits");
  CHECK(jrb_disc(0, -3 * one, 0, 0xffff, 3) == 0 && jrb_disc(0, -1536 * one, 0, 0xffff, 3) == 1,
        "disc with negative cQ");
  CHECK(jrb_disc(-(1LL << 39), -(1LL << 39), -32768, -32768, 0x40000000) == 1, "disc at the range corner");
  CHECK(jrb_disc(-(1LL << 39), -(1LL << 39), -32768, -32768, 0x7fffffff) == 0, "disc below the largest threshold");
}

/* JOBS AND SHOTS */

/* replays the beats of one shot: timing, pairing and the product of every group */
static void check_shot(void *job, int mode, int mask, const int *qmap, const int *dur)
{
  int pair = mode == 1 || mode == 3, assign = mode >= 2;
  int ngroups = pair ? 4 : 8, nq = pair ? 2 : 1;
  int beats = jrb_shot_beats(job);
  int t_meas = beats - 1;
  int free_at[8] = {0}, busy[8] = {0}, cz_beat[8] = {0};
  int qubit_group[8];
  tab_t acc[8];

  for (int q = 0; q < 8; q++)
    qubit_group[q] = -1;
  for (int g = 0; g < ngroups; g++)
    if ((mask >> g) & 1)
      for (int i = 0; i < nq; i++)
        qubit_group[qmap[nq * g + i]] = g;
  for (int g = 0; g < 8; g++)
    acc[g] = tab_identity();

  int group_end[8] = {0};
  for (int t = 0; t < beats; t++) {
    uint64_t beat = (uint64_t)jrb_shot_beat(job, t);
    CHECK(jrb_shot_tuser(job, t) == (t == 0) && jrb_shot_tlast(job, t) == (t == t_meas), "TUSER or TLAST at %d", t);
    for (int q = 0; q < 8; q++) {
      int s = (int)((beat >> (8 * q)) & 255);
      int op = s & 7, vz = (s >> 3) & 3, partner = s >> 5;
      int g = qubit_group[q];
      if (g < 0) {
        CHECK(s == 0, "slot of qubit %d not in the job at beat %d", q, t);
        continue;
      }
      int side = pair && qmap[2 * g + 1] == q;
      if (t == t_meas) {
        CHECK(op == OP_MEAS && partner == 0, "MEAS slot of qubit %d", q);
        if (!assign)
          apply(&acc[g], OP_NOP, vz, side);
        else
          CHECK(vz == 0, "assignment MEAS with vz");
        continue;
      }
      if (op == OP_NOP) {
        CHECK(s == 0, "NOP with fields at beat %d qubit %d", t, q);
        continue;
      }
      CHECK(op >= OP_X90 && op <= OP_CZ, "op code %d", op);
      int d = op == OP_CZ ? dur[2] : op == OP_X180 ? dur[1] : dur[0];
      if (op == OP_CZ) {
        int other = qmap[2 * g + !side];
        int os = (int)((beat >> (8 * other)) & 255);
        CHECK(pair && partner == other && (os & 7) == OP_CZ && (os >> 5) == q && vz == 0, "CZ pairing at beat %d", t);
        if (cz_beat[other] == t + 1) {
          cz_beat[q] = t + 1;
          continue;
        }
        int start = free_at[q] > free_at[other] ? free_at[q] : free_at[other];
        CHECK(t == start, "CZ on %d at %d, expected %d", q, t, start);
        tab_t cz = tab_native(OP_CZ, 0);
        acc[g] = tab_compose(&cz, &acc[g]);
        cz_beat[q] = t + 1;
        free_at[other] = t + d;
        busy[other] = 1;
      } else {
        CHECK(partner == 0 && t == free_at[q], "op on qubit %d at %d, expected %d", q, t, free_at[q]);
        if (!assign)
          apply(&acc[g], op, vz, side);
        else
          CHECK(op == OP_X180 && vz == 0, "assignment preparation op");
      }
      free_at[q] = t + d;
      busy[q] = 1;
      if (free_at[q] > group_end[g])
        group_end[g] = free_at[q];
    }
  }
  int last_end = 0;
  for (int g = 0; g < ngroups; g++)
    if (((mask >> g) & 1) && group_end[g] > last_end)
      last_end = group_end[g];
  CHECK(t_meas == last_end, "MEAS at %d, last group ends at %d", t_meas, last_end);

  for (int g = 0; g < ngroups; g++) {
    if (!((mask >> g) & 1))
      continue;
    if (!assign) {
      tab_t id = tab_identity();
      CHECK(tab_equal(&acc[g], &id), "shot product of group %d is not the identity", g);
    } else {
      int j = jrb_shot_len_idx(job);
      for (int i = 0; i < nq; i++)
        CHECK(busy[qmap[nq * g + i]] == ((j >> i) & 1), "assignment preparation of group %d", g);
    }
  }
}

static unsigned int pack_qmap(const int *qmap)
{
  unsigned int v = 0;
  for (int g = 0; g < 8; g++)
    v |= (unsigned int)qmap[g] << (3 * g);
  return v;
}

static void random_qmap(int *qmap)
{
  for (int i = 0; i < 8; i++)
    qmap[i] = i;
  for (int i = 7; i > 0; i--) {
    int j = (int)(stim() % (uint32_t)(i + 1));
    int t = qmap[i];
    qmap[i] = qmap[j];
    qmap[j] = t;
  }
}

static void check_jobs(int count)
{
  for (int n = 0; n < count; n++) {
    int mode = n & 3;
    int qmap[8], dur[3] = {4 + (int)(stim() % 20), 4 + (int)(stim() % 20), 4 + (int)(stim() % 40)};
    int pair = mode == 1 || mode == 3;
    int mask = (int)(stim() & (pair ? 15 : 255));
    if (!mask)
      mask = 1;
    random_qmap(qmap);
    int ilv = (int)(stim() & 1);
    int ilv_idx = pair ? (int)(stim() % 11520) : (int)(stim() % 24);
    if (n % 8 == 4)
      ilv_idx = 0;
    int nlen = 1 + (int)(stim() % 3), nseq = 1 + (int)(stim() % 2), shots = 1 + (int)(stim() % 3);
    void *job = jrb_job_new(mode, mask, pack_qmap(qmap), ilv, ilv_idx, 1, 7, nlen, nseq, shots, stim(), stim());
    for (int i = 0; i < nlen; i++)
      jrb_job_set_len(job, i, i == 0 ? 1 : 1 + (int)(stim() % 64));
    jrb_job_set_dur(job, dur[0], dur[1], dur[2]);
    CHECK(jrb_job_bad(job) == 0, "descriptor of job %d", n);

    long long shots_seen = 0;
    int nblk = mode == 2 ? 2 : mode == 3 ? 4 : nlen;
    while (jrb_job_next_shot(job)) {
      int shot = (int)(shots_seen % shots), blk = (int)(shots_seen / shots);
      int last_blk = shot == shots - 1, last_job = last_blk && blk == nblk * nseq - 1;
      CHECK(jrb_shot_num(job) == shot && jrb_shot_len_idx(job) == blk % nblk && jrb_shot_seq(job) == blk / nblk,
            "walk position of shot %lld", shots_seen);
      CHECK(jrb_shot_last_blk(job) == last_blk && jrb_shot_last_job(job) == last_job, "last flags of shot %lld",
            shots_seen);
      CHECK(jrb_job_shots_started(job) == shots_seen + 1, "shots started");
      check_shot(job, mode, mask, qmap, dur);
      shots_seen++;
      if (mode < 2)
        for (int g = 0; g < (pair ? 4 : 8); g++)
          if ((mask >> g) & 1) {
            int nc = jrb_shot_ncliff(job, g);
            CHECK(nc == jrb_shot_length(job) * (1 + ilv) + 1, "Clifford count of group %d", g);
            CHECK(jrb_shot_cliff(job, g, nc - 1) == jrb_shot_recovery(job, g), "last Clifford is the recovery");
          }
      jrb_shot_result(job, 0, 0);
    }
    CHECK(shots_seen == jrb_job_total_shots(job), "shots walked %lld of %lld", shots_seen, jrb_job_total_shots(job));
    jrb_job_free(job);
  }
}

/* records of a small job with known readouts, then an abort */
static void check_records(void)
{
  int qmap[8] = {3, 1, 2, 0, 4, 5, 6, 7};
  void *job = jrb_job_new(0, 0x05, pack_qmap(qmap), 0, 0, 0, 0x5a, 2, 2, 3, 1, 2);
  jrb_job_set_len(job, 0, 1);
  jrb_job_set_len(job, 1, 4096);
  int shot = 0, last;

  /* qubit 3 is group 0, qubit 2 is group 2; group 0 fails every third shot */
  while (jrb_job_next_shot(job)) {
    int states = (shot % 3 == 0) ? 1 << 3 : 0;
    int invalid = shot == 4;
    CHECK(jrb_shot_recovery(job, 0) == jrb_recovery(0, 0, 0, jrb_shot_length(job), 1, 2, 0, jrb_shot_len_idx(job),
                                                    jrb_shot_seq(job)),
          "shot-level recovery of shot %d", shot);
    jrb_shot_result(job, invalid, states | 1 << 5);
    shot++;
  }
  CHECK(shot == 12, "walk of 12 shots, saw %d", shot);
  CHECK(jrb_rec_pending(job) == 4 * 2 * 2 + 1, "record beats %d", jrb_rec_pending(job));

  /* second block (seq 0, len 1): shot 3 fails on group 0, shot 4 is invalid */
  uint64_t b[4];
  for (int i = 0; i < 4; i++)
    jrb_rec_pop(job, &last);
  for (int i = 0; i < 4; i++)
    b[i] = (uint64_t)jrb_rec_pop(job, &last);
  uint64_t want0 = 1ull << 60 | 0x5aull << 52 | 0ull << 49 | 0ull << 40 | 1ull << 36 | 4096ull << 16 | 2;
  uint64_t want1 = 1ull << 48 | 1ull << 32 | 1ull << 16;
  CHECK(b[0] == want0 && b[1] == want1, "block record of group 0: %016llx %016llx", (unsigned long long)b[0],
        (unsigned long long)b[1]);
  uint64_t want2 = 1ull << 60 | 0x5aull << 52 | 2ull << 49 | 1ull << 36 | 4096ull << 16 | 2;
  uint64_t want3 = 2ull << 48 | 0ull << 32 | 1ull << 16;
  CHECK(b[2] == want2 && b[3] == want3 && last == 1, "block record of group 2");
  while (jrb_rec_pending(job) > 1)
    jrb_rec_pop(job, &last);
  uint64_t end = (uint64_t)jrb_rec_pop(job, &last);
  CHECK(end == (3ull << 60 | 0x5aull << 52 | 12) && last == 1, "job-end record %016llx", (unsigned long long)end);
  jrb_job_free(job);

  /* abort after two shots of a three-shot block */
  job = jrb_job_new(0, 0x01, pack_qmap(qmap), 0, 0, 0, 9, 1, 4, 3, 5, 6);
  jrb_job_set_len(job, 0, 10);
  for (int i = 0; i < 2; i++) {
    CHECK(jrb_job_next_shot(job) == 1, "abort job shot %d", i);
    jrb_shot_result(job, 0, i ? 1 << 3 : 0);
  }
  jrb_job_abort(job);
  CHECK(jrb_job_next_shot(job) == 0, "shot after abort");
  CHECK(jrb_rec_pending(job) == 3, "aborted record beats %d", jrb_rec_pending(job));
  uint64_t a0 = (uint64_t)jrb_rec_pop(job, &last);
  uint64_t a1 = (uint64_t)jrb_rec_pop(job, &last);
  uint64_t a2 = (uint64_t)jrb_rec_pop(job, &last);
  CHECK(a0 == (1ull << 60 | 9ull << 52 | 1ull << 48 | 10ull << 16 | 2) && a1 == (1ull << 48 | 1ull << 32),
        "aborted block record");
  CHECK(a2 == (3ull << 60 | 9ull << 52 | 1ull << 48 | 2) && last == 1, "aborted job-end record");
  jrb_job_free(job);

  /* dropped job */
  CHECK((uint64_t)jrb_jobend_beat(3, 1, 0) == (3ull << 60 | 3ull << 52 | 1ull << 48), "dropped job-end record");

  /* pair assignment: every prepared state once, read back as prepared */
  int qm2[8] = {0, 1, 2, 3, 4, 5, 6, 7};
  job = jrb_job_new(3, 0x3, pack_qmap(qm2), 0, 0, 0, 1, 0, 2, 1, 0, 0);
  int count = 0;
  while (jrb_job_next_shot(job)) {
    int j = jrb_shot_len_idx(job);
    int states = (j & 1) | ((j >> 1) & 1) << 1 | (j & 1) << 2 | ((j >> 1) & 1) << 3;
    CHECK(jrb_shot_beats(job) == (j ? 9 : 1), "assignment shot beats %d", jrb_shot_beats(job));
    jrb_shot_result(job, count == 0, states);
    count++;
  }
  CHECK(count == 8 && jrb_rec_pending(job) == 2 * 7 + 1, "pair assignment beats %d", jrb_rec_pending(job));
  uint64_t h = (uint64_t)jrb_rec_pop(job, &last);
  CHECK(h == (2ull << 60 | 1ull << 52 | 1ull << 40), "assignment header %016llx", (unsigned long long)h);
  uint64_t counts[6];
  for (int i = 0; i < 6; i++)
    counts[i] = (uint64_t)jrb_rec_pop(job, &last);
  /* count[4j + j] is 2, except count[0] which lost its invalid shot */
  for (int j = 0; j < 4; j++) {
    int c = 5 * j, bit = 24 * c;
    uint64_t value = 0;
    for (int k = 0; k < 24; k++)
      value |= ((counts[(bit + k) / 64] >> ((bit + k) % 64)) & 1) << k;
    CHECK(value == (j ? 2u : 1u), "assignment count %d is %llu", c, (unsigned long long)value);
  }
  CHECK(last == 1, "assignment record TLAST");
  jrb_job_free(job);
}

int jrb_selftest(int level)
{
  failures = 0;
  check_natives();
  check_c1();
  check_c2_index();
  check_c2_algebra(level ? 20000 : 500);
  check_emission(level ? 6 : 1);
  check_prng();
  check_recovery(level ? 400 : 40);
  check_demod();
  check_disc();
  check_jobs(level ? 64 : 8);
  check_records();
  return failures;
}

int jrb_check_c1_tables(int a, int b, int mul, int inv, int dec)
{
  return !(jrb_c1_mul(a, b) == mul && jrb_c1_inv(a) == inv && jrb_c1_dec(a) == dec);
}
