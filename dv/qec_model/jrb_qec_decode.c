#include <stdlib.h>
#include <string.h>

#include "jrb_qec_model_int.h"

/* WINDOW GRAPH */
typedef struct {
  int rows;
  int nv;
  int nedge;
  int time_base;
  int down_base;
  int up_base;
  int16_t nbr[QM_NV_MAX][QM_SLOTS];  /* vertex, QM_NBR_BOUNDARY or QM_NBR_ABSENT */
  int16_t edge[QM_NV_MAX][QM_SLOTS];
  int16_t boundary_list[QM_NV_MAX];  /* vertices with a boundary slot */
  int nboundary;
} window_graph;

static window_graph *graph_cache[QM_D_MAX + 1][2][QM_W_MAX + 1][2][2];

static void graph_build(window_graph *wg, const qm_geom *g, int type, int rows, int down_edge,
                        int up_edge)
{
  int S = g->s;

  memset(wg, 0, sizeof(*wg));
  wg->rows = rows;
  wg->nv = rows * S;
  wg->time_base = rows * g->ndata;
  wg->down_base = wg->time_base + (rows - 1) * S;
  wg->up_base = wg->down_base + S;
  wg->nedge = wg->up_base + S;

  for (int r = 0; r < rows; r++)
    for (int s = 0; s < S; s++) {
      int v = r * S + s;
      int has_boundary = 0;

      for (int slot = 0; slot < QM_SLOTS; slot++) {
        wg->nbr[v][slot] = QM_NBR_ABSENT;
        wg->edge[v][slot] = -1;
      }

      /* data-qubit slots */
      for (int k = 0; k < 4; k++) {
        int q = g->stab_qubit[type][s][k];
        int other = g->slot_nbr[type][s][k];

        if (q < 0) continue;
        wg->edge[v][k] = (int16_t)(r * g->ndata + q);
        if (other == QM_NBR_BOUNDARY) {
          wg->nbr[v][k] = QM_NBR_BOUNDARY;
          has_boundary = 1;
        } else {
          wg->nbr[v][k] = (int16_t)(r * S + other);
        }
      }

      /* down */
      if (r > 0) {
        wg->nbr[v][QM_SLOT_DOWN] = (int16_t)(v - S);
        wg->edge[v][QM_SLOT_DOWN] = (int16_t)(wg->time_base + (r - 1) * S + s);
      } else if (down_edge) {
        wg->nbr[v][QM_SLOT_DOWN] = QM_NBR_BOUNDARY;
        wg->edge[v][QM_SLOT_DOWN] = (int16_t)(wg->down_base + s);
        has_boundary = 1;
      }

      /* up */
      if (r < rows - 1) {
        wg->nbr[v][QM_SLOT_UP] = (int16_t)(v + S);
        wg->edge[v][QM_SLOT_UP] = (int16_t)(wg->time_base + r * S + s);
      } else if (up_edge) {
        wg->nbr[v][QM_SLOT_UP] = QM_NBR_BOUNDARY;
        wg->edge[v][QM_SLOT_UP] = (int16_t)(wg->up_base + s);
        has_boundary = 1;
      }

      if (has_boundary) wg->boundary_list[wg->nboundary++] = (int16_t)v;
    }
}

static const window_graph *graph_get(const qm_geom *g, int type, int rows, int down_edge,
                                     int up_edge)
{
  window_graph **slot = &graph_cache[g->d][type][rows][down_edge][up_edge];

  if (!*slot) {
    window_graph *wg = (window_graph *)malloc(sizeof(*wg));

    if (!wg) return 0;
    graph_build(wg, g, type, rows, down_edge, up_edge);
    *slot = wg;
  }
  return *slot;
}

/* UNION-FIND OVER THE FULL EDGES */
static int uf_find(int16_t *up, int v)
{
  while (up[v] != v) {
    up[v] = up[up[v]];
    v = up[v];
  }
  return v;
}

static void uf_union(int16_t *up, int a, int b)
{
  a = uf_find(up, a);
  b = uf_find(up, b);
  if (a == b) return;
  if (a < b) up[b] = (int16_t)a;
  else up[a] = (int16_t)b;
}

/* RELAX TO THE FIXED POINT
 * Every vertex ends with the smallest id of its full-edge component. A vertex
 * takes that id one step after any neighbor holds it, so it arrives in
 * breadth-first order from the vertices that held it at the start of the pass,
 * and its parent is the lowest slot whose neighbor is one level closer. This
 * gives exactly the ids and parents of the synchronous steps. Only live
 * vertices (a defect or a grown edge) can change, so the work is kept to them. */
