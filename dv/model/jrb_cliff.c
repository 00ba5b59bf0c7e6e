#include <stdlib.h>
#include <string.h>

#include "jrb_model_int.h"

/* PAULI PRODUCTS */

/* power of i in P(u) P(w) for one qubit, u on the left */
static int phase_1q(int xu, int zu, int xw, int zw)
{
  if (!xu && !zu)
    return 0;
  if (xu && zu)
    return zw - xw;
  if (xu)
    return zw * (2 * xw - 1);
  return xw * (1 - 2 * zw);
}

static int phase_2q(int u, int w)
{
  return phase_1q(u & 1, (u >> 1) & 1, w & 1, (w >> 1) & 1) +
         phase_1q((u >> 2) & 1, (u >> 3) & 1, (w >> 2) & 1, (w >> 3) & 1);
}

static int symp(int u, int v)
{
  int x1u = u & 1, z1u = (u >> 1) & 1, x2u = (u >> 2) & 1, z2u = (u >> 3) & 1;
  int x1v = v & 1, z1v = (v >> 1) & 1, x2v = (v >> 2) & 1, z2v = (v >> 3) & 1;
  return (x1u & z1v) ^ (z1u & x1v) ^ (x2u & z2v) ^ (z2u & x2v);
}

/* A P(v) A^dagger = (-1)^sign P(image) */
static int conjugate(const tab_t *a, int v, int *sign)
{
  int power = (v & 1 & (v >> 1)) + ((v >> 2) & 1 & (v >> 3));
  int acc = 0;

  for (int j = 0; j < 4; j++) {
    if ((v >> j) & 1) {
      power += 2 * ((a->sign >> j) & 1) + phase_2q(acc, a->col[j]);
      acc ^= a->col[j];
    }
  }
  power = ((power % 4) + 4) % 4;
  *sign = power >> 1;
  return acc;
}

/* TABLEAU ALGEBRA */

tab_t tab_identity(void)
{
  tab_t t = {{1, 2, 4, 8}, 0};
  return t;
}

tab_t tab_compose(const tab_t *a, const tab_t *b)
{
  tab_t c;
  c.sign = 0;
  for (int j = 0; j < 4; j++) {
    int sign;
    c.col[j] = (uint8_t)conjugate(a, b->col[j], &sign);
    c.sign |= (uint8_t)((((b->sign >> j) & 1) ^ sign) << j);
  }
  return c;
}

int tab_equal(const tab_t *a, const tab_t *b)
{
  return memcmp(a->col, b->col, 4) == 0 && a->sign == b->sign;
}

int tab_symplectic(const tab_t *a)
{
  for (int i = 0; i < 4; i++)
    for (int j = i + 1; j < 4; j++) {
      int want = (i == 0 && j == 1) || (i == 2 && j == 3);
      if (symp(a->col[i], a->col[j]) != want)
        return 0;
    }
  return 1;
}

tab_t tab_native(int op, int qubit)
{
  tab_t t = tab_identity();
  int x = qubit ? 2 : 0;
  int z = x + 1;

  switch (op) {
  case OP_X90: /* X -> X, Z -> -Y */
    t.col[z] = (uint8_t)(3 << x);
    t.sign = (uint8_t)(1 << z);
    break;
  case OP_Y90: /* X -> -Z, Z -> X */
    t.col[x] = (uint8_t)(2 << x);
    t.col[z] = (uint8_t)(1 << x);
    t.sign = (uint8_t)(1 << x);
    break;
  case OP_X180: /* X -> X, Z -> -Z */
    t.sign = (uint8_t)(1 << z);
    break;
  case OP_CZ: /* X1 -> X1 Z2, X2 -> Z1 X2 */
    t.col[0] = 1 | 8;
    t.col[2] = 4 | 2;
    break;
  default:
    break;
  }
  return t;
}

tab_t tab_rz(int quarter_turns, int qubit)
{
  tab_t t = tab_identity();
  int x = qubit ? 2 : 0;
  switch (quarter_turns & 3) {
  case 1: /* X -> Y */
    t.col[x] = (uint8_t)(3 << x);
    break;
  case 2: /* X -> -X */
    t.sign = (uint8_t)(1 << x);
    break;
  case 3: /* X -> -Y */
    t.col[x] = (uint8_t)(3 << x);
    t.sign = (uint8_t)(1 << x);
    break;
  default:
    break;
  }
  return t;
}

/* SINGLE-QUBIT CLIFFORDS */

static int c1_ready;
static tab_t c1_tab[24];
static int8_t c1_mul_table[24][24];
static int8_t c1_inv_table[24];

