#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "jrb_qec_model_int.h"

static int failures;

#define CHECK(cond, ...)                              \
  do {                                                \
    if (!(cond)) {                                    \
      if (failures < 30) {                            \
        printf("qec model check failed: " __VA_ARGS__); \
        printf("\n");                                 \
      }                                               \
      failures++;                                     \
    }                                                 \
  } while (0)

/* stimulus generator, apart from anything in the model */
static uint64_t stim_state = 0x2545f4914f6cdd1dull;

static uint32_t stim(void)
{
  stim_state ^= stim_state << 13;
  stim_state ^= stim_state >> 7;
  stim_state ^= stim_state << 17;
  return (uint32_t)(stim_state >> 20);
}

/* true with probability num/65536 */
static int stim_chance(uint32_t num)
{
  return (stim() & 0xffff) < num;
}

static int round_before(uint32_t a, uint32_t b)
{
  return ((a - b) >> 31) & 1u;
}

/* OP BUILDER */
static uint64_t make_op(int code, int a, int b, uint32_t stamp)
{
  return (uint64_t)stamp | (uint64_t)(code & 0xff) << 32 | (uint64_t)(a & 0x3f) << 40 |
         (uint64_t)(b & 0x3f) << 48;
}

/* GEOMETRY */
static void check_geometry(void)
{
  /* D = 3 as derived by hand from the position rules */
  static const int x3[4][4] = {{0, 1, -1, -1}, {1, 2, 4, 5}, {3, 4, 6, 7}, {7, 8, -1, -1}};
  static const int z3[4][4] = {{0, 1, 3, 4}, {2, 5, -1, -1}, {3, 6, -1, -1}, {4, 5, 7, 8}};
  static const int hops[8] = {0, 0, 0, 1, 0, 2, 0, 3};

  for (int s = 0; s < 4; s++)
    for (int k = 0; k < 4; k++) {
      CHECK(qm_stab_qubit(3, QM_TYPE_X, s, k) == x3[s][k], "D=3 X stabilizer %d qubit %d", s, k);
      CHECK(qm_stab_qubit(3, QM_TYPE_Z, s, k) == z3[s][k], "D=3 Z stabilizer %d qubit %d", s, k);
    }

  for (int d = 3; d <= 7; d += 2) {
    int S = qm_stab_count(d);
    int worst = 0;

    CHECK(S == (d * d - 1) / 2, "D=%d stabilizer count %d", d, S);
    CHECK(qm_stab_qubit(d, 0, S, 0) == -1 && qm_stab_qubit(d, 0, 0, 4) == -1,
          "D=%d out-of-range stabilizer", d);

    for (int type = 0; type < 2; type++) {
      int in_stab[QM_NDATA_MAX];
      int two_weight = 0;
      int dist[QM_S_MAX];

      memset(in_stab, 0, sizeof(in_stab));
      for (int s = 0; s < S; s++) {
        int weight = 0;
        int last = -1;

        for (int k = 0; k < 4; k++) {
          int q = qm_stab_qubit(d, type, s, k);

          if (q < 0) continue;
          CHECK(k == weight, "D=%d type %d stabilizer %d has a gap", d, type, s);
          CHECK(q > last && q < d * d, "D=%d type %d stabilizer %d not ascending", d, type, s);
          last = q;
          weight++;
          in_stab[q]++;
        }
        CHECK(weight == 2 || weight == 4, "D=%d type %d stabilizer %d weight %d", d, type, s, weight);
        two_weight += weight == 2;
      }
      CHECK(two_weight == d - 1, "D=%d type %d has %d weight-2 stabilizers", d, type, two_weight);

      for (int q = 0; q < d * d; q++) {
        int a = qm_qubit_stab(d, type, q, 0);
        int b = qm_qubit_stab(d, type, q, 1);
        int n = 0;

        CHECK(in_stab[q] == 1 || in_stab[q] == 2, "D=%d type %d qubit %d in %d", d, type, q,
              in_stab[q]);
        CHECK(a >= 0 && (b < 0 || b > a), "D=%d type %d qubit %d stabilizers %d %d", d, type, q, a,
              b);
        CHECK((a >= 0) + (b >= 0) == in_stab[q], "D=%d type %d qubit %d count", d, type, q);
        for (int k = 0; k < 4; k++) {
          if (a >= 0 && qm_stab_qubit(d, type, a, k) == q) n++;
          if (b >= 0 && qm_stab_qubit(d, type, b, k) == q) n++;
        }
        CHECK(n == in_stab[q], "D=%d type %d qubit %d inverse map", d, type, q);
      }

      /* hops to the spatial boundary */
      for (int s = 0; s < S; s++) {
        dist[s] = 1000;
        for (int k = 0; k < 4; k++) {
          int q = qm_stab_qubit(d, type, s, k);

          if (q >= 0 && qm_qubit_stab(d, type, q, 1) < 0) dist[s] = 1;
        }
      }
      for (int pass = 0; pass < S; pass++)
        for (int s = 0; s < S; s++)
          for (int k = 0; k < 4; k++) {
            int q = qm_stab_qubit(d, type, s, k);
            int a;
            int b;

            if (q < 0) continue;
            a = qm_qubit_stab(d, type, q, 0);
            b = qm_qubit_stab(d, type, q, 1);
            if (b >= 0 && dist[a] + 1 < dist[b]) dist[b] = dist[a] + 1;
            if (b >= 0 && dist[b] + 1 < dist[a]) dist[a] = dist[b] + 1;
          }
      for (int s = 0; s < S; s++)
        if (dist[s] > worst) worst = dist[s];
    }
    CHECK(worst == hops[d], "D=%d boundary hops %d", d, worst);

    /* X and Z supports overlap evenly */
    for (int a = 0; a < S; a++)
      for (int b = 0; b < S; b++) {
        int overlap = 0;

        for (int i = 0; i < 4; i++)
          for (int j = 0; j < 4; j++) {
            int qx = qm_stab_qubit(d, QM_TYPE_X, a, i);
            int qz = qm_stab_qubit(d, QM_TYPE_Z, b, j);

            overlap += qx >= 0 && qx == qz;
          }
        CHECK((overlap & 1) == 0, "D=%d X%d and Z%d anticommute", d, a, b);
      }
  }
}

/* LITERAL RULE
 * Straight from the rule text: synchronous steps over every vertex, parity by
 * walking each defect up the tree, activity by walking to the top. Slow but
 * with nothing shared with the decoder beyond the public geometry. */
