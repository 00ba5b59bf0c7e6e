#ifndef JRB_MODEL_INT_H
#define JRB_MODEL_INT_H

#include <stdint.h>

#include "jrb_model.h"

/* AWG op codes */
enum { OP_NOP = 0, OP_X90 = 1, OP_Y90 = 2, OP_X180 = 3, OP_CZ = 4, OP_MEAS = 5 };

/* Two-qubit tableau, single-qubit Cliffords sit on qubit 1 with qubit 2 idle */
typedef struct {
  uint8_t col[4];  /* images of X1, Z1, X2, Z2 */
  uint8_t sign;    /* r1 in bit 0 */
} tab_t;

/* One native op of a qubit's list */
typedef struct {
  uint8_t op;
  uint8_t vz;
} nat_t;

/* TABLEAU ALGEBRA */
tab_t tab_identity(void);
tab_t tab_compose(const tab_t *a, const tab_t *b);   /* a b, b applied first */
int tab_equal(const tab_t *a, const tab_t *b);
int tab_symplectic(const tab_t *a);
tab_t tab_native(int op, int qubit);                   /* X90, Y90, X180 or CZ; qubit 0 or 1 */
tab_t tab_rz(int quarter_turns, int qubit);
tab_t tab_c1(int idx, int qubit);                      /* C(idx) on one qubit of the pair */
tab_t tab_pair(int a, int b);                          /* C(a) on qubit 1, C(b) on qubit 2 */
tab_t tab_c2(int idx);
int tab_c2_index(const tab_t *a);                      /* -1 if not symplectic */
int tab_pack(const tab_t *a);
tab_t tab_unpack(int packed);

/* NATIVE EXPANSION */
int c1_expand(int idx, int *pending, nat_t *out);      /* ops of C(idx) after a pending vz, returns count */
int c2_expand(int idx, int *pending, nat_t *out1, int *n1, nat_t *out2, int *n2); /* per-qubit lists, CZ in both */

#endif