static tab_t power(tab_t t, int n)
{
  tab_t r = tab_identity();
  for (int i = 0; i < n; i++)
    r = tab_compose(&t, &r);
  return r;
}

/* B(f) Rz(k pi/2) on qubit 1 */
static tab_t c1_definition(int idx)
{
  tab_t x90 = tab_native(OP_X90, 0);
  tab_t y90 = tab_native(OP_Y90, 0);
  tab_t b;
  tab_t rz = tab_rz(idx & 3, 0);

  switch (idx >> 2) {
  case 1: b = power(x90, 2); break;
  case 2: b = y90; break;
  case 3: b = power(y90, 3); break;
  case 4: b = x90; break;
  case 5: b = power(x90, 3); break;
  default: b = tab_identity(); break;
  }
  return tab_compose(&b, &rz);
}

static int c1_lookup(const tab_t *t)
{
  for (int i = 0; i < 24; i++)
    if (tab_equal(&c1_tab[i], t))
      return i;
  return -1;
}

static void c1_init(void)
{
  if (c1_ready)
    return;
  for (int i = 0; i < 24; i++)
    c1_tab[i] = c1_definition(i);
  for (int a = 0; a < 24; a++)
    for (int b = 0; b < 24; b++) {
      tab_t p = tab_compose(&c1_tab[a], &c1_tab[b]);
      c1_mul_table[a][b] = (int8_t)c1_lookup(&p);
    }
  for (int a = 0; a < 24; a++)
    for (int b = 0; b < 24; b++)
      if (c1_mul_table[b][a] == 0)
        c1_inv_table[a] = (int8_t)b;
  c1_ready = 1;
}

tab_t tab_c1(int idx, int qubit)
{
  c1_init();
  tab_t one = c1_tab[idx];
  if (!qubit)
    return one;

  tab_t t = tab_identity();
  t.col[2] = (uint8_t)(one.col[0] << 2);
  t.col[3] = (uint8_t)(one.col[1] << 2);
  t.sign = (uint8_t)((one.sign & 3) << 2);
  return t;
}

tab_t tab_pair(int a, int b)
{
  tab_t ta = tab_c1(a, 0);
  tab_t tb = tab_c1(b, 1);
  return tab_compose(&ta, &tb);
}

int jrb_c1_mul(int a, int b)
{
  if (a < 0 || a >= 24 || b < 0 || b >= 24)
    return -1;
  c1_init();
  return c1_mul_table[a][b];
}

int jrb_c1_inv(int a)
{
  if (a < 0 || a >= 24)
    return -1;
  c1_init();
  return c1_inv_table[a];
}

int jrb_c1_to_tab(int a)
{
  if (a < 0 || a >= 24)
    return -1;
  c1_init();
  const tab_t *t = &c1_tab[a];
  return t->col[0] | (t->sign & 1) << 2 | t->col[1] << 3 | ((t->sign >> 1) & 1) << 5;
}

/* (vz, op) items and trailing vz by the specification's table */
static int c1_items(int idx, int *vz, int *op, int *trail)
{
  int f = idx >> 2, k = idx & 3;
  *trail = 0;
  switch (f) {
  case 0: *trail = k; return 0;
  case 1: vz[0] = k; op[0] = OP_X90; vz[1] = 0; op[1] = OP_X90; return 2;
  case 2: vz[0] = k; op[0] = OP_Y90; return 1;
  case 3: vz[0] = (k + 2) & 3; op[0] = OP_Y90; *trail = 2; return 1;
  case 4: vz[0] = k; op[0] = OP_X90; return 1;
  default: vz[0] = (k + 2) & 3; op[0] = OP_X90; *trail = 2; return 1;
  }
}

int jrb_c1_dec(int a)
{
  int vz[2] = {0, 0}, op[2] = {0, 0}, trail;
  if (a < 0 || a >= 24)
    return -1;
  int n = c1_items(a, vz, op, &trail);
  return n << 12 | vz[0] << 10 | op[0] << 7 | vz[1] << 5 | op[1] << 2 | trail;
}

/* NATIVE EXPANSION */

int c1_expand(int idx, int *pending, nat_t *out)
{
  int dec = jrb_c1_dec(idx);
  int n = (dec >> 12) & 3;
  for (int i = 0; i < n; i++) {
    int field = i ? (dec >> 2) : (dec >> 7);
    int vz = i ? (dec >> 5) & 3 : (dec >> 10) & 3;
    out[i].op = (uint8_t)(field & 7);
    out[i].vz = (uint8_t)((*pending + vz) & 3);
    *pending = 0;
  }
  *pending = (*pending + (dec & 3)) & 3;
  return n;
}