typedef struct {
  int nv;
  int nedge;
  int nbr[QM_NV_MAX][QM_SLOTS];
  int edge[QM_NV_MAX][QM_SLOTS];
} lit_graph;

static void lit_build(lit_graph *lg, int d, int type, int rows, int down_edge, int up_edge)
{
  int S = qm_stab_count(d);
  int nd = d * d;
  int time_base = rows * nd;
  int down_base = time_base + (rows - 1) * S;
  int up_base = down_base + S;

  lg->nv = rows * S;
  lg->nedge = up_base + S;
  for (int r = 0; r < rows; r++)
    for (int s = 0; s < S; s++) {
      int v = r * S + s;

      for (int k = 0; k < QM_SLOTS; k++) {
        lg->nbr[v][k] = -2;
        lg->edge[v][k] = -1;
      }
      for (int k = 0; k < 4; k++) {
        int q = qm_stab_qubit(d, type, s, k);
        int a;
        int b;

        if (q < 0) continue;
        a = qm_qubit_stab(d, type, q, 0);
        b = qm_qubit_stab(d, type, q, 1);
        lg->edge[v][k] = r * nd + q;
        lg->nbr[v][k] = b < 0 ? -1 : r * S + (a == s ? b : a);
      }
      if (r > 0) {
        lg->nbr[v][4] = v - S;
        lg->edge[v][4] = time_base + (r - 1) * S + s;
      } else if (down_edge) {
        lg->nbr[v][4] = -1;
        lg->edge[v][4] = down_base + s;
      }
      if (r < rows - 1) {
        lg->nbr[v][5] = v + S;
        lg->edge[v][5] = time_base + r * S + s;
      } else if (up_edge) {
        lg->nbr[v][5] = -1;
        lg->edge[v][5] = up_base + s;
      }
    }
}

static int lit_decode(int d, int type, int rows, int down_edge, int up_edge,
                      const uint8_t *defects, uint8_t *in_corr, int *max_steps)
{
  static lit_graph lg;
  uint8_t state[QM_EDGE_MAX];
  uint8_t parity[QM_NV_MAX];
  uint8_t active[QM_NV_MAX];
  int id[QM_NV_MAX];
  int parent[QM_NV_MAX];
  int new_id[QM_NV_MAX];
  int new_parent[QM_NV_MAX];
  int passes = 0;

  lit_build(&lg, d, type, rows, down_edge, up_edge);
  memset(state, 0, sizeof(state));
  for (int v = 0; v < lg.nv; v++) {
    id[v] = v + 1;
    parent[v] = -1;
  }
  *max_steps = 0;

  for (;;) {
    int any = 0;
    int steps = 0;

    passes++;

    /* synchronous steps */
    for (;;) {
      int changed = 0;

      steps++;
      for (int v = 0; v < lg.nv; v++) {
        int m = id[v];

        new_id[v] = id[v];
        new_parent[v] = parent[v];
        for (int k = 0; k < QM_SLOTS; k++) {
          int n = lg.nbr[v][k];

          if (n == -2 || state[lg.edge[v][k]] < 2) continue;
          if ((n < 0 ? 0 : id[n]) < m) m = n < 0 ? 0 : id[n];
        }
        if (m < id[v]) {
          for (int k = 0; k < QM_SLOTS; k++) {
            int n = lg.nbr[v][k];

            if (n == -2 || state[lg.edge[v][k]] < 2) continue;
            if ((n < 0 ? 0 : id[n]) == m) {
              new_parent[v] = k;
              break;
            }
          }
          new_id[v] = m;
          changed = 1;
        }
      }
      memcpy(id, new_id, sizeof(int) * (size_t)lg.nv);
      memcpy(parent, new_parent, sizeof(int) * (size_t)lg.nv);
      if (!changed) break;
    }
    if (steps > *max_steps) *max_steps = steps;

    /* parity: every defect toggles its ancestors */
    memset(parity, 0, sizeof(parity));
    for (int u = 0; u < lg.nv; u++) {
      int w = u;

      if (!defects[u]) continue;
      for (;;) {
        parity[w] ^= 1;
        if (parent[w] < 0 || lg.nbr[w][parent[w]] < 0) break;
        w = lg.nbr[w][parent[w]];
      }
    }

    /* activity from the top of the tree */
    for (int v = 0; v < lg.nv; v++) {
      int w = v;

      active[v] = 0;
      for (;;) {
        if (parent[w] < 0) {
          active[v] = parity[w];
          break;
        }
        if (lg.nbr[w][parent[w]] < 0) break;
        w = lg.nbr[w][parent[w]];
      }
      any |= active[v];
    }
    if (!any) break;

    /* growth */
    for (int v = 0; v < lg.nv; v++)
      if (active[v])
        for (int k = 0; k < QM_SLOTS; k++)
          if (lg.edge[v][k] >= 0 && state[lg.edge[v][k]] < 2) state[lg.edge[v][k]]++;
  }

  memset(in_corr, 0, (size_t)lg.nedge);
  for (int v = 0; v < lg.nv; v++)
    if (parent[v] >= 0 && parity[v]) in_corr[lg.edge[v][parent[v]]] = 1;
  return passes;
}

/* VALIDITY OF ONE WINDOW
 * The full edge set must explain every defect, and the data-qubit part alone
 * must leave each stabilizer's column explainable by its time edges. */
