#ifndef JRB_QEC_MODEL_H
#define JRB_QEC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define QM_TYPE_X 0
#define QM_TYPE_Z 1
#define QM_D_MAX 7
#define QM_S_MAX 24
#define QM_NDATA_MAX 49
#define QM_W_MAX 14

/* GEOMETRY */
int qm_stab_count(int d);
int qm_stab_qubit(int d, int type, int s, int k); /* k-th data qubit, ascending; -1 past weight */
int qm_qubit_stab(int d, int type, int q, int k); /* k-th stabilizer holding q, ascending; -1 none */

/* ONE WINDOW
 * defects[r*S + s] for rows 0..rows-1, carried flips already in row 0.
 * corr[r*d*d + q] is set when the data-qubit edge of q in row r is in the
 * correction; carry[s] when the stabilizer edge between rows C-1 and C is
 * (zero when rows <= C). Returns the number of passes. */
int qm_decode_window(int d, int rows, int down_edge, int up_edge, const uint8_t *defects,
                     uint8_t *corr, uint8_t *carry);
/* The edges of slots 0 to 3 depend on the stabilizer type, and the call above
 * has none: it decodes on the X-type graph. This one takes the type. */
int qm_decode_window_type(int d, int type, int rows, int down_edge, int up_edge,
                          const uint8_t *defects, uint8_t *corr, uint8_t *carry);

/* THE BLOCK
 * Events are given in the order of the port handshakes, and within one cycle
 * in this order: ops, syndrome beats, ops first presented on m_axis_op,
 * raw outcomes. */
typedef struct qm_block qm_block;

/* CHOICES WHERE THE RULES ARE OPEN
 * Every window runs, commits and moves the frontier within the call that
 * applies its last record, and the frame unit then runs as far as its rules
 * allow. A normal window therefore starts as soon as W layers are present, so
 * a deferred mark never lands on layer W-1 here.
 *
 * A correction row waits while an op sits at the frame pointer whose stamp is
 * not after the row's round, even when the forward pointer has not yet passed
 * that op. Rows are applied freely only when no op is queued there.
 *
 * The X inserted ahead of a late Z rotation carries TUSER's inserted bit
 * alone. The rotation itself carries the late bit.
 *
 * A slot leaves the flip queue as soon as it pairs with an outcome. The block
 * holds a pair until m_axis_meas takes it, so the block may stop at a measure
 * for a full flip queue where the model does not, never the other way round.
 *
 * A clear drops the rows, windows, op beats and corrected outcomes not yet
 * read, so read each when the block pushes or first presents it. A clear moves
 * both frontiers past every stream already closed, which then counts as done.
 * The stream it drops open never counts.
 *
 * Outcomes dropped by the discard counter are not checked for a waiting slot,
 * so they never count as ERR_UNPAIRED.
 *
 * The late rule and ERR_LATE apply to Paulis too, though they are never
 * forwarded.
 *
 * WHERE THE MODEL IS NOT EXACT
 * A late op runs without waiting for the corrections of rounds before its
 * stamp, and those committed after it are applied behind it. The model keeps
 * to the same rules, so it still agrees with the block, but from a late op on
 * its frame and flips no longer describe the intended circuit. */

qm_block *qm_create(int d);
void qm_destroy(qm_block *block);
void qm_reset(qm_block *block);
void qm_clear(qm_block *block);
void qm_config(qm_block *block, int random_x, int random_z);

/* one accepted syndrome beat, outcomes[0..2S-1] as the TDATA bits */
void qm_syndrome(qm_block *block, const uint8_t *outcomes, int first, int final, int perfect,
                 int x_valid, int z_valid);

/* committed correction rows of one type, in push order: 1 and the row, or 0 */
int qm_commit_next(qm_block *block, int type, uint32_t *round, uint8_t *bits);
/* the same windows as qm_decode_window saw them: 1 and the window, or 0 */
int qm_window_next(qm_block *block, int type, int *rows, int *down_edge, int *up_edge,
                   uint8_t *defects, int *passes);
uint32_t qm_frontier(qm_block *block, int type);
uint32_t qm_round_next(qm_block *block);

/* one accepted op, TDATA as received */
void qm_op(qm_block *block, uint64_t op);
/* next beat the block must present on m_axis_op: 1 with TDATA and TUSER, or 0
 * when the model cannot know it yet. A measure popped here reserves its slot. */
int qm_forward_next(qm_block *block, uint64_t *op, int *user);

/* one accepted raw outcome */
void qm_outcome(qm_block *block, int raw);
/* next corrected outcome beat: 1 with TDATA, or 0 */
int qm_meas_next(qm_block *block, uint32_t *data);

void qm_frame(qm_block *block, uint64_t *x_bits, uint64_t *z_bits);
uint32_t qm_err_count(qm_block *block, int err);
uint32_t qm_discards(qm_block *block);
uint32_t qm_defects(qm_block *block, int type);
uint32_t qm_weight(qm_block *block, int type);
uint32_t qm_windows(qm_block *block, int type);

/* CTRL.COUNTERS, ROUNDS, and the streams whose closing round both frontiers
 * have passed (each sets STREAM_DONE) */
void qm_zero_counters(qm_block *block);
uint32_t qm_rounds(qm_block *block);
uint32_t qm_streams_done(qm_block *block);

#ifdef __cplusplus
}
#endif

#endif