/* TWO-QUBIT INDEX */

static int rank_c2(int v, int c1)
{
  int rank = 0;
  for (int u = 0; u < v; u++)
    rank += symp(u, c1);
  return rank;
}

static int rank_c3(int v, int c1, int c2)
{
  int rank = 0;
  for (int u = 1; u < v; u++)
    rank += !symp(u, c1) && !symp(u, c2);
  return rank;
}

static int rank_c4(int v, int c1, int c2, int c3)
{
  int rank = 0;
  for (int u = 0; u < v; u++)
    rank += !symp(u, c1) && !symp(u, c2) && symp(u, c3);
  return rank;
}

int tab_c2_index(const tab_t *t)
{
  if (!tab_symplectic(t) || t->col[0] == 0)
    return -1;
  int a = t->col[0] - 1;
  int b = rank_c2(t->col[1], t->col[0]);
  int c = rank_c3(t->col[2], t->col[0], t->col[1]);
  int d = rank_c4(t->col[3], t->col[0], t->col[1], t->col[2]);
  int s = ((a * 8 + b) * 3 + c) * 2 + d;
  return s * 16 + (t->sign & 15);
}

/* the vector of the given rank among those that pass the filter */
static int nth_vector(int rank, int first, int c1, int c2, int c3, int kind)
{
  for (int v = first; v < 16; v++) {
    int ok;
    if (kind == 1)
      ok = symp(v, c1);
    else if (kind == 2)
      ok = !symp(v, c1) && !symp(v, c2);
    else
      ok = !symp(v, c1) && !symp(v, c2) && symp(v, c3);
    if (ok && rank-- == 0)
      return v;
  }
  return -1;
}

tab_t tab_c2(int idx)
{
  int s = idx >> 4;
  int d = s % 2, c = (s / 2) % 3, b = (s / 6) % 8, a = s / 48;
  tab_t t;
  t.col[0] = (uint8_t)(a + 1);
  t.col[1] = (uint8_t)nth_vector(b, 0, t.col[0], 0, 0, 1);
  t.col[2] = (uint8_t)nth_vector(c, 1, t.col[0], t.col[1], 0, 2);
  t.col[3] = (uint8_t)nth_vector(d, 0, t.col[0], t.col[1], t.col[2], 3);
  t.sign = (uint8_t)(idx & 15);
  return t;
}

int tab_pack(const tab_t *t)
{
  return t->col[0] | t->col[1] << 4 | t->col[2] << 8 | t->col[3] << 12 | (t->sign & 15) << 16;
}

tab_t tab_unpack(int packed)
{
  tab_t t;
  for (int j = 0; j < 4; j++)
    t.col[j] = (uint8_t)((packed >> (4 * j)) & 15);
  t.sign = (uint8_t)((packed >> 16) & 15);
  return t;
}

int jrb_c2_to_tab(int idx)
{
  if (idx < 0 || idx >= 11520)
    return -1;
  tab_t t = tab_c2(idx);
  return tab_pack(&t);
}

int jrb_c2_from_tab(int packed)
{
  tab_t t = tab_unpack(packed);
  return tab_c2_index(&t);
}

int jrb_c2_mul(int a, int b)
{
  if (a < 0 || a >= 11520 || b < 0 || b >= 11520)
    return -1;
  tab_t ta = tab_c2(a), tb = tab_c2(b);
  tab_t p = tab_compose(&ta, &tb);
  return tab_c2_index(&p);
}

/* matrix Omega M^T Omega, then the signs that cancel those of D C */
int jrb_c2_inv(int a)
{
  if (a < 0 || a >= 11520)
    return -1;
  tab_t c = tab_c2(a);
  tab_t d;
  d.sign = 0;
  for (int j = 0; j < 4; j++) {
    int v = 0;
    for (int i = 0; i < 4; i++) {
      /* entry (j, i) of M^T is bit j of column i; Omega swaps x and z of each qubit */
      int row = j ^ 1;
      int bit = (c.col[i] >> row) & 1;
      v |= bit << (i ^ 1);
    }
    d.col[j] = (uint8_t)v;
  }

  for (int r = 0; r < 16; r++) {
    d.sign = (uint8_t)r;
    tab_t p = tab_compose(&d, &c);
    if (p.sign == 0)
      return tab_c2_index(&d);
  }
  return -1;
}

/* EMISSION CLASSES */

static int emit_ready;
static int emit_table[720];

static tab_t core(int n)
{
  tab_t cz = tab_native(OP_CZ, 0);
  tab_t y1 = tab_native(OP_Y90, 0), y2 = tab_native(OP_Y90, 1);
  tab_t yy = tab_compose(&y1, &y2);
  tab_t k = tab_identity();
  for (int i = 0; i < n; i++) {
    if (i > 0)
      k = tab_compose(&yy, &k);
    k = tab_compose(&cz, &k);
  }
  return k;
}