static int window_valid(int d, int type, int rows, int down_edge, int up_edge,
                        const uint8_t *defects, const uint8_t *corr, const uint8_t *carry,
                        const uint8_t *in_corr, const char *what)
{
  int S = qm_stab_count(d);
  int nd = d * d;
  int time_base = rows * nd;
  int down_base = time_base + (rows - 1) * S;
  int up_base = down_base + S;
  int before = failures;

  /* full edge set */
  for (int r = 0; r < rows; r++)
    for (int s = 0; s < S; s++) {
      int incident = 0;

      for (int k = 0; k < 4; k++) {
        int q = qm_stab_qubit(d, type, s, k);

        if (q >= 0) incident ^= in_corr[r * nd + q];
      }
      if (r > 0) incident ^= in_corr[time_base + (r - 1) * S + s];
      if (r < rows - 1) incident ^= in_corr[time_base + r * S + s];
      if (r == 0) incident ^= in_corr[down_base + s];
      if (r == rows - 1) incident ^= in_corr[up_base + s];
      CHECK(incident == defects[r * S + s], "%s: vertex (%d,%d) unexplained", what, r, s);
    }
  for (int s = 0; s < S; s++) {
    CHECK(down_edge || !in_corr[down_base + s], "%s: absent down edge %d used", what, s);
    CHECK(up_edge || !in_corr[up_base + s], "%s: absent up edge %d used", what, s);
    CHECK(carry[s] == (rows > d ? in_corr[time_base + (d - 1) * S + s] : 0), "%s: carry %d", what,
          s);
  }
  for (int i = 0; i < rows * nd; i++) CHECK(corr[i] == in_corr[i], "%s: corr bit %d", what, i);

  /* data-qubit rows alone, column by column */
  for (int s = 0; s < S; s++) {
    int residual[QM_W_MAX];
    int total = 0;

    for (int r = 0; r < rows; r++) {
      residual[r] = defects[r * S + s];
      for (int k = 0; k < 4; k++) {
        int q = qm_stab_qubit(d, type, s, k);

        if (q >= 0) residual[r] ^= corr[r * nd + q];
      }
      total ^= residual[r];
    }
    if (!down_edge && !up_edge) CHECK(total == 0, "%s: column %d odd", what, s);
    if (!down_edge && rows > d) {
      int t = 0;

      for (int r = 0; r < d; r++) t ^= residual[r];
      CHECK(carry[s] == t, "%s: carry %d against the column", what, s);
    }
    if (down_edge && !up_edge && rows > d) {
      int t = 0;

      for (int r = d; r < rows; r++) t ^= residual[r];
      CHECK(carry[s] == t, "%s: carry %d against the column from the top", what, s);
    }
  }
  return failures == before;
}

/* HAND-DERIVED WINDOWS */
typedef struct {
  const char *name;
  int d;
  int type;
  int rows;
  int down_edge;
  int up_edge;
  int defects[4];  /* vertex r*S+s, -1 ends */
  int corr[4];     /* bit r*D*D+q, -1 ends */
  int carry[2];    /* stabilizer, -1 ends */
  int passes;
} hand_case;

static void check_hand_windows(void)
{
  static const hand_case cases[] = {
      {"single defect beside the boundary", 3, QM_TYPE_X, 1, 0, 0, {0, -1}, {0, -1}, {-1}, 3},
      {"two adjacent defects", 3, QM_TYPE_X, 1, 0, 0, {0, 1, -1}, {1, -1}, {-1}, 2},
      {"pair across a stabilizer edge", 3, QM_TYPE_X, 2, 0, 1, {1, 5, -1}, {-1}, {-1}, 2},
      {"carry across rows C-1 and C", 3, QM_TYPE_X, 6, 0, 1, {9, 13, -1}, {-1}, {1, -1}, 2},
      {"Z type pair on a shared qubit", 3, QM_TYPE_Z, 1, 0, 0, {0, 3, -1}, {4, -1}, {-1}, 2},
      {"X type, same vertices, two boundaries", 3, QM_TYPE_X, 1, 0, 0, {0, 3, -1}, {0, 8, -1},
       {-1}, 3},
      {"bulk defect, top row open", 5, QM_TYPE_X, 1, 0, 1, {5, -1}, {-1}, {-1}, 3},
      {"bulk defect, perfect top row", 5, QM_TYPE_X, 1, 0, 0, {5, -1}, {4, 8, -1}, {-1}, 5},
      {"bulk defect, first window down edge", 5, QM_TYPE_X, 2, 1, 0, {5, -1}, {-1}, {-1}, 3},
  };
  uint8_t defects[QM_NV_MAX];
  uint8_t corr[QM_W_MAX * QM_NDATA_MAX];
  uint8_t expect[QM_W_MAX * QM_NDATA_MAX];
  uint8_t carry[QM_S_MAX];
  qm_window_result res;

  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    const hand_case *c = &cases[i];
    int S = qm_stab_count(c->d);
    int passes;

    memset(defects, 0, sizeof(defects));
    memset(expect, 0, sizeof(expect));
    for (int k = 0; k < 4 && c->defects[k] >= 0; k++) defects[c->defects[k]] = 1;
    for (int k = 0; k < 4 && c->corr[k] >= 0; k++) expect[c->corr[k]] = 1;
    passes = qm_decode_window_full(c->d, c->type, c->rows, c->down_edge, c->up_edge, defects, corr,
                                   carry, &res);
    CHECK(passes == c->passes, "%s: %d passes, expected %d", c->name, passes, c->passes);
    CHECK(memcmp(corr, expect, (size_t)(c->rows * c->d * c->d)) == 0, "%s: correction", c->name);
    for (int s = 0; s < S; s++) {
      int want = 0;

      for (int k = 0; k < 2 && c->carry[k] >= 0; k++) want |= c->carry[k] == s;
      CHECK(carry[s] == want, "%s: carry %d", c->name, s);
    }
    window_valid(c->d, c->type, c->rows, c->down_edge, c->up_edge, defects, corr, carry,
                 res.in_corr, c->name);
  }

  /* the call without a type decodes on the X-type graph */
  memset(defects, 0, sizeof(defects));
  defects[0] = defects[3] = 1;
  CHECK(qm_decode_window(3, 1, 0, 0, defects, corr, carry) == 3 && corr[0] && corr[8] && !corr[4],
        "untyped call is the X-type graph");
  CHECK(qm_decode_window(4, 1, 0, 0, defects, corr, carry) == -1, "D=4 refused");
  CHECK(qm_decode_window(3, 7, 0, 0, defects, corr, carry) == -1, "rows past W refused");
}

