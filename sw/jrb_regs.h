#ifndef JRB_REGS_H
#define JRB_REGS_H

/* FIELD ACCESS */
#define JRB_GET(value, field) (((value) >> field##_SHIFT) & field##_MASK)
#define JRB_PUT(field, x) (((x) & field##_MASK) << field##_SHIFT)

/* REGISTER OFFSETS */
#define JRB_ID                0x000u
#define JRB_VERSION           0x004u
#define JRB_CTRL              0x008u
#define JRB_STATUS            0x00Cu
#define JRB_ERR               0x010u
#define JRB_IRQ_STATUS        0x014u
#define JRB_IRQ_MASK          0x018u
#define JRB_JOB_MODE          0x020u
#define JRB_JOB_ILV           0x024u
#define JRB_JOB_QMAP          0x028u
#define JRB_JOB_NLEN          0x02Cu
#define JRB_JOB_NSEQ          0x030u
#define JRB_JOB_SHOTS         0x034u
#define JRB_JOB_SEED_LO       0x038u
#define JRB_JOB_SEED_HI       0x03Cu
#define JRB_JOB_LEN(i)        (0x040u + 4u * (i))
#define JRB_DUR_X90           0x100u
#define JRB_DUR_X180          0x104u
#define JRB_DUR_CZ            0x108u
#define JRB_RO_DELAY          0x10Cu
#define JRB_RO_BEATS          0x110u
#define JRB_REP_DELAY         0x114u
#define JRB_SETTLE            0x118u
#define JRB_NCO_FTW(q)        (0x120u + 4u * (q))
#define JRB_NCO_PHASE(q)      (0x140u + 4u * (q))
#define JRB_DISC_COEF(q)      (0x160u + 4u * (q))
#define JRB_DISC_THRESH(q)    (0x180u + 4u * (q))
#define JRB_LATE_OPS          0x200u
#define JRB_AWG_STALLS        0x204u
#define JRB_ADC_MISSING       0x208u
#define JRB_MISSED_READOUTS   0x20Cu
#define JRB_RO_I_LO(q)        (0x280u + 16u * (q))
#define JRB_RO_I_HI(q)        (0x284u + 16u * (q))
#define JRB_RO_Q_LO(q)        (0x288u + 16u * (q))
#define JRB_RO_Q_HI(q)        (0x28Cu + 16u * (q))
#define JRB_WEIGHT(q, n)      (0x8000u + 0x1000u * (q) + 4u * (n))

#define JRB_NUM_QUBITS        8u
#define JRB_NUM_LENGTHS       16u
#define JRB_WEIGHT_DEPTH      1024u

/* RESET VALUES */
#define JRB_ID_VALUE          0x4A524231u
#define JRB_VERSION_VALUE     0x00010000u
#define JRB_JOB_QMAP_RESET    0x00FAC688u
#define JRB_DUR_X90_RESET     8u
#define JRB_DUR_X180_RESET    8u
#define JRB_DUR_CZ_RESET      16u
#define JRB_RO_DELAY_RESET    64u
#define JRB_RO_BEATS_RESET    600u
#define JRB_REP_DELAY_RESET   166667u
#define JRB_SETTLE_RESET      100u

/* VERSION */
#define JRB_VERSION_MINOR_SHIFT 0
#define JRB_VERSION_MINOR_MASK  0xFFFFu
#define JRB_VERSION_MAJOR_SHIFT 16
#define JRB_VERSION_MAJOR_MASK  0xFFFFu

/* CTRL */
#define JRB_CTRL_PUSH_SHIFT   0
#define JRB_CTRL_PUSH_MASK    0x1u
#define JRB_CTRL_ABORT_SHIFT  1
#define JRB_CTRL_ABORT_MASK   0x1u

/* STATUS */
#define JRB_STATUS_BUSY_SHIFT     0
#define JRB_STATUS_BUSY_MASK      0x1u
#define JRB_STATUS_QUEUED_SHIFT   1
#define JRB_STATUS_QUEUED_MASK    0x7u
#define JRB_STATUS_ABORTING_SHIFT 4
#define JRB_STATUS_ABORTING_MASK  0x1u