/* first (n, a1, b1, a2, b2) in search order for each s */
static void emit_init(void)
{
  static tab_t layer[576];
  int found = 0;

  if (emit_ready)
    return;
  for (int s = 0; s < 720; s++)
    emit_table[s] = -1;
  for (int i = 0; i < 576; i++)
    layer[i] = tab_pair(i / 24, i % 24);

  for (int n = 0; n < 4 && found < 720; n++) {
    tab_t k = core(n);
    for (int first = 0; first < 576 && found < 720; first++) {
      tab_t inner = tab_compose(&k, &layer[first]);
      for (int second = 0; second < 576; second++) {
        tab_t e = tab_compose(&layer[second], &inner);
        int idx = tab_c2_index(&e);
        if (idx < 0 || emit_table[idx >> 4] >= 0)
          continue;
        int s = idx >> 4;
        int a1 = first / 24, b1 = first % 24, a2 = second / 24, b2 = second % 24;
        emit_table[s] = n | a1 << 2 | b1 << 7 | a2 << 12 | b2 << 17 | (e.sign & 15) << 22;
        found++;
      }
    }
  }
  emit_ready = 1;
}

int jrb_c2_emit(int s)
{
  if (s < 0 || s >= 720)
    return -1;
  emit_init();
  return emit_table[s];
}

static int pauli_index(int x, int z)
{
  return x ? (z ? 6 : 4) : (z ? 2 : 0);
}

int c2_expand(int idx, int *pending, nat_t *out1, int *n1, nat_t *out2, int *n2)
{
  int entry = jrb_c2_emit(idx >> 4);
  *n1 = *n2 = 0;
  if (entry < 0)
    return -1;
  int n = entry & 3;
  int a1 = (entry >> 2) & 31, b1 = (entry >> 7) & 31;
  int a2 = (entry >> 12) & 31, b2 = (entry >> 17) & 31;
  int diff = (idx ^ (entry >> 22)) & 15;
  int z1 = diff & 1, x1 = (diff >> 1) & 1, z2 = (diff >> 2) & 1, x2 = (diff >> 3) & 1;

  a1 = jrb_c1_mul(a1, pauli_index(x1, z1));
  b1 = jrb_c1_mul(b1, pauli_index(x2, z2));

  *n1 = c1_expand(a1, &pending[0], out1);
  *n2 = c1_expand(b1, &pending[1], out2);

  /* the pending vz rides across a CZ, which carries vz 0 */
  for (int i = 0; i < n; i++) {
    if (i > 0) {
      out1[(*n1)].op = OP_Y90;
      out1[(*n1)++].vz = (uint8_t)pending[0];
      out2[(*n2)].op = OP_Y90;
      out2[(*n2)++].vz = (uint8_t)pending[1];
      pending[0] = pending[1] = 0;
    }
    out1[*n1].op = OP_CZ;
    out1[(*n1)++].vz = 0;
    out2[*n2].op = OP_CZ;
    out2[(*n2)++].vz = 0;
  }

  *n1 += c1_expand(a2, &pending[0], out1 + *n1);
  *n2 += c1_expand(b2, &pending[1], out2 + *n2);
  return n;
}

/* NATIVE OPS ON A PACKED TABLEAU */

int jrb_tab_identity(void)
{
  tab_t t = tab_identity();
  return tab_pack(&t);
}

int jrb_tab_apply(int packed, int qubit, int op, int vz)
{
  tab_t t = tab_unpack(packed);
  tab_t z = tab_rz(vz & 3, qubit ? 1 : 0);
  t = tab_compose(&z, &t);
  if (op == OP_X90 || op == OP_Y90 || op == OP_X180 || op == OP_CZ) {
    tab_t g = tab_native(op, qubit ? 1 : 0);
    t = tab_compose(&g, &t);
  }
  return tab_pack(&t);
}

int jrb_c2_dec(int idx, int qubit)
{
  nat_t l1[16], l2[16];
  int n1, n2;
  int pending[2] = {0, 0};
  if (idx < 0 || idx >= 11520)
    return -1;
  c2_expand(idx, pending, l1, &n1, l2, &n2);
  const nat_t *list = qubit ? l2 : l1;
  int n = qubit ? n2 : n1;
  if (n > 9)
    return -1;
  int packed = n;
  for (int i = 0; i < n; i++)
    packed |= (list[i].op & 7) << (4 + 3 * i);
  return packed;
}