/* RANDOM WINDOWS */
static void check_random_windows(int count)
{
  static const uint32_t rates[4] = {600, 3000, 9000, 30000};
  uint8_t defects[QM_NV_MAX];
  uint8_t corr[QM_W_MAX * QM_NDATA_MAX];
  uint8_t carry[QM_S_MAX];
  uint8_t lit_corr[QM_EDGE_MAX];
  qm_window_result res;
  int mismatches = 0;
  int invalid = 0;
  int full_windows = 0;

  for (int i = 0; i < count; i++) {
    int d = 3 + 2 * (int)(stim() % 3);
    int type = (int)(stim() & 1);
    int rows = 1 + (int)(stim() % (uint32_t)(2 * d));
    int down_edge = (int)(stim() & 1);
    int up_edge = (int)(stim() & 1);
    int S = qm_stab_count(d);
    int N = rows * S;
    uint32_t rate = rates[stim() % 4];
    int passes;
    int lit_passes;
    int steps;
    char what[64];

    if (i % 50 == 0) {
      /* every vertex a defect */
      for (int v = 0; v < N; v++) defects[v] = 1;
      full_windows++;
    } else {
      for (int v = 0; v < N; v++) defects[v] = (uint8_t)stim_chance(rate);
    }
    passes = qm_decode_window_full(d, type, rows, down_edge, up_edge, defects, corr, carry, &res);
    lit_passes = lit_decode(d, type, rows, down_edge, up_edge, defects, lit_corr, &steps);

    snprintf(what, sizeof(what), "window %d (D=%d type %d rows %d)", i, d, type, rows);
    if (passes != lit_passes || memcmp(lit_corr, res.in_corr, (size_t)res.nedge) != 0) {
      if (mismatches < 5) CHECK(0, "%s: differs from the literal rule", what);
      mismatches++;
    }
    CHECK(passes >= 1 && passes <= d, "%s: %d passes", what, passes);
    CHECK(steps <= N + 1, "%s: %d steps in one pass", what, steps);
    if (!window_valid(d, type, rows, down_edge, up_edge, defects, corr, carry, res.in_corr, what))
      invalid++;
  }
  CHECK(mismatches == 0, "%d random windows differ from the literal rule", mismatches);
  CHECK(invalid == 0, "%d random windows leave defects unexplained", invalid);
  CHECK(full_windows > 0, "no all-defect window ran");
}

/* BLOCK HELPERS */
typedef struct {
  int d;
  int S;
  uint8_t ex[QM_NDATA_MAX];  /* X errors, seen by Z-type stabilizers */
  uint8_t ez[QM_NDATA_MAX];
} plant_t;

static int stab_parity(int d, int type, int s, const uint8_t *errors)
{
  int p = 0;

  for (int k = 0; k < 4; k++) {
    int q = qm_stab_qubit(d, type, s, k);

    if (q >= 0) p ^= errors[q];
  }
  return p;
}

static void plant_outcomes(const plant_t *pl, uint8_t *outcomes, uint32_t meas_rate)
{
  for (int s = 0; s < pl->S; s++) {
    outcomes[s] = (uint8_t)(stab_parity(pl->d, QM_TYPE_X, s, pl->ez) ^ stim_chance(meas_rate));
    outcomes[pl->S + s] =
        (uint8_t)(stab_parity(pl->d, QM_TYPE_Z, s, pl->ex) ^ stim_chance(meas_rate));
  }
}

static void plant_noise(plant_t *pl, uint32_t rate)
{
  for (int q = 0; q < pl->d * pl->d; q++) {
    pl->ex[q] ^= (uint8_t)stim_chance(rate);
    pl->ez[q] ^= (uint8_t)stim_chance(rate);
  }
}

static void beat(qm_block *b, const uint8_t *outcomes, int flags)
{
  qm_syndrome(b, outcomes, flags & 1, (flags >> 1) & 1, (flags >> 2) & 1, (flags >> 3) & 1,
              (flags >> 4) & 1);
}

enum { F_FIRST = 1, F_FINAL = 2, F_PERFECT = 4, F_X = 8, F_Z = 16 };

/* Drain both types' rows and windows; the rows of each type must cover the
 * expected rounds in order, and every window must be valid. */
typedef struct {
  uint32_t next_round[2];
  uint64_t total[2];   /* XOR of the rows of the current stream */
  int rows_seen[2];
  int windows_seen[2];
} drain_t;

static void drain(qm_block *b, int d, drain_t *dr, const char *what)
{
  uint8_t bits[QM_NDATA_MAX];
  uint8_t defects[QM_NV_MAX];
  uint8_t corr[QM_W_MAX * QM_NDATA_MAX];
  uint8_t carry[QM_S_MAX];
  qm_window_result res;
  uint32_t round;
  int rows;
  int down_edge;
  int up_edge;
  int passes;

  for (int type = 0; type < 2; type++) {
    while (qm_window_next(b, type, &rows, &down_edge, &up_edge, defects, &passes)) {
      int again = qm_decode_window_full(d, type, rows, down_edge, up_edge, defects, corr, carry,
                                        &res);

      CHECK(again == passes, "%s: window passes", what);
      CHECK(passes <= d, "%s: window of %d passes", what, passes);
      window_valid(d, type, rows, down_edge, up_edge, defects, corr, carry, res.in_corr, what);
      dr->windows_seen[type]++;
    }
    while (qm_commit_next(b, type, &round, bits)) {
      uint64_t row = 0;

      for (int q = 0; q < d * d; q++) row |= (uint64_t)bits[q] << q;
      CHECK(!round_before(round, dr->next_round[type]), "%s: type %d row of round %u repeats",
            what, type, round);
      dr->next_round[type] = round + 1;
      dr->total[type] ^= row;
      dr->rows_seen[type]++;
    }
  }
}

/* Z MEMORY STREAMS
 * X errors and the Z decoder's rows must leave no Z-type syndrome once the
 * PERFECT beat has committed, whatever the noise. */