static void relax(const window_graph *wg, const uint8_t *state, const int16_t *live, int nlive,
                  int *id, int8_t *parent)
{
  int boundary = wg->nv;
  int16_t up[QM_NV_MAX + 1];
  int min_id[QM_NV_MAX + 1];
  int16_t level[QM_NV_MAX];
  int16_t list_a[QM_NV_MAX];
  int16_t list_b[QM_NV_MAX];
  int16_t *cur = list_a;
  int16_t *next = list_b;
  int ncur = 0;
  int boundary_source = 1;

  /* components */
  up[boundary] = (int16_t)boundary;
  min_id[boundary] = 1 << 30;
  for (int i = 0; i < nlive; i++) {
    up[live[i]] = live[i];
    min_id[live[i]] = 1 << 30;
  }
  for (int i = 0; i < nlive; i++) {
    int v = live[i];

    for (int slot = 0; slot < QM_SLOTS; slot++) {
      int n = wg->nbr[v][slot];

      if (n == QM_NBR_ABSENT || state[wg->edge[v][slot]] < 2) continue;
      if (n == QM_NBR_BOUNDARY) uf_union(up, v, boundary);
      else if (n > v) uf_union(up, v, n);
    }
  }
  min_id[uf_find(up, boundary)] = 0;
  for (int i = 0; i < nlive; i++) {
    int v = live[i];
    int root = uf_find(up, v);

    if (id[v] < min_id[root]) min_id[root] = id[v];
  }

  /* sources hold the component's id already */
  for (int i = 0; i < nlive; i++) {
    int v = live[i];

    if (id[v] == min_id[uf_find(up, v)]) {
      level[v] = 0;
      cur[ncur++] = (int16_t)v;
    } else {
      level[v] = -1;
    }
  }

  for (int depth = 0; ncur > 0 || boundary_source; depth++) {
    int nnext = 0;

    for (int i = 0; i < ncur; i++) {
      int u = cur[i];

      for (int slot = 0; slot < QM_SLOTS; slot++) {
        int n = wg->nbr[u][slot];

        if (n < 0 || state[wg->edge[u][slot]] < 2 || level[n] >= 0) continue;
        level[n] = (int16_t)(depth + 1);
        next[nnext++] = (int16_t)n;
      }
    }
    if (boundary_source) {
      for (int i = 0; i < nlive; i++) {
        int v = live[i];

        if (level[v] >= 0) continue;
        for (int slot = 0; slot < QM_SLOTS; slot++)
          if (wg->nbr[v][slot] == QM_NBR_BOUNDARY && state[wg->edge[v][slot]] == 2) {
            level[v] = 1;
            next[nnext++] = (int16_t)v;
            break;
          }
      }
      boundary_source = 0;
    }

    /* lowest slot one level closer */
    for (int i = 0; i < nnext; i++) {
      int v = next[i];

      for (int slot = 0; slot < QM_SLOTS; slot++) {
        int n = wg->nbr[v][slot];

        if (n == QM_NBR_ABSENT || state[wg->edge[v][slot]] < 2) continue;
        if (n == QM_NBR_BOUNDARY ? depth == 0 : level[n] == depth) {
          parent[v] = (int8_t)slot;
          break;
        }
      }
      id[v] = min_id[uf_find(up, v)];
    }

    int16_t *swap = cur;
    cur = next;
    next = swap;
    ncur = nnext;
  }
}

/* PARITY AND ACTIVITY ON THE TREE */
static int evaluate(const window_graph *wg, const uint8_t *defect, const int8_t *parent,
                    const int16_t *live, int nlive, uint8_t *parity, uint8_t *active)
{
  int16_t depth[QM_NV_MAX];
  int16_t order[QM_NV_MAX];
  int16_t count[QM_NV_MAX + 1];
  int16_t stack[QM_NV_MAX];
  int any = 0;

  for (int i = 0; i < nlive; i++) depth[live[i]] = -1;
  for (int i = 0; i < nlive; i++) {
    int n = 0;
    int u = live[i];

    while (depth[u] < 0) {
      int p = parent[u];
      int up_vertex = p < 0 ? -1 : wg->nbr[u][p];

      if (up_vertex < 0) {
        depth[u] = 0;
        break;
      }
      stack[n++] = (int16_t)u;
      u = up_vertex;
    }
    while (n > 0) {
      int w = stack[--n];

      depth[w] = (int16_t)(depth[u] + 1);
      u = w;
    }
  }

  /* counting sort by depth */
  memset(count, 0, sizeof(count[0]) * (size_t)(nlive + 1));
  for (int i = 0; i < nlive; i++) count[depth[live[i]] + 1]++;
  for (int i = 1; i <= nlive; i++) count[i] += count[i - 1];
  for (int i = 0; i < nlive; i++) order[count[depth[live[i]]]++] = live[i];

  /* parities, deepest first */
  for (int i = 0; i < nlive; i++) parity[live[i]] = defect[live[i]];
  for (int i = nlive - 1; i >= 0; i--) {
    int v = order[i];
    int p = parent[v];

    if (p >= 0 && wg->nbr[v][p] >= 0) parity[wg->nbr[v][p]] ^= parity[v];
  }

  /* activities, roots first */
  for (int i = 0; i < nlive; i++) {
    int v = order[i];
    int p = parent[v];

    if (p < 0) active[v] = parity[v];
    else if (wg->nbr[v][p] == QM_NBR_BOUNDARY) active[v] = 0;
    else active[v] = active[wg->nbr[v][p]];
    any |= active[v];
  }
  return any;
}

