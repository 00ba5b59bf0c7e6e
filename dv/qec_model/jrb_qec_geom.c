#include <string.h>

#include "jrb_qec_model_int.h"

static qm_geom geom_table[QM_D_MAX + 1];
static int geom_ready[QM_D_MAX + 1];

static int holds_stab(int d, int type, int x, int y)
{
  int odd = (x + y) & 1;

  if (type == QM_TYPE_X) return odd && x != 0 && x != d;
  return !odd && y != 0 && y != d;
}

static void geom_build(qm_geom *g, int d)
{
  memset(g, 0, sizeof(*g));
  g->d = d;
  g->s = (d * d - 1) / 2;
  g->ndata = d * d;

  for (int type = 0; type < 2; type++) {
    int count = 0;

    for (int s = 0; s < QM_S_MAX; s++)
      for (int k = 0; k < 4; k++) {
        g->stab_qubit[type][s][k] = -1;
        g->slot_nbr[type][s][k] = QM_NBR_ABSENT;
      }
    for (int q = 0; q < QM_NDATA_MAX; q++) g->qubit_stab[type][q][0] = g->qubit_stab[type][q][1] = -1;

    /* stabilizers in row-major order of position */
    for (int y = 0; y <= d; y++)
      for (int x = 0; x <= d; x++) {
        int n = 0;

        if (!holds_stab(d, type, x, y)) continue;

        /* corners in ascending qubit order */
        for (int di = -1; di <= 0; di++)
          for (int dj = -1; dj <= 0; dj++) {
            int i = y + di;
            int j = x + dj;

            if (i < 0 || i >= d || j < 0 || j >= d) continue;
            g->stab_qubit[type][count][n++] = i * d + j;
          }
        g->weight[type][count] = n;
        count++;
      }

    /* stabilizers of each qubit, ascending */
    for (int s = 0; s < g->s; s++)
      for (int k = 0; k < g->weight[type][s]; k++) {
        int q = g->stab_qubit[type][s][k];
        int *slot = g->qubit_stab[type][q];

        if (slot[0] < 0) slot[0] = s;
        else slot[1] = s;
      }

    /* same-row edge of each data slot */
    for (int s = 0; s < g->s; s++)
      for (int k = 0; k < g->weight[type][s]; k++) {
        int q = g->stab_qubit[type][s][k];
        int a = g->qubit_stab[type][q][0];
        int b = g->qubit_stab[type][q][1];

        if (b < 0) g->slot_nbr[type][s][k] = QM_NBR_BOUNDARY;
        else g->slot_nbr[type][s][k] = (a == s) ? b : a;
      }
  }
}

const qm_geom *qm_geom_get(int d)
{
  if (d != 3 && d != 5 && d != 7) return 0;
  if (!geom_ready[d]) {
    geom_build(&geom_table[d], d);
    geom_ready[d] = 1;
  }
  return &geom_table[d];
}

int qm_stab_count(int d)
{
  const qm_geom *g = qm_geom_get(d);

  return g ? g->s : 0;
}

int qm_stab_qubit(int d, int type, int s, int k)
{
  const qm_geom *g = qm_geom_get(d);

  if (!g || type < 0 || type > 1 || s < 0 || s >= g->s || k < 0 || k > 3) return -1;
  return g->stab_qubit[type][s][k];
}

int qm_qubit_stab(int d, int type, int q, int k)
{
  const qm_geom *g = qm_geom_get(d);

  if (!g || type < 0 || type > 1 || q < 0 || q >= g->ndata || k < 0 || k > 1) return -1;
  return g->qubit_stab[type][q][k];
}