static void check_memory(int d, int streams, int rounds, uint32_t rate)
{
  qm_block *b = qm_create(d);
  int S = qm_stab_count(d);
  drain_t dr;
  uint8_t outcomes[2 * QM_S_MAX];
  char what[64];

  memset(&dr, 0, sizeof(dr));
  for (int n = 0; n < streams; n++) {
    plant_t pl;
    uint32_t start = qm_round_next(b);
    int layers_z;
    int layers_x;

    memset(&pl, 0, sizeof(pl));
    pl.d = d;
    pl.S = S;
    snprintf(what, sizeof(what), "D=%d memory stream %d", d, n);
    dr.total[0] = dr.total[1] = 0;
    layers_z = dr.rows_seen[QM_TYPE_Z];
    layers_x = dr.rows_seen[QM_TYPE_X];

    for (int r = 0; r < rounds; r++) {
      plant_noise(&pl, rate);
      plant_outcomes(&pl, outcomes, rate);
      beat(b, outcomes, (r == 0 ? F_FIRST : 0) | F_X | F_Z);
      drain(b, d, &dr, what);
    }

    /* data measured in the Z basis: Z-type syndromes only, exact */
    plant_noise(&pl, rate);
    plant_outcomes(&pl, outcomes, 0);
    beat(b, outcomes, F_FINAL | F_PERFECT | F_Z);
    drain(b, d, &dr, what);

    CHECK(qm_frontier(b, QM_TYPE_X) == start + (uint32_t)rounds + 1 &&
              qm_frontier(b, QM_TYPE_Z) == start + (uint32_t)rounds + 1,
          "%s: frontiers %u %u, expected %u", what, qm_frontier(b, QM_TYPE_X),
          qm_frontier(b, QM_TYPE_Z), start + (uint32_t)rounds + 1);
    CHECK(dr.rows_seen[QM_TYPE_Z] - layers_z == rounds + 1, "%s: %d Z rows", what,
          dr.rows_seen[QM_TYPE_Z] - layers_z);
    CHECK(dr.rows_seen[QM_TYPE_X] - layers_x == rounds - 1, "%s: %d X rows", what,
          dr.rows_seen[QM_TYPE_X] - layers_x);
    for (int s = 0; s < S; s++) {
      uint8_t residual[QM_NDATA_MAX];

      for (int q = 0; q < d * d; q++)
        residual[q] = (uint8_t)(pl.ex[q] ^ ((dr.total[QM_TYPE_Z] >> q) & 1u));
      CHECK(stab_parity(d, QM_TYPE_Z, s, residual) == 0, "%s: Z stabilizer %d left odd", what, s);
    }
  }
  CHECK(qm_streams_done(b) == (uint32_t)streams, "D=%d: %u streams done", d, qm_streams_done(b));
  CHECK(qm_err_count(b, 0) == 0 && qm_err_count(b, 1) == 0 && qm_err_count(b, 2) == 0,
        "D=%d memory: front-end errors", d);
  qm_destroy(b);
}

/* STREAM EDGES */
static void check_stream_edges(void)
{
  int d = 3;
  int S = 4;
  uint8_t zero[2 * QM_S_MAX];
  uint8_t outcomes[2 * QM_S_MAX];
  uint8_t defects[QM_NV_MAX];
  uint32_t round;
  uint8_t bits[QM_NDATA_MAX];
  int rows;
  int down_edge;
  int up_edge;
  int passes;
  qm_block *b = qm_create(d);

  memset(zero, 0, sizeof(zero));

  /* one-type PERFECT close at T = 4: X closes by a deferred mark */
  for (int r = 0; r < 4; r++) beat(b, zero, (r == 0 ? F_FIRST : 0) | F_X | F_Z);
  CHECK(qm_frontier(b, QM_TYPE_X) == 1 && qm_frontier(b, QM_TYPE_Z) == 0,
        "open stream frontiers %u %u", qm_frontier(b, QM_TYPE_X), qm_frontier(b, QM_TYPE_Z));
  beat(b, zero, F_FINAL | F_PERFECT | F_Z);
  CHECK(qm_frontier(b, QM_TYPE_X) == 5 && qm_frontier(b, QM_TYPE_Z) == 5,
        "one-type close frontiers %u %u", qm_frontier(b, QM_TYPE_X), qm_frontier(b, QM_TYPE_Z));
  CHECK(qm_window_next(b, QM_TYPE_X, &rows, &down_edge, &up_edge, defects, &passes) && rows == 3 &&
            down_edge == 1 && up_edge == 1 && passes == 1,
        "X last window rows %d down %d up %d", rows, down_edge, up_edge);
  CHECK(qm_window_next(b, QM_TYPE_Z, &rows, &down_edge, &up_edge, defects, &passes) && rows == 5 &&
            down_edge == 0 && up_edge == 0,
        "Z last window rows %d down %d up %d", rows, down_edge, up_edge);
  CHECK(!qm_window_next(b, QM_TYPE_X, &rows, &down_edge, &up_edge, defects, &passes),
        "one X window");
  for (int type = 0; type < 2; type++) {
    int n = 0;
    uint32_t expect = type == QM_TYPE_X ? 1 : 0;

    while (qm_commit_next(b, type, &round, bits)) {
      CHECK(round == expect, "type %d row round %u, expected %u", type, round, expect);
      expect++;
      n++;
    }
    CHECK(n == (type == QM_TYPE_X ? 3 : 5), "type %d pushed %d rows", type, n);
  }
  CHECK(qm_streams_done(b) == 1 && qm_windows(b, QM_TYPE_X) == 1 && qm_windows(b, QM_TYPE_Z) == 1,
        "stream done and window counts");

  /* FIRST inside a stream: the open one closes at the round before */
  qm_config(b, 0, 0);
  memset(outcomes, 0, sizeof(outcomes));
  outcomes[1] = 1;
  beat(b, outcomes, F_FIRST | F_X | F_Z); /* round 5 */
  beat(b, outcomes, F_X);                 /* round 6, no Z */
  beat(b, outcomes, F_FIRST | F_Z);       /* round 7, new stream */
  CHECK(qm_err_count(b, 2) == 1, "ERR_FIRST counted");
  CHECK(qm_frontier(b, QM_TYPE_X) == 8 && qm_frontier(b, QM_TYPE_Z) == 7,
        "FIRST inside: frontiers %u %u", qm_frontier(b, QM_TYPE_X), qm_frontier(b, QM_TYPE_Z));
  CHECK(qm_window_next(b, QM_TYPE_X, &rows, &down_edge, &up_edge, defects, &passes) && rows == 2 &&
            down_edge == 0 && up_edge == 1 && defects[1] == 1 && defects[S + 1] == 0,
        "X window of the closed stream rows %d", rows);
  CHECK(qm_window_next(b, QM_TYPE_Z, &rows, &down_edge, &up_edge, defects, &passes) && rows == 1 &&
            up_edge == 1,
        "Z window of the closed stream rows %d", rows);
  CHECK(qm_streams_done(b) == 2, "closed stream done");
  beat(b, outcomes, F_FINAL | F_Z); /* round 8 */
  CHECK(qm_frontier(b, QM_TYPE_Z) == 9 && qm_streams_done(b) == 3, "second stream closed");
  CHECK(qm_window_next(b, QM_TYPE_Z, &rows, &down_edge, &up_edge, defects, &passes) && rows == 2 &&
            up_edge == 1 && defects[0] == 0 && defects[S] == 0,
        "Z window of the new stream rows %d", rows);
  while (qm_commit_next(b, 0, &round, bits)) {
  }
  while (qm_commit_next(b, 1, &round, bits)) {
  }

  /* beats without a stream */
  beat(b, outcomes, F_X | F_Z);                         /* round 9 */
  beat(b, outcomes, F_PERFECT | F_Z);                   /* round 10 */
  beat(b, outcomes, F_FINAL | F_PERFECT | F_X | F_Z);   /* round 11 */
  CHECK(qm_err_count(b, 0) == 3 && qm_err_count(b, 1) == 1, "no-stream errors %u %u",
        qm_err_count(b, 0), qm_err_count(b, 1));
  CHECK(qm_frontier(b, 0) == 12 && qm_frontier(b, 1) == 12, "no-stream frontiers");
  CHECK(!qm_window_next(b, 0, &rows, &down_edge, &up_edge, defects, &passes) &&
            !qm_commit_next(b, 1, &round, bits),
        "no-stream beats give no layer");
  CHECK(qm_rounds(b) == 12 && qm_round_next(b) == 12, "round counter");

  /* PERFECT without FINAL inside a stream is an ordinary round */
  beat(b, outcomes, F_FIRST | F_Z);           /* round 12 */
  beat(b, outcomes, F_PERFECT | F_Z);         /* round 13 */
  beat(b, outcomes, F_FINAL | F_Z);           /* round 14 */
  CHECK(qm_err_count(b, 1) == 2, "ERR_PERFECT inside a stream");
  CHECK(qm_window_next(b, 1, &rows, &down_edge, &up_edge, defects, &passes) && rows == 3 &&
            up_edge == 1,
        "ordinary round keeps the up edge");

  /* random first round of Z: the reference gives no layer, the next is first */
  qm_config(b, 0, 1);
  beat(b, outcomes, F_FIRST | F_Z);  /* round 15, reference */
  CHECK(qm_frontier(b, 1) == 16, "reference round passed");
  outcomes[S + 2] = 1;
  beat(b, outcomes, F_FINAL | F_PERFECT | F_Z); /* round 16 */
  CHECK(qm_window_next(b, 1, &rows, &down_edge, &up_edge, defects, &passes) && rows == 1 &&
            down_edge == 1 && up_edge == 0 && defects[2] == 1 && defects[0] == 0,
        "first and perfect layer of one row");
  CHECK(qm_defects(b, 1) == 1 + 0 + 0, "Z defects counted %u", qm_defects(b, 1));

  /* a stream of one round that is a reference only */
  beat(b, outcomes, F_FIRST | F_FINAL | F_Z); /* round 17 */
  CHECK(!qm_window_next(b, 1, &rows, &down_edge, &up_edge, defects, &passes) &&
            qm_frontier(b, 1) == 18,
        "reference-only stream");

  /* counters zeroed, the round counter kept */
  qm_zero_counters(b);
  CHECK(qm_err_count(b, 0) == 0 && qm_rounds(b) == 0 && qm_windows(b, 1) == 0 &&
            qm_defects(b, 0) == 0 && qm_round_next(b) == 18,
        "zeroed counters");
  qm_destroy(b);
}

