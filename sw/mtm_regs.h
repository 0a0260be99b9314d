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
#define MTM_REG_VERSION       0x02Cu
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
#define MTM_REG_COMMIT        0x094u
#define MTM_REG_ERRLOG_STATUS 0x0A0u
#define MTM_REG_ERRLOG_DATA   0x0A4u
#define MTM_REG_SCRUB_CORRECTED     0x0A8u
#define MTM_REG_SCRUB_UNCORRECTABLE 0x0ACu
#define MTM_REG_AUDIT_STATUS  0x0B0u
#define MTM_REG_AUDIT_HELD    0x0B4u
#define MTM_REG_INTEG_CFG     0x0B8u
#define MTM_REG_ECC_INJECT    0x0BCu

#define MTM_ID_VALUE 0x4D544D01u

/* VERSION: release 1.0 reads MTM_VERSION_1_0, a build before it reads 0.9 */
#define MTM_VERSION_MAJOR_SHIFT 8
#define MTM_VERSION_MAJOR_MASK  0xFF00u
#define MTM_VERSION_MINOR_MASK  0x00FFu
#define MTM_VERSION_1_0         0x0100u
#define MTM_VERSION_PRERELEASE  0x0009u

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
#define MTM_IRQ_ERRLOG          (1u << 6)
#define MTM_IRQ_ERRLOG_OVERFLOW (1u << 7)
#define MTM_IRQ_AUDIT           (1u << 8)
#define MTM_IRQ_QUARANTINE      (1u << 9)
#define MTM_IRQ_SNAPSHOT        (1u << 10)
#define MTM_IRQ_COMMIT          (1u << 11)
#define MTM_IRQ_ALL             0xFFFu

/* COMMIT */
#define MTM_COMMIT_START        (1u << 0)
#define MTM_COMMIT_PENDING      (1u << 0)
#define MTM_COMMIT_ACTIVE_BANK  (1u << 1)

/* ERRLOG_STATUS and ERRLOG_DATA */
#define MTM_ERRLOG_COUNT_MASK   0x1Fu
#define MTM_ERRLOG_OVERFLOW     (1u << 8)
#define MTM_ERRLOG_VALID        (1u << 31)
#define MTM_ERRLOG_RAM_SHIFT    28
#define MTM_ERRLOG_RAM_MASK     0x30000000u
#define MTM_ERRLOG_KIND_SHIFT   24
#define MTM_ERRLOG_KIND_MASK    0x03000000u
#define MTM_ERRLOG_INDEX_MASK   0x0000FFFFu
#define MTM_ERR_RAM_LINK        0u
#define MTM_ERR_RAM_RECORD      1u
#define MTM_ERR_RAM_ENTRY       2u
#define MTM_ERR_RAM_AUDIT       3u
#define MTM_ERR_KIND_CORRECTED  0u
#define MTM_ERR_KIND_UNCORRECTABLE 1u
#define MTM_ERR_KIND_FATAL      2u
#define MTM_ERR_KIND_AUDIT      3u

/* AUDIT_STATUS */
#define MTM_AUDIT_FREE_MASK     0xFFFFu
#define MTM_AUDIT_MISMATCH      (1u << 30)
#define MTM_AUDIT_DONE          (1u << 31)

/* INTEG_CFG */
#define MTM_INTEG_SCRUB_EN      (1u << 0)
#define MTM_INTEG_AUDIT_EN      (1u << 1)

/* ECC_INJECT */
#define MTM_INJECT_RAM_MASK     0x3u
#define MTM_INJECT_RAM_LINK     0u
#define MTM_INJECT_RAM_RECORD   1u
#define MTM_INJECT_RAM_ENTRY    2u
#define MTM_INJECT_DOUBLE       (1u << 4)
#define MTM_INJECT_ARM          (1u << 8)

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
#define MTM_OP_SNAPSHOT         4u
#define MTM_OP_SNAPSHOT_CLEAR   5u

