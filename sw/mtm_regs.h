/* Malaga-TM register map */

#ifndef MTM_REGS_H
#define MTM_REGS_H

/* Register offsets */
#define MTM_REG_ID            0x000u
#define MTM_REG_CTRL          0x004u
#define MTM_REG_STATUS        0x008u
#define MTM_REG_BUFFER_BASE   0x00Cu
#define MTM_REG_AGE_LIMIT     0x010u
#define MTM_REG_TIME_TICK     0x014u
#define MTM_REG_ADMIT_CFG     0x018u
#define MTM_REG_LFSR_SEED     0x01Cu
#define MTM_REG_IRQ_STATUS    0x020u
#define MTM_REG_IRQ_ENABLE    0x024u
#define MTM_REG_FREE_BUFFERS  0x028u
#define MTM_REG_SENT_PKTS_LO  0x030u
#define MTM_REG_SENT_PKTS_HI  0x034u
#define MTM_REG_SENT_BYTES_LO 0x038u
#define MTM_REG_SENT_BYTES_HI 0x03Cu
#define MTM_REG_ENQ_PKTS_LO   0x040u
#define MTM_REG_ENQ_PKTS_HI   0x044u
#define MTM_REG_META_ERRORS   0x048u
#define MTM_REG_DROP_BASE     0x050u
#define MTM_REG_DROP(reason)  (MTM_REG_DROP_BASE + 4u * (unsigned)(reason))
#define MTM_REG_IND_CMD       0x080u
#define MTM_REG_IND_INDEX     0x084u
#define MTM_REG_IND_DATA0     0x088u
#define MTM_REG_IND_DATA1     0x08Cu
#define MTM_REG_IND_RC        0x090u

#define MTM_ID_VALUE 0x4D544D01u

/* CTRL and STATUS */
#define MTM_CTRL_SOFT_RESET     (1u << 1)
#define MTM_STATUS_INIT_DONE    (1u << 0)
#define MTM_STATUS_RESETTING    (1u << 1)
#define MTM_STATUS_FATAL        (1u << 2)

/* Configuration fields */
#define MTM_BUFFER_BASE_SHIFT   23
#define MTM_BUFFER_BASE_MASK    0xFF800000u
#define MTM_AGE_LIMIT_MASK      0x3FFu
#define MTM_TIME_TICK_MASK      0xFFFFu
#define MTM_ADMIT_CFG_ALPHA_MASK 0xFu
#define MTM_LFSR_SEED_MASK      0xFFFFu

/* Interrupt sources, in IRQ_STATUS and IRQ_ENABLE */
#define MTM_IRQ_INIT_DONE       (1u << 0)
#define MTM_IRQ_META_ERROR      (1u << 1)
#define MTM_IRQ_FATAL           (1u << 2)
#define MTM_IRQ_ECC_SINGLE      (1u << 3)
#define MTM_IRQ_ECC_DOUBLE      (1u << 4)
#define MTM_IRQ_CMD_DONE        (1u << 5)

/* Drop reasons, the index of the DROP counters */
#define MTM_DROP_POLICED        0u
#define MTM_DROP_WRED           1u
#define MTM_DROP_THRESHOLD      2u
#define MTM_DROP_EXHAUSTED      3u
#define MTM_DROP_AGE            4u
#define MTM_DROP_ERROR          5u
#define MTM_DROP_FLUSH          6u
#define MTM_DROP_REASONS        7u

/* Indirect command word */
#define MTM_IND_OP_SHIFT        0
#define MTM_IND_OP_MASK         0x0000000Fu
#define MTM_IND_TABLE_SHIFT     8
#define MTM_IND_TABLE_MASK      0x00000F00u
#define MTM_IND_FIELD_SHIFT     16
#define MTM_IND_FIELD_MASK      0x00FF0000u
#define MTM_IND_CMD(op, table, field) \
    ((((unsigned)(op) << MTM_IND_OP_SHIFT) & MTM_IND_OP_MASK) | \
     (((unsigned)(table) << MTM_IND_TABLE_SHIFT) & MTM_IND_TABLE_MASK) | \
     (((unsigned)(field) << MTM_IND_FIELD_SHIFT) & MTM_IND_FIELD_MASK))

#define MTM_IND_INDEX_MASK      0xFFFFu
#define MTM_IND_RC_PENDING      (1u << 31)
#define MTM_IND_RC_CODE_MASK    0xFu

/* Operations */
#define MTM_OP_READ             0u
#define MTM_OP_WRITE            1u
#define MTM_OP_FLUSH            2u
#define MTM_OP_RESUME           3u

/* Tables */
#define MTM_TBL_ADMIT_QUEUE     1u
#define MTM_TBL_BEAM_CAP        2u
#define MTM_TBL_SCHED_QUEUE     3u
#define MTM_TBL_QUEUE_STATE     4u

/* Fields of ADMIT_QUEUE */
#define MTM_FLD_AQ_RESERVED     0u
#define MTM_FLD_AQ_USAGE        1u
#define MTM_FLD_AQ_CHARGED      2u

/* Fields of BEAM_CAP */
#define MTM_FLD_BC_CAP          0u
#define MTM_FLD_BC_USAGE        1u

/* Fields of SCHED_QUEUE */
#define MTM_FLD_SQ_QUANTUM      0u
#define MTM_FLD_SQ_DEFICIT      1u

/* Fields of QUEUE_STATE */
#define MTM_FLD_QS_PACKETS      0u
#define MTM_FLD_QS_BYTES        1u
#define MTM_FLD_QS_FLAGS        2u
#define MTM_QFLAG_FLUSH         (1u << 0)
#define MTM_QFLAG_QUARANTINE    (1u << 1)

/* Return codes in IND_RC */
#define MTM_RC_OK               0u
#define MTM_RC_BUSY             1u
#define MTM_RC_BAD_TABLE        2u
#define MTM_RC_BAD_INDEX        3u
#define MTM_RC_BAD_OP           4u
#define MTM_RC_BAD_FIELD        5u

/* Output TUSER */
#define MTM_TUSER_OUT_ERROR     (1u << 0)
#define MTM_TUSER_OUT_COLOR_SHIFT 1
#define MTM_TUSER_OUT_COLOR_MASK  0x006u
#define MTM_TUSER_OUT_QUEUE_SHIFT 3
#define MTM_TUSER_OUT_QUEUE_MASK  0x7F8u

#endif /* MTM_REGS_H */