/* FRAME RULES */
static int forward_all(qm_block *b, uint64_t *ops, int *users, int max)
{
  int n = 0;

  while (n < max && qm_forward_next(b, &ops[n], &users[n])) n++;
  return n;
}

static void check_frame_rules(void)
{
  qm_block *b = qm_create(3);
  uint64_t fx;
  uint64_t fz;
  uint64_t ops[32];
  int users[32];
  int n;
  uint32_t data;

  /* Paulis execute without being forwarded */
  qm_op(b, make_op(0x01, 1, 0, 0));
  qm_op(b, make_op(0x03, 1, 0, 0));
  qm_op(b, make_op(0x02, 2, 0, 0));
  CHECK(!qm_forward_next(b, &ops[0], &users[0]), "Pauli forwarded");
  qm_frame(b, &fx, &fz);
  CHECK(fx == 0x6 && fz == 0x6, "Paulis: x %llx z %llx", (unsigned long long)fx,
        (unsigned long long)fz);

  /* one-qubit Cliffords */
  qm_op(b, make_op(0x01, 3, 0, 0));
  qm_op(b, make_op(0x04, 3, 0, 0)); /* H */
  qm_op(b, make_op(0x01, 4, 0, 0));
  qm_op(b, make_op(0x05, 4, 0, 0)); /* S */
  qm_op(b, make_op(0x03, 5, 0, 0));
  qm_op(b, make_op(0x08, 5, 0, 0)); /* SX dagger */
  qm_op(b, make_op(0x06, 6, 0, 0)); /* S dagger on a clear qubit */
  n = forward_all(b, ops, users, 32);
  CHECK(n == 4 && ops[0] == make_op(0x04, 3, 0, 0) && ops[3] == make_op(0x06, 6, 0, 0) &&
            users[0] == 0,
        "one-qubit Cliffords forwarded: %d", n);
  qm_frame(b, &fx, &fz);
  CHECK(fx == (0x6 | 1ull << 4 | 1ull << 5) && fz == (0x6 | 1ull << 3 | 1ull << 4 | 1ull << 5),
        "one-qubit Cliffords: x %llx z %llx", (unsigned long long)fx, (unsigned long long)fz);

  /* two-qubit Cliffords, then bad ops */
  qm_reset(b);
  qm_op(b, make_op(0x01, 6, 0, 0));
  qm_op(b, make_op(0x03, 7, 0, 0));
  qm_op(b, make_op(0x09, 6, 7, 0)); /* CNOT 6 -> 7 */
  qm_op(b, make_op(0x01, 8, 0, 0));
  qm_op(b, make_op(0x0A, 8, 9, 0)); /* CZ */
  qm_op(b, make_op(0x01, 10, 0, 0));
  qm_op(b, make_op(0x03, 11, 0, 0));
  qm_op(b, make_op(0x0B, 10, 11, 0)); /* SWAP */
  qm_op(b, make_op(0x09, 12, 12, 0));
  qm_op(b, make_op(0x00, 1, 0, 0));
  qm_op(b, make_op(0x12, 1, 0, 0));
  qm_op(b, make_op(0xFF, 1, 0, 0));
  CHECK(qm_err_count(b, 3) == 4, "bad ops %u", qm_err_count(b, 3));
  n = forward_all(b, ops, users, 32);
  CHECK(n == 3, "two-qubit ops forwarded %d", n);
  qm_frame(b, &fx, &fz);
  CHECK(fx == (1ull << 6 | 1ull << 7 | 1ull << 8 | 1ull << 11) &&
            fz == (1ull << 6 | 1ull << 7 | 1ull << 9 | 1ull << 10),
        "two-qubit Cliffords: x %llx z %llx", (unsigned long long)fx, (unsigned long long)fz);

  /* Z rotation with an X ahead, reset, measures */
  qm_reset(b);
  qm_op(b, make_op(0x01, 12, 0, 0));
  qm_op(b, make_op(0x0C, 12, 0, 0) | 0x5aull << 56); /* T, param passed */
  qm_op(b, make_op(0x0E, 12, 0, 0) | 0x10ull << 56); /* PHASE, x already cleared */
  qm_op(b, make_op(0x02, 2, 0, 0));
  qm_op(b, make_op(0x0F, 2, 0, 0));
  qm_op(b, make_op(0x10, 2, 0, 0));
  qm_op(b, make_op(0x11, 2, 0, 0));
  qm_op(b, make_op(0x0F, 2, 0, 0));
  n = forward_all(b, ops, users, 32);
  CHECK(n == 7, "rotation group forwarded %d", n);
  CHECK(ops[0] == make_op(0x01, 12, 0, 0) && users[0] == 1, "inserted X %016llx user %d",
        (unsigned long long)ops[0], users[0]);
  CHECK(ops[1] == (make_op(0x0C, 12, 0, 0) | 0x5aull << 56) && users[1] == 0, "T after X");
  CHECK(ops[2] == (make_op(0x0E, 12, 0, 0) | 0x10ull << 56) && users[2] == 0, "PHASE alone");
  qm_frame(b, &fx, &fz);
  CHECK(fx == 0 && fz == 0, "after rotations and reset: x %llx z %llx", (unsigned long long)fx,
        (unsigned long long)fz);
  for (int i = 0; i < 3; i++) qm_outcome(b, 0);
  CHECK(qm_meas_next(b, &data) && data == (0x9u | 2u << 8 | 0u << 16), "MZ flip: %08x", data);
  CHECK(qm_meas_next(b, &data) && data == (0xDu | 2u << 8 | 1u << 16), "MX flip: %08x", data);
  CHECK(qm_meas_next(b, &data) && data == (0x0u | 2u << 8 | 2u << 16), "MZ after reset: %08x",
        data);
  CHECK(!qm_meas_next(b, &data), "three outcomes");

  /* effective stamps: out of order takes the previous stamp */
  qm_reset(b);
  qm_op(b, make_op(0x04, 0, 0, 0));
  qm_op(b, make_op(0x04, 0, 0, 0xfffffff0u)); /* before 0 in serial order */
  CHECK(qm_err_count(b, 5) == 1 && qm_err_count(b, 4) == 0, "stamp %u late %u",
        qm_err_count(b, 5), qm_err_count(b, 4));
  n = forward_all(b, ops, users, 32);
  CHECK(n == 2 && ops[1] == make_op(0x04, 0, 0, 0) && users[1] == 0, "effective stamp forwarded");
  qm_op(b, make_op(0x04, 0, 0, 0x7fffffffu)); /* after 0 */
  CHECK(qm_err_count(b, 5) == 1, "serial order, not magnitude");
  qm_destroy(b);
}