/* ERR */
#define JRB_ERR_DESC_SHIFT      0
#define JRB_ERR_DESC_MASK       0x1u
#define JRB_ERR_OVERFLOW_SHIFT  1
#define JRB_ERR_OVERFLOW_MASK   0x1u
#define JRB_ERR_BUSY_SHIFT      2
#define JRB_ERR_BUSY_MASK       0x1u
#define JRB_ERR_RANGE_SHIFT     3
#define JRB_ERR_RANGE_MASK      0x1u
#define JRB_ERR_ADDR_SHIFT      4
#define JRB_ERR_ADDR_MASK       0x1u
#define JRB_ERR_LATE_SHIFT      5
#define JRB_ERR_LATE_MASK       0x1u
#define JRB_ERR_MISSED_SHIFT    6
#define JRB_ERR_MISSED_MASK     0x1u
#define JRB_ERR_SATURATE_SHIFT  7
#define JRB_ERR_SATURATE_MASK   0x1u
#define JRB_ERR_ADC_SHIFT       8
#define JRB_ERR_ADC_MASK        0x1u
#define JRB_ERR_ALL             0x1FFu

/* IRQ_STATUS AND IRQ_MASK */
#define JRB_IRQ_DONE_SHIFT      0
#define JRB_IRQ_DONE_MASK       0x1u
#define JRB_IRQ_ABORTED_SHIFT   1
#define JRB_IRQ_ABORTED_MASK    0x1u
#define JRB_IRQ_ERROR_SHIFT     2
#define JRB_IRQ_ERROR_MASK      0x1u
#define JRB_IRQ_ALL             0x7u

/* JOB_MODE */
#define JRB_JOB_MODE_MODE_SHIFT     0
#define JRB_JOB_MODE_MODE_MASK      0x3u
#define JRB_JOB_MODE_ILV_EN_SHIFT   2
#define JRB_JOB_MODE_ILV_EN_MASK    0x1u
#define JRB_JOB_MODE_RESET_EN_SHIFT 3
#define JRB_JOB_MODE_RESET_EN_MASK  0x1u
#define JRB_JOB_MODE_JOB_ID_SHIFT   8
#define JRB_JOB_MODE_JOB_ID_MASK    0xFFu
#define JRB_JOB_MODE_MASK_SHIFT     16
#define JRB_JOB_MODE_MASK_MASK      0xFFu

#define JRB_MODE_RB1      0u
#define JRB_MODE_RB2      1u
#define JRB_MODE_ASSIGN1  2u
#define JRB_MODE_ASSIGN2  3u

/* JOB_ILV, JOB_QMAP, JOB_NLEN, JOB_NSEQ, JOB_SHOTS, JOB_LEN */
#define JRB_JOB_ILV_IDX_SHIFT     0
#define JRB_JOB_ILV_IDX_MASK      0x3FFFu
#define JRB_JOB_QMAP_SHIFT(g)     (3u * (g))
#define JRB_JOB_QMAP_ENTRY_MASK   0x7u
#define JRB_JOB_NLEN_SHIFT        0
#define JRB_JOB_NLEN_MASK         0x1Fu
#define JRB_JOB_NSEQ_SHIFT        0
#define JRB_JOB_NSEQ_MASK         0x1FFu
#define JRB_JOB_SHOTS_SHIFT       0
#define JRB_JOB_SHOTS_MASK        0xFFFFu
#define JRB_JOB_LEN_SHIFT         0
#define JRB_JOB_LEN_MASK          0x1FFFu

/* CALIBRATION */
#define JRB_DUR_SHIFT             0
#define JRB_DUR_MASK              0xFFu
#define JRB_DUR_MIN               4u
#define JRB_DUR_MAX               255u
#define JRB_RO_DELAY_SHIFT        0
#define JRB_RO_DELAY_MASK         0xFFFFu
#define JRB_RO_BEATS_SHIFT        0
#define JRB_RO_BEATS_MASK         0x7FFu
#define JRB_RO_BEATS_MIN          1u
#define JRB_RO_BEATS_MAX          1024u
#define JRB_SETTLE_SHIFT          0
#define JRB_SETTLE_MASK           0xFFFFu
#define JRB_DISC_COEF_CI_SHIFT    0
#define JRB_DISC_COEF_CI_MASK     0xFFFFu
#define JRB_DISC_COEF_CQ_SHIFT    16
#define JRB_DISC_COEF_CQ_MASK     0xFFFFu

