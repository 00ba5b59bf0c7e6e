#include "../../sw/jrb_regs.h"

/* Values of the register header in the order of header_expected in tb.sv. */
static const unsigned header_values[] = {
    JRB_ID,
    JRB_VERSION,
    JRB_CTRL,
    JRB_STATUS,
    JRB_ERR,
    JRB_IRQ_STATUS,
    JRB_IRQ_MASK,
    JRB_JOB_MODE,
    JRB_JOB_ILV,
    JRB_JOB_QMAP,
    JRB_JOB_NLEN,
    JRB_JOB_NSEQ,
    JRB_JOB_SHOTS,
    JRB_JOB_SEED_LO,
    JRB_JOB_SEED_HI,
    JRB_JOB_LEN(0),
    JRB_JOB_LEN(15),
    JRB_DUR_X90,
    JRB_DUR_X180,
    JRB_DUR_CZ,
    JRB_RO_DELAY,
    JRB_RO_BEATS,
    JRB_REP_DELAY,
    JRB_SETTLE,
    JRB_NCO_FTW(0),
    JRB_NCO_FTW(7),
    JRB_NCO_PHASE(0),
    JRB_NCO_PHASE(7),
    JRB_DISC_COEF(0),
    JRB_DISC_COEF(7),
    JRB_DISC_THRESH(0),
    JRB_DISC_THRESH(7),
    JRB_LATE_OPS,
    JRB_AWG_STALLS,
    JRB_ADC_MISSING,
    JRB_MISSED_READOUTS,
    JRB_RO_I_LO(0),
    JRB_RO_I_HI(7),
    JRB_RO_Q_LO(3),
    JRB_RO_Q_HI(7),
    JRB_WEIGHT(0, 0),
    JRB_WEIGHT(7, 1023),
    JRB_ID_VALUE,
    JRB_VERSION_VALUE,
    JRB_JOB_QMAP_RESET,
    JRB_DUR_X90_RESET,
    JRB_DUR_X180_RESET,
    JRB_DUR_CZ_RESET,
    JRB_RO_DELAY_RESET,
    JRB_RO_BEATS_RESET,
    JRB_REP_DELAY_RESET,
    JRB_SETTLE_RESET,
    JRB_PUT(JRB_CTRL_PUSH, 1),
    JRB_PUT(JRB_CTRL_ABORT, 1),
    JRB_PUT(JRB_STATUS_BUSY, 1),
    JRB_PUT(JRB_STATUS_QUEUED, 7),
    JRB_PUT(JRB_STATUS_ABORTING, 1),
    JRB_PUT(JRB_ERR_DESC, 1),
    JRB_PUT(JRB_ERR_OVERFLOW, 1),
    JRB_PUT(JRB_ERR_BUSY, 1),
    JRB_PUT(JRB_ERR_RANGE, 1),
    JRB_PUT(JRB_ERR_ADDR, 1),
    JRB_PUT(JRB_ERR_LATE, 1),
    JRB_PUT(JRB_ERR_MISSED, 1),
    JRB_PUT(JRB_ERR_SATURATE, 1),
    JRB_PUT(JRB_ERR_ADC, 1),
    JRB_PUT(JRB_JOB_MODE_MODE, 3),
    JRB_PUT(JRB_JOB_MODE_ILV_EN, 1),
    JRB_PUT(JRB_JOB_MODE_RESET_EN, 1),
    JRB_PUT(JRB_JOB_MODE_JOB_ID, 0xFF),
    JRB_PUT(JRB_JOB_MODE_MASK, 0xFF),
};

/* C linkage when a simulator builds this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

int jrb_tb_header_count(void) { return (int)(sizeof header_values / sizeof header_values[0]); }

unsigned jrb_tb_header_value(int i) { return header_values[i]; }

#ifdef __cplusplus
}
#endif