/* CORRECTIONS IN STAMP ORDER, LATE OPS */
static void check_stamp_order(void)
{
  qm_block *b = qm_create(3);
  uint8_t outcomes[2 * QM_S_MAX];
  uint64_t op;
  uint64_t fx;
  uint64_t fz;
  int user;
  uint32_t data;
  int S = 4;

  /* an X error on qubit 0 before round 2 lights Z stabilizer 0 from round 2 on */
  qm_op(b, make_op(0x0F, 0, 0, 2));
  qm_op(b, make_op(0x0F, 0, 0, 3));
  qm_op(b, make_op(0x0C, 0, 0, 3));
  CHECK(qm_forward_next(b, &op, &user) && op == make_op(0x0F, 0, 0, 2), "first measure");
  CHECK(qm_forward_next(b, &op, &user) && op == make_op(0x0F, 0, 0, 3), "second measure");
  CHECK(!qm_forward_next(b, &op, &user), "rotation waits for its round");
  qm_outcome(b, 0);
  qm_outcome(b, 0);

  memset(outcomes, 0, sizeof(outcomes));
  for (int r = 0; r < 6; r++) {
    if (r == 2) outcomes[S + 0] = 1;
    beat(b, outcomes, (r == 0 ? F_FIRST : 0) | F_X | F_Z);
    CHECK(!qm_meas_next(b, &data), "outcome before round %d committed", r);
  }
  CHECK(qm_frontier(b, QM_TYPE_Z) == 3 && qm_frontier(b, QM_TYPE_X) == 1, "frontiers %u %u",
        qm_frontier(b, QM_TYPE_Z), qm_frontier(b, QM_TYPE_X));

  beat(b, outcomes, F_X | F_Z); /* round 6 commits X rounds 1 to 3 */
  CHECK(qm_meas_next(b, &data) && data == (0u | 0u << 16), "stamped 2: before round 2's row, %08x",
        data);
  CHECK(qm_meas_next(b, &data) && data == (0x9u | 1u << 16), "stamped 3: after round 2's row, %08x",
        data);
  CHECK(qm_forward_next(b, &op, &user) && op == make_op(0x01, 0, 0, 3) && user == 1,
        "X inserted ahead of the rotation");
  CHECK(qm_forward_next(b, &op, &user) && op == make_op(0x0C, 0, 0, 3) && user == 0, "rotation");
  qm_frame(b, &fx, &fz);
  CHECK(fx == 0 && fz == 0, "rotation cleared x: %llx", (unsigned long long)fx);

  /* a stamp out of order is raised to the previous one, which is on time */
  qm_op(b, make_op(0x0F, 1, 0, 9));
  qm_op(b, make_op(0x04, 1, 0, 1));
  CHECK(qm_err_count(b, 4) == 0 && qm_err_count(b, 5) == 1, "raised stamp is not late");
  CHECK(qm_forward_next(b, &op, &user) && user == 0, "measure stamped 9");
  CHECK(qm_forward_next(b, &op, &user) && op == make_op(0x04, 1, 0, 9) && user == 0,
        "stamp raised to 9");
  qm_destroy(b);

  b = qm_create(3);
  for (int r = 0; r < 3; r++) beat(b, outcomes, (r == 0 ? F_FIRST : 0) | F_X | F_Z);
  qm_op(b, make_op(0x01, 5, 0, 1));
  qm_op(b, make_op(0x10, 5, 0, 1));
  CHECK(qm_err_count(b, 4) == 2, "late ops counted, Pauli too");
  CHECK(qm_forward_next(b, &op, &user) && user == 2 && op == make_op(0x10, 5, 0, 1),
        "late bit on the forwarded op");
  qm_outcome(b, 1);
  CHECK(qm_meas_next(b, &data) && data == (0x3u | 1u << 2 | 5u << 8), "late measure ran at once %08x",
        data);
  qm_op(b, make_op(0x0F, 5, 0, 3)); /* stamp equal to ROUND: on time */
  CHECK(qm_err_count(b, 4) == 2, "stamp equal to the next round is on time");
  qm_destroy(b);
}