/* ONE WINDOW */
int qm_decode_window_full(int d, int type, int rows, int down_edge, int up_edge,
                          const uint8_t *defects, uint8_t *corr, uint8_t *carry,
                          qm_window_result *result)
{
  const qm_geom *g = qm_geom_get(d);
  const window_graph *wg;
  uint8_t state[QM_EDGE_MAX];
  uint8_t in_corr[QM_EDGE_MAX];
  uint8_t defect[QM_NV_MAX];
  uint8_t parity[QM_NV_MAX];
  uint8_t active[QM_NV_MAX];
  uint8_t is_live[QM_NV_MAX];
  int16_t live[QM_NV_MAX];
  int id[QM_NV_MAX];
  int8_t parent[QM_NV_MAX];
  int nlive = 0;
  int passes = 0;
  int nv;

  if (!g || type < 0 || type > 1 || rows < 1 || rows > 2 * d) return -1;
  down_edge = down_edge != 0;
  up_edge = up_edge != 0;
  wg = graph_get(g, type, rows, down_edge, up_edge);
  if (!wg) return -1;
  nv = wg->nv;

  /* load */
  for (int v = 0; v < nv; v++) {
    defect[v] = defects[v] & 1;
    is_live[v] = defect[v];
    if (defect[v]) live[nlive++] = (int16_t)v;
    id[v] = v + 1;
    parent[v] = -1;
    parity[v] = 0;
  }
  memset(state, 0, (size_t)wg->nedge);
  memset(in_corr, 0, (size_t)wg->nedge);

  if (nlive == 0) {
    passes = 1;
  } else {
    int grown_full = 0;

    for (;;) {
      passes++;
      if (grown_full) relax(wg, state, live, nlive, id, parent);
      if (!evaluate(wg, defect, parent, live, nlive, parity, active)) break;

      /* growth */
      grown_full = 0;
      for (int i = 0, n0 = nlive; i < n0; i++) {
        int v = live[i];

        if (!active[v]) continue;
        for (int slot = 0; slot < QM_SLOTS; slot++) {
          int e = wg->edge[v][slot];
          int n = wg->nbr[v][slot];

          if (e < 0 || state[e] == 2) continue;
          if (++state[e] == 2) grown_full = 1;
          if (n >= 0 && !is_live[n]) {
            is_live[n] = 1;
            active[n] = 0;
            live[nlive++] = (int16_t)n;
          }
        }
      }
    }

    /* odd children's parent edges */
    for (int i = 0; i < nlive; i++) {
      int v = live[i];

      if (parent[v] >= 0 && parity[v]) in_corr[wg->edge[v][parent[v]]] = 1;
    }
  }

  /* outputs */
  if (corr) memcpy(corr, in_corr, (size_t)(rows * g->ndata));
  if (carry) {
    int C = d;

    for (int s = 0; s < g->s; s++)
      carry[s] = rows > C ? in_corr[wg->time_base + (C - 1) * g->s + s] : 0;
  }
  if (result) {
    result->rows = rows;
    result->nedge = wg->nedge;
    result->time_base = wg->time_base;
    result->down_base = wg->down_base;
    result->up_base = wg->up_base;
    result->passes = passes;
    for (int v = 0; v < nv; v++) {
      result->parent[v] = parent[v];
      result->parity[v] = parity[v];
    }
    memcpy(result->in_corr, in_corr, (size_t)wg->nedge);
  }
  return passes;
}

int qm_decode_window_type(int d, int type, int rows, int down_edge, int up_edge,
                          const uint8_t *defects, uint8_t *corr, uint8_t *carry)
{
  return qm_decode_window_full(d, type, rows, down_edge, up_edge, defects, corr, carry, 0);
}

int qm_decode_window(int d, int rows, int down_edge, int up_edge, const uint8_t *defects,
                     uint8_t *corr, uint8_t *carry)
{
  return qm_decode_window_full(d, QM_TYPE_X, rows, down_edge, up_edge, defects, corr, carry, 0);
}
