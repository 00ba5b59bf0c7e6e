#ifndef JRB_QEC_REGS_H
#define JRB_QEC_REGS_H

/* FIELD ACCESS */
#define JRB_QEC_GET(value, field) (((value) >> field##_SHIFT) & field##_MASK)
#define JRB_QEC_PUT(field, x) (((x) & field##_MASK) << field##_SHIFT)

/* REGISTER OFFSETS */
#define JRB_QEC_ID              0x000u
#define JRB_QEC_CTRL            0x004u
#define JRB_QEC_CONFIG          0x008u
#define JRB_QEC_STATUS          0x00Cu
#define JRB_QEC_ERR             0x010u
#define JRB_QEC_EVENT           0x014u
#define JRB_QEC_IRQ_MASK        0x018u
#define JRB_QEC_ROUND           0x01Cu
#define JRB_QEC_OPQ_LEVEL       0x020u
#define JRB_QEC_FLIPQ_LEVEL     0x024u
#define JRB_QEC_OUTQ_LEVEL      0x028u
#define JRB_QEC_ERR_COUNT(i)    (0x040u + 4u * (i))
#define JRB_QEC_DISCARDS        0x060u
#define JRB_QEC_ROUNDS          0x064u
#define JRB_QEC_TYPE_BLOCK(t)   (0x080u + 0x20u * (t))
#define JRB_QEC_FRONTIER(t)     (JRB_QEC_TYPE_BLOCK(t) + 0x00u)
#define JRB_QEC_WINDOWS(t)      (JRB_QEC_TYPE_BLOCK(t) + 0x04u)
#define JRB_QEC_DEFECTS(t)      (JRB_QEC_TYPE_BLOCK(t) + 0x08u)
#define JRB_QEC_WEIGHT(t)       (JRB_QEC_TYPE_BLOCK(t) + 0x0Cu)
#define JRB_QEC_STALLS(t)       (JRB_QEC_TYPE_BLOCK(t) + 0x10u)
#define JRB_QEC_WINDOW_MAX(t)   (JRB_QEC_TYPE_BLOCK(t) + 0x14u)
#define JRB_QEC_FRONTIER_X      0x080u
#define JRB_QEC_WINDOWS_X       0x084u
#define JRB_QEC_DEFECTS_X       0x088u
#define JRB_QEC_WEIGHT_X        0x08Cu
#define JRB_QEC_STALLS_X        0x090u
#define JRB_QEC_WINDOW_MAX_X    0x094u
#define JRB_QEC_FRONTIER_Z      0x0A0u
#define JRB_QEC_WINDOWS_Z       0x0A4u
#define JRB_QEC_DEFECTS_Z       0x0A8u
#define JRB_QEC_WEIGHT_Z        0x0ACu
#define JRB_QEC_STALLS_Z        0x0B0u
#define JRB_QEC_WINDOW_MAX_Z    0x0B4u
#define JRB_QEC_FRAME_X_LO      0x100u
#define JRB_QEC_FRAME_X_HI      0x104u
#define JRB_QEC_FRAME_Z_LO      0x108u
#define JRB_QEC_FRAME_Z_HI      0x10Cu

/* STABILIZER TYPES */
#define JRB_QEC_TYPE_X          0u
#define JRB_QEC_TYPE_Z          1u

/* SIZES */
#define JRB_QEC_NUM_QUBITS      64u
#define JRB_QEC_NUM_ERRORS      7u
#define JRB_QEC_OPQ_DEPTH       64u
#define JRB_QEC_FLIPQ_DEPTH     64u
#define JRB_QEC_OUTQ_DEPTH      64u
#define JRB_QEC_CORRQ_DEPTH     16u

/* RESET VALUES */
#define JRB_QEC_CONFIG_RESET    0x1u

/* ID */
#define JRB_QEC_ID_D_SHIFT        0
#define JRB_QEC_ID_D_MASK         0xFFu
#define JRB_QEC_ID_VERSION_SHIFT  8
#define JRB_QEC_ID_VERSION_MASK   0xFFu
#define JRB_QEC_ID_MAGIC_SHIFT    16
#define JRB_QEC_ID_MAGIC_MASK     0xFFFFu
#define JRB_QEC_ID_MAGIC          0x5143u
#define JRB_QEC_ID_VERSION        1u

/* CTRL */
#define JRB_QEC_CTRL_CLEAR_SHIFT    0
#define JRB_QEC_CTRL_CLEAR_MASK     0x1u
#define JRB_QEC_CTRL_COUNTERS_SHIFT 1
#define JRB_QEC_CTRL_COUNTERS_MASK  0x1u

/* CONFIG */
#define JRB_QEC_CONFIG_RANDOM_X_SHIFT 0
#define JRB_QEC_CONFIG_RANDOM_X_MASK  0x1u
#define JRB_QEC_CONFIG_RANDOM_Z_SHIFT 1
#define JRB_QEC_CONFIG_RANDOM_Z_MASK  0x1u