/* PAIRING AND DISCARD */
static void check_pairing(void)
{
  qm_block *b = qm_create(5);
  uint64_t op;
  int user;
  uint32_t data;
  int n;

  qm_op(b, make_op(0x0F, 0, 0, 0));
  qm_op(b, make_op(0x10, 1, 0, 0));
  qm_outcome(b, 1);
  CHECK(qm_err_count(b, 6) == 1, "outcome before any slot is unpaired");
  n = 0;
  while (qm_forward_next(b, &op, &user)) n++;
  CHECK(n == 2, "two measures forwarded");
  qm_outcome(b, 1);
  qm_outcome(b, 0);
  qm_outcome(b, 1);
  CHECK(qm_err_count(b, 6) == 2, "third outcome unpaired");
  CHECK(qm_meas_next(b, &data) && data == 0x3u, "first pair %08x", data);
  CHECK(qm_meas_next(b, &data) && data == (0x4u | 1u << 8 | 1u << 16), "second pair %08x", data);

  /* clear with slots waiting */
  for (int i = 0; i < 3; i++) qm_op(b, make_op(0x0F, 3, 0, 0));
  n = 0;
  while (qm_forward_next(b, &op, &user)) n++;
  CHECK(n == 3, "three measures before the clear");
  qm_outcome(b, 1);
  qm_clear(b);
  CHECK(!qm_meas_next(b, &data), "paired outcome behind the clear dropped");
  qm_op(b, make_op(0x10, 4, 0, 0));
  CHECK(qm_forward_next(b, &op, &user), "measure after the clear");
  qm_outcome(b, 1);
  qm_outcome(b, 0);
  CHECK(qm_discards(b) == 2 && !qm_meas_next(b, &data), "two outcomes discarded");
  qm_outcome(b, 0);
  CHECK(qm_meas_next(b, &data) && data == (0x4u | 4u << 8), "sequence restarts at 0: %08x", data);
  CHECK(qm_err_count(b, 6) == 2, "discards are not errors");

  /* a full flip queue stops the forward pointer at a measure */
  for (int i = 0; i < 65; i++) qm_op(b, make_op(0x0F, i & 63, 0, 0));
  n = 0;
  while (qm_forward_next(b, &op, &user)) n++;
  CHECK(n == 64, "forwarded %d measures into 64 slots", n);
  qm_outcome(b, 0);
  CHECK(qm_forward_next(b, &op, &user) && op == make_op(0x0F, 0, 0, 0), "slot freed by a pair");
  for (int i = 0; i < 64; i++) qm_outcome(b, 0);
  n = 0;
  while (qm_meas_next(b, &data)) {
    CHECK((data >> 16) == (uint32_t)(n + 1), "sequence %u at %d", data >> 16, n);
    n++;
  }
  CHECK(n == 65, "%d outcomes out", n);

  /* reset ends the discard count */
  qm_op(b, make_op(0x0F, 0, 0, 0));
  qm_forward_next(b, &op, &user);
  qm_reset(b);
  qm_outcome(b, 0);
  CHECK(qm_discards(b) == 0 && qm_err_count(b, 6) == 1, "reset: no discards");
  qm_destroy(b);
}

/* CLEAR IN MID-STREAM */
static void check_clear(void)
{
  qm_block *b = qm_create(3);
  uint8_t outcomes[2 * QM_S_MAX];
  uint64_t fx;
  uint64_t fz;
  uint32_t round;
  uint8_t bits[QM_NDATA_MAX];

  memset(outcomes, 0, sizeof(outcomes));
  outcomes[0] = 1;
  for (int r = 0; r < 4; r++) beat(b, outcomes, (r == 0 ? F_FIRST : 0) | F_X | F_Z);
  qm_op(b, make_op(0x01, 7, 0, 0));
  qm_op(b, make_op(0x04, 7, 0, 9));
  qm_clear(b);
  qm_frame(b, &fx, &fz);
  CHECK(fx == 0 && fz == 0 && qm_frontier(b, 0) == 4 && qm_frontier(b, 1) == 4,
        "clear: frame and frontiers");
  CHECK(!qm_commit_next(b, 0, &round, bits) && !qm_forward_next(b, (uint64_t *)&fx, (int *)&round),
        "clear: queues empty");
  beat(b, outcomes, F_X | F_Z);
  CHECK(qm_err_count(b, 0) == 1, "clear drops the open stream");
  qm_op(b, make_op(0x04, 0, 0, 1));
  CHECK(qm_err_count(b, 5) == 0 && qm_err_count(b, 4) == 2, "previous stamp cleared");
  CHECK(qm_round_next(b) == 5 && qm_rounds(b) == 5, "round counter kept");
  qm_destroy(b);
}

int qm_selftest(int level)
{
  failures = 0;
  check_geometry();
  check_hand_windows();
  check_random_windows(level ? 20000 : 2000);
  check_memory(3, level ? 40 : 5, 9, 600);
  check_memory(5, level ? 20 : 3, 15, 600);
  check_memory(7, level ? 6 : 2, 21, 400);
  check_memory(5, level ? 10 : 2, 31, 2500);
  check_stream_edges();
  check_frame_rules();
  check_stamp_order();
  check_pairing();
  check_clear();
  return failures;
}
