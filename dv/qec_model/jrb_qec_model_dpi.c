#include <stdint.h>
#include <string.h>

#include "jrb_qec_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Packed bit vectors arrive as arrays of 32-bit words, bit 0 first (svBitVecVal). */
#define DPI_DEFECT_WORDS 11
#define DPI_CORR_WORDS 22

static void unpack_bits(const uint32_t *words, uint8_t *bits, int count)
{
  for (int i = 0; i < count; i++) bits[i] = (uint8_t)((words[i / 32] >> (i % 32)) & 1u);
}

static void pack_bits(const uint8_t *bits, int count, uint32_t *words, int nwords)
{
  memset(words, 0, sizeof(uint32_t) * (size_t)nwords);
  for (int i = 0; i < count; i++)
    if (bits[i]) words[i / 32] |= 1u << (i % 32);
}

/* WINDOW DECODE */
int qm_dpi_decode_window_type(int d, int type, int rows, int down_edge, int up_edge,
                              const uint32_t *defects, uint32_t *corr, uint32_t *carry)
{
  uint8_t defect_bits[QM_W_MAX * QM_S_MAX];
  uint8_t corr_bits[QM_W_MAX * QM_NDATA_MAX];
  uint8_t carry_bits[QM_S_MAX];
  int s = qm_stab_count(d);
  int passes;

  memset(corr_bits, 0, sizeof(corr_bits));
  memset(carry_bits, 0, sizeof(carry_bits));
  if (s == 0 || rows < 1 || rows > 2 * d) {
    pack_bits(corr_bits, 0, corr, DPI_CORR_WORDS);
    pack_bits(carry_bits, 0, carry, 1);
    return -1;
  }
  unpack_bits(defects, defect_bits, rows * s);
  passes = qm_decode_window_type(d, type, rows, down_edge, up_edge, defect_bits, corr_bits,
                                 carry_bits);
  pack_bits(corr_bits, rows * d * d, corr, DPI_CORR_WORDS);
  pack_bits(carry_bits, s, carry, 1);
  return passes;
}

int qm_dpi_decode_window(int d, int rows, int down_edge, int up_edge, const uint32_t *defects,
                         uint32_t *corr, uint32_t *carry)
{
  return qm_dpi_decode_window_type(d, QM_TYPE_X, rows, down_edge, up_edge, defects, corr, carry);
}

/* THE BLOCK */
void *qm_dpi_create(int d)
{
  return qm_create(d);
}

void qm_dpi_destroy(void *handle)
{
  qm_destroy((qm_block *)handle);
}

void qm_dpi_reset(void *handle)
{
  qm_reset((qm_block *)handle);
}

void qm_dpi_clear(void *handle)
{
  qm_clear((qm_block *)handle);
}

void qm_dpi_zero_counters(void *handle)
{
  qm_zero_counters((qm_block *)handle);
}

void qm_dpi_config(void *handle, int random_x, int random_z)
{
  qm_config((qm_block *)handle, random_x, random_z);
}

void qm_dpi_syndrome(void *handle, const uint32_t *outcomes, int first, int final, int perfect,
                     int x_valid, int z_valid)
{
  uint8_t bits[2 * QM_S_MAX];

  unpack_bits(outcomes, bits, 2 * QM_S_MAX);
  qm_syndrome((qm_block *)handle, bits, first, final, perfect, x_valid, z_valid);
}

int qm_dpi_commit_next(void *handle, int type, uint32_t *round, uint32_t *bits)
{
  uint8_t row[QM_NDATA_MAX];
  int got;

  memset(row, 0, sizeof(row));
  *round = 0;
  got = qm_commit_next((qm_block *)handle, type, round, row);
  pack_bits(row, QM_NDATA_MAX, bits, 2);
  return got;
}

int qm_dpi_window_next(void *handle, int type, int *rows, int *down_edge, int *up_edge,
                       uint32_t *defects, int *passes)
{
  uint8_t bits[QM_W_MAX * QM_S_MAX];
  int got;

  memset(bits, 0, sizeof(bits));
  *rows = *down_edge = *up_edge = *passes = 0;
  got = qm_window_next((qm_block *)handle, type, rows, down_edge, up_edge, bits, passes);
  pack_bits(bits, QM_W_MAX * QM_S_MAX, defects, DPI_DEFECT_WORDS);
  return got;
}

uint32_t qm_dpi_frontier(void *handle, int type)
{
  return qm_frontier((qm_block *)handle, type);
}

uint32_t qm_dpi_round_next(void *handle)
{
  return qm_round_next((qm_block *)handle);
}

void qm_dpi_op(void *handle, uint64_t op)
{
  qm_op((qm_block *)handle, op);
}

int qm_dpi_forward_next(void *handle, uint64_t *op, int *user)
{
  *op = 0;
  *user = 0;
  return qm_forward_next((qm_block *)handle, op, user);
}

void qm_dpi_outcome(void *handle, int raw)
{
  qm_outcome((qm_block *)handle, raw);
}

int qm_dpi_meas_next(void *handle, uint32_t *data)
{
  *data = 0;
  return qm_meas_next((qm_block *)handle, data);
}

void qm_dpi_frame(void *handle, uint64_t *x_bits, uint64_t *z_bits)
{
  qm_frame((qm_block *)handle, x_bits, z_bits);
}

uint32_t qm_dpi_err_count(void *handle, int err)
{
  return qm_err_count((qm_block *)handle, err);
}

uint32_t qm_dpi_discards(void *handle)
{
  return qm_discards((qm_block *)handle);
}

uint32_t qm_dpi_rounds(void *handle)
{
  return qm_rounds((qm_block *)handle);
}

uint32_t qm_dpi_streams_done(void *handle)
{
  return qm_streams_done((qm_block *)handle);
}

uint32_t qm_dpi_defects(void *handle, int type)
{
  return qm_defects((qm_block *)handle, type);
}

uint32_t qm_dpi_weight(void *handle, int type)
{
  return qm_weight((qm_block *)handle, type);
}

uint32_t qm_dpi_windows(void *handle, int type)
{
  return qm_windows((qm_block *)handle, type);
}

#ifdef __cplusplus
}
#endif
