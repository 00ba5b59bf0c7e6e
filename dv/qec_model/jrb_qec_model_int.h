#ifndef JRB_QEC_MODEL_INT_H
#define JRB_QEC_MODEL_INT_H

#include <stdint.h>

#include "jrb_qec_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define QM_NV_MAX (QM_W_MAX * QM_S_MAX)
#define QM_EDGE_MAX (QM_W_MAX * QM_NDATA_MAX + (QM_W_MAX - 1) * QM_S_MAX + 2 * QM_S_MAX)
#define QM_SLOTS 6
#define QM_SLOT_DOWN 4
#define QM_SLOT_UP 5

/* neighbor codes of a slot */
#define QM_NBR_BOUNDARY (-1)
#define QM_NBR_ABSENT (-2)

/* GEOMETRY OF ONE DISTANCE */
typedef struct {
  int d;
  int s;
  int ndata;
  int stab_qubit[2][QM_S_MAX][4];     /* -1 past the weight */
  int weight[2][QM_S_MAX];
  int qubit_stab[2][QM_NDATA_MAX][2]; /* -1 when none */
  int slot_nbr[2][QM_S_MAX][4];       /* same-row stabilizer across slot k, or QM_NBR_BOUNDARY / ABSENT */
} qm_geom;

const qm_geom *qm_geom_get(int d); /* NULL unless d is 3, 5 or 7 */

/* FULL RESULT OF ONE WINDOW
 * Edges are numbered: data edge of qubit q in row r at r*ndata + q, the
 * stabilizer edge between rows r and r+1 at time_base + r*S + s, the down
 * boundary edge of (0, s) at down_base + s, the up boundary edge of
 * (rows-1, s) at up_base + s. */
typedef struct {
  int rows;
  int nedge;
  int time_base;
  int down_base;
  int up_base;
  int passes;
  int16_t parent[QM_NV_MAX];  /* slot, or -1 for a root */
  uint8_t parity[QM_NV_MAX];
  uint8_t in_corr[QM_EDGE_MAX];
} qm_window_result;

int qm_selftest(int level); /* failures of the model's own checks */

int qm_decode_window_full(int d, int type, int rows, int down_edge, int up_edge,
                          const uint8_t *defects, uint8_t *corr, uint8_t *carry,
                          qm_window_result *result);

#ifdef __cplusplus
}
#endif

#endif