/* Tables */
#define MTM_TBL_ADMIT_QUEUE     1u
#define MTM_TBL_BEAM_CAP        2u
#define MTM_TBL_SCHED_QUEUE     3u
#define MTM_TBL_QUEUE_STATE     4u
#define MTM_TBL_SCHED_BEAM      5u
#define MTM_TBL_SHAPE_BEAM      6u
#define MTM_TBL_SHAPE_QUEUE     7u
#define MTM_TBL_SHAPE_LINK      8u
#define MTM_TBL_GROUP           9u
#define MTM_TBL_WRED            10u
#define MTM_TBL_POLICER         11u
#define MTM_TBL_STATS_QUEUE     12u
#define MTM_TBL_STATS_BEAM      13u

/* Fields of ADMIT_QUEUE */
#define MTM_FLD_AQ_RESERVED     0u
#define MTM_FLD_AQ_USAGE        1u
#define MTM_FLD_AQ_CHARGED      2u
#define MTM_FLD_AQ_PROFILE      3u
#define MTM_FLD_AQ_AVERAGE      4u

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

/* Fields of SCHED_BEAM */
#define MTM_FLD_SB_WEIGHT       0u
#define MTM_FLD_SB_DEFICIT      1u

/* Fields of SHAPE_BEAM */
#define MTM_FLD_SHB_CIR         0u
#define MTM_FLD_SHB_PIR         1u
#define MTM_FLD_SHB_CBS         2u
#define MTM_FLD_SHB_PBS         3u
#define MTM_FLD_SHB_CIR_TOKENS  4u
#define MTM_FLD_SHB_PIR_TOKENS  5u

/* Fields of SHAPE_QUEUE */
#define MTM_FLD_SHQ_RATE        0u
#define MTM_FLD_SHQ_DEPTH       1u
#define MTM_FLD_SHQ_TOKENS      2u

/* Fields of SHAPE_LINK */
#define MTM_FLD_SHL_RATE        0u
#define MTM_FLD_SHL_DEPTH       1u
#define MTM_FLD_SHL_TOKENS      2u

/* Rates are bytes per clock in 4.20 fixed point, buckets have 20 fraction bits */
#define MTM_RATE_FRAC_BITS      20
#define MTM_RATE_MASK           0xFFFFFFu
#define MTM_DEPTH_MASK          0xFFFFFFu

/* Fields of GROUP */
#define MTM_FLD_GR_MASK         0u

/* Fields of WRED: four per color c, then the shift of the set */
#define MTM_FLD_WR_MIN          0u
#define MTM_FLD_WR_MAX          1u
#define MTM_FLD_WR_SLOPE        2u
#define MTM_FLD_WR_ECN          3u
#define MTM_FLD_WR(color, field) (4u * (unsigned)(color) + (unsigned)(field))
#define MTM_FLD_WR_SHIFT        12u

/* Fields of POLICER */
#define MTM_FLD_PO_CIR          0u
#define MTM_FLD_PO_PIR          1u
#define MTM_FLD_PO_CBS          2u
#define MTM_FLD_PO_PBS          3u
#define MTM_FLD_PO_MODE         4u
#define MTM_FLD_PO_TC           5u
#define MTM_FLD_PO_TP           6u
#define MTM_PO_MODE_AWARE       (1u << 0)
#define MTM_PO_MODE_DROP_RED    (1u << 1)

/* Fields of STATS_QUEUE and STATS_BEAM, the counters of a snapshot */
#define MTM_CNT_ENQ_PKTS        0u
#define MTM_CNT_ENQ_BYTES       1u
#define MTM_CNT_SENT_PKTS       2u
#define MTM_CNT_SENT_BYTES      3u
#define MTM_CNT_MARKED          4u
#define MTM_CNT_DROP_BASE       5u
#define MTM_CNT_DROP(reason, color) \
    (MTM_CNT_DROP_BASE + 3u * (unsigned)(reason) + (unsigned)(color))
#define MTM_CNT_PER_ENTRY       26u

/* Colors */
#define MTM_COLOR_GREEN         0u
#define MTM_COLOR_YELLOW        1u
#define MTM_COLOR_RED           2u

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