/* STATUS */
#define JRB_QEC_STATUS_STREAM_OPEN_SHIFT 0
#define JRB_QEC_STATUS_STREAM_OPEN_MASK  0x1u
#define JRB_QEC_STATUS_X_BUSY_SHIFT      1
#define JRB_QEC_STATUS_X_BUSY_MASK       0x1u
#define JRB_QEC_STATUS_Z_BUSY_SHIFT      2
#define JRB_QEC_STATUS_Z_BUSY_MASK       0x1u

/* ERR BITS AND ERR_COUNT INDICES */
#define JRB_QEC_ERR_NO_STREAM   0u
#define JRB_QEC_ERR_PERFECT     1u
#define JRB_QEC_ERR_FIRST       2u
#define JRB_QEC_ERR_BAD_OP      3u
#define JRB_QEC_ERR_LATE        4u
#define JRB_QEC_ERR_STAMP       5u
#define JRB_QEC_ERR_UNPAIRED    6u
#define JRB_QEC_ERR_BIT(i)      (1u << (i))
#define JRB_QEC_ERR_ALL         0x7Fu

/* EVENT */
#define JRB_QEC_EVENT_STREAM_DONE_SHIFT 0
#define JRB_QEC_EVENT_STREAM_DONE_MASK  0x1u

/* IRQ_MASK */
#define JRB_QEC_IRQ_MASK_ERR_SHIFT         0
#define JRB_QEC_IRQ_MASK_ERR_MASK          0x7Fu
#define JRB_QEC_IRQ_MASK_STREAM_DONE_SHIFT 16
#define JRB_QEC_IRQ_MASK_STREAM_DONE_MASK  0x1u

/* LEVELS */
#define JRB_QEC_LEVEL_SHIFT     0
#define JRB_QEC_LEVEL_MASK      0x7Fu

/* WINDOW_MAX */
#define JRB_QEC_WINDOW_MAX_SHIFT 0
#define JRB_QEC_WINDOW_MAX_MASK  0xFFFFu

/* SYNDROME BEAT TUSER */
#define JRB_QEC_SYN_FIRST       0x01u
#define JRB_QEC_SYN_FINAL       0x02u
#define JRB_QEC_SYN_PERFECT     0x04u
#define JRB_QEC_SYN_X_VALID     0x08u
#define JRB_QEC_SYN_Z_VALID     0x10u

/* OP, FIELDS OF 64-BIT BEATS */
#define JRB_QEC_OP_STAMP_SHIFT  0
#define JRB_QEC_OP_STAMP_MASK   0xFFFFFFFFull
#define JRB_QEC_OP_CODE_SHIFT   32
#define JRB_QEC_OP_CODE_MASK    0xFFull
#define JRB_QEC_OP_QA_SHIFT     40
#define JRB_QEC_OP_QA_MASK      0x3Full
#define JRB_QEC_OP_QB_SHIFT     48
#define JRB_QEC_OP_QB_MASK      0x3Full
#define JRB_QEC_OP_PARAM_SHIFT  56
#define JRB_QEC_OP_PARAM_MASK   0xFFull

#define JRB_QEC_OPC_X           0x01u
#define JRB_QEC_OPC_Y           0x02u
#define JRB_QEC_OPC_Z           0x03u
#define JRB_QEC_OPC_H           0x04u
#define JRB_QEC_OPC_S           0x05u
#define JRB_QEC_OPC_SDG         0x06u
#define JRB_QEC_OPC_SX          0x07u
#define JRB_QEC_OPC_SXDG        0x08u
#define JRB_QEC_OPC_CNOT        0x09u
#define JRB_QEC_OPC_CZ          0x0Au
#define JRB_QEC_OPC_SWAP        0x0Bu
#define JRB_QEC_OPC_T           0x0Cu
#define JRB_QEC_OPC_TDG         0x0Du
#define JRB_QEC_OPC_PHASE       0x0Eu
#define JRB_QEC_OPC_MZ          0x0Fu
#define JRB_QEC_OPC_MX          0x10u
#define JRB_QEC_OPC_RESET       0x11u

/* OP OUTPUT TUSER */
#define JRB_QEC_OP_USER_INSERTED 0x1u
#define JRB_QEC_OP_USER_LATE     0x2u

/* CORRECTED OUTCOME */
#define JRB_QEC_MEAS_OUTCOME_SHIFT 0
#define JRB_QEC_MEAS_OUTCOME_MASK  0x1u
#define JRB_QEC_MEAS_RAW_SHIFT     1
#define JRB_QEC_MEAS_RAW_MASK      0x1u
#define JRB_QEC_MEAS_BASIS_SHIFT   2
#define JRB_QEC_MEAS_BASIS_MASK    0x1u
#define JRB_QEC_MEAS_FLIP_SHIFT    3
#define JRB_QEC_MEAS_FLIP_MASK     0x1u
#define JRB_QEC_MEAS_QUBIT_SHIFT   8
#define JRB_QEC_MEAS_QUBIT_MASK    0x3Fu
#define JRB_QEC_MEAS_SEQ_SHIFT     16
#define JRB_QEC_MEAS_SEQ_MASK      0xFFFFu

#endif