/* WEIGHT WORD */
#define JRB_WEIGHT_WI_SHIFT       0
#define JRB_WEIGHT_WI_MASK        0xFFFFu
#define JRB_WEIGHT_WQ_SHIFT       16
#define JRB_WEIGHT_WQ_MASK        0xFFFFu

/* AWG SLOT */
#define JRB_SLOT_SHIFT(q)         (8u * (q))
#define JRB_SLOT_OP_SHIFT         0
#define JRB_SLOT_OP_MASK          0x7u
#define JRB_SLOT_VZ_SHIFT         3
#define JRB_SLOT_VZ_MASK          0x3u
#define JRB_SLOT_PARTNER_SHIFT    5
#define JRB_SLOT_PARTNER_MASK     0x7u

#define JRB_OP_NOP   0u
#define JRB_OP_X90   1u
#define JRB_OP_Y90   2u
#define JRB_OP_X180  3u
#define JRB_OP_CZ    4u
#define JRB_OP_MEAS  5u

/* RESULT RECORDS, FIELDS OF 64-BIT BEATS */
#define JRB_REC_TYPE_SHIFT        60
#define JRB_REC_TYPE_MASK         0xFull
#define JRB_REC_JOB_ID_SHIFT      52
#define JRB_REC_JOB_ID_MASK       0xFFull
#define JRB_REC_GROUP_SHIFT       49
#define JRB_REC_GROUP_MASK        0x7ull
#define JRB_REC_ABORTED_SHIFT     48
#define JRB_REC_ABORTED_MASK      0x1ull

#define JRB_REC_BLOCK             1u
#define JRB_REC_ASSIGN            2u
#define JRB_REC_JOB_END           3u

#define JRB_REC_BLOCK_BEATS       2u
#define JRB_REC_ASSIGN1_BEATS     3u
#define JRB_REC_ASSIGN2_BEATS     7u
#define JRB_REC_JOB_END_BEATS     1u

/* block record, beat 0 */
#define JRB_BLK_SEQ_IDX_SHIFT     40
#define JRB_BLK_SEQ_IDX_MASK      0xFFull
#define JRB_BLK_LEN_IDX_SHIFT     36
#define JRB_BLK_LEN_IDX_MASK      0xFull
#define JRB_BLK_LENGTH_SHIFT      16
#define JRB_BLK_LENGTH_MASK       0x1FFFull
#define JRB_BLK_SHOTS_SHIFT       0
#define JRB_BLK_SHOTS_MASK        0xFFFFull
/* block record, beat 1 */
#define JRB_BLK_SURVIVED_SHIFT    48
#define JRB_BLK_SURVIVED_MASK     0xFFFFull
#define JRB_BLK_FAILED_SHIFT      32
#define JRB_BLK_FAILED_MASK       0xFFFFull
#define JRB_BLK_MISSED_SHIFT      16
#define JRB_BLK_MISSED_MASK       0xFFFFull

/* assignment record, beat 0, then counts from beat 1 */
#define JRB_ASG_MISSED_SHIFT      40
#define JRB_ASG_MISSED_MASK       0xFFull
#define JRB_ASG_COUNT_BITS        24u
#define JRB_ASG1_COUNTS           4u
#define JRB_ASG2_COUNTS           16u
#define JRB_ASG1_INDEX(j, read)   (2u * (j) + (read))
#define JRB_ASG2_INDEX(j, read)   (4u * (j) + (read))

/* job-end record */
#define JRB_END_STATUS_SHIFT      48
#define JRB_END_STATUS_MASK       0xFull
#define JRB_END_SHOTS_SHIFT       0
#define JRB_END_SHOTS_MASK        0xFFFFFFFFull

#define JRB_JOB_DONE              0u
#define JRB_JOB_ABORTED           1u

#endif
