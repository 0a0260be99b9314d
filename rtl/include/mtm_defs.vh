// Malaga-TM shared definitions

`ifndef MTM_DEFS_VH
`define MTM_DEFS_VH

// Fixed widths
`define MTM_DATA_W 128
`define MTM_KEEP_W 16
`define MTM_LEN_W 14
`define MTM_MAX_PKT 9216
`define MTM_BUF_BYTES 256
`define MTM_BUF_BEATS 16
`define MTM_BEAT_BYTES 16
`define MTM_TIME_W 10
`define MTM_REFCNT_W 6
`define MTM_COLOR_W 2
`define MTM_AXI_ADDR_W 32
`define MTM_AXI_ID_W 4
`define MTM_AXIL_ADDR_W 12
`define MTM_BUF_COUNT_W 6

// Charge slots of the shaper that deq reserves, and the width of their return count
`define MTM_CHARGE_SLOTS 8
`define MTM_CHARGE_FREE_W 2

// Full-size parameter defaults
`define MTM_QUEUE_W 8
`define MTM_BEAM_W 5
`define MTM_BUF_W 15
`define MTM_REC_W 14
`define MTM_ENT_W 14
`define MTM_POLICER_W 9
`define MTM_GROUP_W 8

// Input TUSER fields
`define MTM_TUSER_IN_W 48
`define MTM_TU_QUEUE_LSB 0
`define MTM_TU_QUEUE_MSB 7
`define MTM_TU_BEAM_LSB 8
`define MTM_TU_BEAM_MSB 12
`define MTM_TU_POLICER_LSB 13
`define MTM_TU_POLICER_MSB 21
`define MTM_TU_POLICE_EN 22
`define MTM_TU_MCAST 23
`define MTM_TU_GROUP_LSB 24
`define MTM_TU_GROUP_MSB 31
`define MTM_TU_COLOR_LSB 32
`define MTM_TU_COLOR_MSB 33
`define MTM_TU_LEN_LSB 34
`define MTM_TU_LEN_MSB 47

// Output TUSER fields
`define MTM_TUSER_OUT_W 11
`define MTM_TO_ERROR 0
`define MTM_TO_COLOR_LSB 1
`define MTM_TO_COLOR_MSB 2
`define MTM_TO_QUEUE_LSB 3
`define MTM_TO_QUEUE_MSB 10
`define MTM_TDEST_W 5

// Colors
`define MTM_COLOR_GREEN 2'd0
`define MTM_COLOR_YELLOW 2'd1
`define MTM_COLOR_RED 2'd2

// AXI4 response codes
`define MTM_RESP_OKAY 2'b00
`define MTM_RESP_SLVERR 2'b10

// Drop reasons
`define MTM_DROP_W 3
`define MTM_DROP_POLICED 3'd0
`define MTM_DROP_WRED 3'd1
`define MTM_DROP_THRESHOLD 3'd2
`define MTM_DROP_EXHAUSTED 3'd3
`define MTM_DROP_AGE 3'd4
`define MTM_DROP_ERROR 3'd5
`define MTM_DROP_FLUSH 3'd6

// Record word: 57 data bits, 7 check bits
`define MTM_REC_DATA_W 57
`define MTM_REC_HEAD_LSB 0
`define MTM_REC_HEAD_MSB 14
`define MTM_REC_LEN_LSB 15
`define MTM_REC_LEN_MSB 28
`define MTM_REC_REFCNT_LSB 29
`define MTM_REC_REFCNT_MSB 34
`define MTM_REC_OWNER_LSB 35
`define MTM_REC_OWNER_MSB 42
`define MTM_REC_TIME_LSB 43
`define MTM_REC_TIME_MSB 52
`define MTM_REC_AGED 53
`define MTM_REC_POISON 54
`define MTM_REC_COLOR_LSB 55
`define MTM_REC_COLOR_MSB 56
`define MTM_REC_LINK_LSB 0
`define MTM_REC_LINK_MSB 13

// Entry word: 42 data bits, 7 check bits
`define MTM_ENT_DATA_W 42
`define MTM_ENT_NEXT_LSB 0
`define MTM_ENT_NEXT_MSB 13
`define MTM_ENT_NLEN_LSB 14
`define MTM_ENT_NLEN_MSB 27
`define MTM_ENT_NREC_LSB 28
`define MTM_ENT_NREC_MSB 41

// Link word: 15 data bits, 6 check bits
`define MTM_LINK_DATA_W 15

// Register map (byte addresses)
`define MTM_REG_ID 12'h000
`define MTM_REG_CTRL 12'h004
`define MTM_REG_STATUS 12'h008
`define MTM_REG_BUFFER_BASE 12'h00C
`define MTM_REG_AGE_LIMIT 12'h010
`define MTM_REG_TIME_TICK 12'h014
`define MTM_REG_ADMIT_CFG 12'h018
`define MTM_REG_LFSR_SEED 12'h01C
`define MTM_REG_IRQ_STATUS 12'h020
`define MTM_REG_IRQ_ENABLE 12'h024
`define MTM_REG_FREE_BUFFERS 12'h028
`define MTM_REG_VERSION 12'h02C
`define MTM_REG_SENT_PKTS_LO 12'h030
`define MTM_REG_SENT_PKTS_HI 12'h034
`define MTM_REG_SENT_BYTES_LO 12'h038
`define MTM_REG_SENT_BYTES_HI 12'h03C
`define MTM_REG_ENQ_PKTS_LO 12'h040
`define MTM_REG_ENQ_PKTS_HI 12'h044
`define MTM_REG_META_ERRORS 12'h048
`define MTM_REG_DROP_BASE 12'h050
`define MTM_REG_IND_CMD 12'h080
`define MTM_REG_IND_INDEX 12'h084
`define MTM_REG_IND_DATA0 12'h088
`define MTM_REG_IND_DATA1 12'h08C
`define MTM_REG_IND_RC 12'h090
`define MTM_REG_COMMIT 12'h094
`define MTM_REG_ERRLOG_STATUS 12'h0A0
`define MTM_REG_ERRLOG_DATA 12'h0A4
`define MTM_REG_SCRUB_CORRECTED 12'h0A8
`define MTM_REG_SCRUB_UNCORRECTABLE 12'h0AC
`define MTM_REG_AUDIT_STATUS 12'h0B0
`define MTM_REG_AUDIT_HELD 12'h0B4
`define MTM_REG_INTEG_CFG 12'h0B8
`define MTM_REG_ECC_INJECT 12'h0BC

`define MTM_ID_VALUE 32'h4D544D01

// CTRL and STATUS bits
`define MTM_CTRL_SOFT_RESET 1
`define MTM_STATUS_INIT_DONE 0
`define MTM_STATUS_RESETTING 1
`define MTM_STATUS_FATAL 2

// Interrupt sources
`define MTM_IRQ_W 12
`define MTM_IRQ_INIT_DONE 0
`define MTM_IRQ_META_ERROR 1
`define MTM_IRQ_FATAL 2
`define MTM_IRQ_ECC_SINGLE 3
`define MTM_IRQ_ECC_DOUBLE 4
`define MTM_IRQ_CMD_DONE 5
`define MTM_IRQ_ERRLOG 6
`define MTM_IRQ_ERRLOG_OVERFLOW 7
`define MTM_IRQ_AUDIT 8
`define MTM_IRQ_QUARANTINE 9
`define MTM_IRQ_SNAPSHOT 10
`define MTM_IRQ_COMMIT 11

// Indirect command register fields
`define MTM_IND_OP_LSB 0
`define MTM_IND_OP_MSB 3
`define MTM_IND_TABLE_LSB 8
`define MTM_IND_TABLE_MSB 11
`define MTM_IND_FIELD_LSB 16
`define MTM_IND_FIELD_MSB 23
`define MTM_IND_RC_PENDING 31

// Indirect operations
`define MTM_OP_W 4
`define MTM_OP_READ 4'd0
`define MTM_OP_WRITE 4'd1
`define MTM_OP_FLUSH 4'd2
`define MTM_OP_RESUME 4'd3
`define MTM_OP_SNAPSHOT 4'd4
`define MTM_OP_SNAPSHOT_CLEAR 4'd5

// Indirect tables
`define MTM_TABLE_W 4
`define MTM_TBL_ADMIT_QUEUE 4'd1
`define MTM_TBL_BEAM_CAP 4'd2
`define MTM_TBL_SCHED_QUEUE 4'd3
`define MTM_TBL_QUEUE_STATE 4'd4
`define MTM_TBL_SCHED_BEAM 4'd5
`define MTM_TBL_SHAPE_BEAM 4'd6
`define MTM_TBL_SHAPE_QUEUE 4'd7
`define MTM_TBL_SHAPE_LINK 4'd8
`define MTM_TBL_GROUP 4'd9
`define MTM_TBL_WRED 4'd10
`define MTM_TBL_POLICER 4'd11
`define MTM_TBL_STATS_QUEUE 4'd12
`define MTM_TBL_STATS_BEAM 4'd13

// Table owners, the bit of each owner in the host request vectors
`define MTM_OWNERS 6
`define MTM_OWNER_ADMIT 0
`define MTM_OWNER_SCHED 1
`define MTM_OWNER_QMAN 2
`define MTM_OWNER_SHAPE 3
`define MTM_OWNER_INTAKE 4
`define MTM_OWNER_STATS 5

// Indirect fields
`define MTM_FIELD_W 8
`define MTM_FLD_AQ_RESERVED 8'd0
`define MTM_FLD_AQ_USAGE 8'd1
`define MTM_FLD_AQ_CHARGED 8'd2
`define MTM_FLD_AQ_PROFILE 8'd3
`define MTM_FLD_AQ_AVERAGE 8'd4
`define MTM_FLD_BC_CAP 8'd0
`define MTM_FLD_BC_USAGE 8'd1
`define MTM_FLD_SQ_QUANTUM 8'd0
`define MTM_FLD_SQ_DEFICIT 8'd1
`define MTM_FLD_QS_PACKETS 8'd0
`define MTM_FLD_QS_BYTES 8'd1
`define MTM_FLD_QS_FLAGS 8'd2
`define MTM_FLD_SB_WEIGHT 8'd0
`define MTM_FLD_SB_DEFICIT 8'd1
`define MTM_FLD_SHB_CIR 8'd0
`define MTM_FLD_SHB_PIR 8'd1
`define MTM_FLD_SHB_CBS 8'd2
`define MTM_FLD_SHB_PBS 8'd3
`define MTM_FLD_SHB_CIR_TOKENS 8'd4
`define MTM_FLD_SHB_PIR_TOKENS 8'd5
`define MTM_FLD_SHQ_RATE 8'd0
`define MTM_FLD_SHQ_DEPTH 8'd1
`define MTM_FLD_SHQ_TOKENS 8'd2
`define MTM_FLD_SHL_RATE 8'd0
`define MTM_FLD_SHL_DEPTH 8'd1
`define MTM_FLD_SHL_TOKENS 8'd2
`define MTM_FLD_GR_MASK 8'd0
`define MTM_FLD_WR_MIN 8'd0
`define MTM_FLD_WR_MAX 8'd1
`define MTM_FLD_WR_SLOPE 8'd2
`define MTM_FLD_WR_ECN 8'd3
`define MTM_FLD_WR_SHIFT 8'd12
`define MTM_FLD_PO_CIR 8'd0
`define MTM_FLD_PO_PIR 8'd1
`define MTM_FLD_PO_CBS 8'd2
`define MTM_FLD_PO_PBS 8'd3
`define MTM_FLD_PO_MODE 8'd4
`define MTM_FLD_PO_TC 8'd5
`define MTM_FLD_PO_TP 8'd6

// Policer mode bits
`define MTM_PO_MODE_AWARE 0
`define MTM_PO_MODE_DROP_RED 1

// Return codes
`define MTM_RC_W 4
`define MTM_RC_OK 4'd0
`define MTM_RC_BUSY 4'd1
`define MTM_RC_BAD_TABLE 4'd2
`define MTM_RC_BAD_INDEX 4'd3
`define MTM_RC_BAD_OP 4'd4
`define MTM_RC_BAD_FIELD 4'd5


// Queue flags as read through QUEUE_STATE.FLAGS
`define MTM_QFLAG_FLUSH 0
`define MTM_QFLAG_QUARANTINE 1

// Queue events from qman to sched
`define MTM_QEV_W 2
`define MTM_QEV_APPEND 2'd0
`define MTM_QEV_POP_DONE 2'd1
`define MTM_QEV_POP_MISS 2'd2

// Shaper rates, buckets and decisions
`define MTM_RATE_W 24
`define MTM_RATE_FRAC 20
`define MTM_DEPTH_W 24
`define MTM_TOKEN_W 45
`define MTM_WEIGHT_W 16
`define MTM_QUANTUM_W 16
`define MTM_CIR_FLOOR 9216

// Statistics counters, the field of each in STATS_QUEUE and STATS_BEAM
`define MTM_CNT_W 64
`define MTM_CNT_PER_ENTRY 26
`define MTM_CNT_ENQ_PKTS 0
`define MTM_CNT_ENQ_BYTES 1
`define MTM_CNT_SENT_PKTS 2
`define MTM_CNT_SENT_BYTES 3
`define MTM_CNT_MARKED 4
`define MTM_CNT_DROP_BASE 5

// Statistics events: one per copy, with its queue, color and length
`define MTM_EV_W 3
`define MTM_EV_ENQ 3'd0
`define MTM_EV_SENT 3'd1
`define MTM_EV_DROP 3'd2
`define MTM_EV_ENQ_MARKED 3'd3

// Error log entries
`define MTM_ERR_RAM_W 2
`define MTM_ERR_RAM_LINK 2'd0
`define MTM_ERR_RAM_RECORD 2'd1
`define MTM_ERR_RAM_ENTRY 2'd2
`define MTM_ERR_RAM_AUDIT 2'd3
`define MTM_ERR_KIND_W 2
`define MTM_ERR_KIND_CORRECTED 2'd0
`define MTM_ERR_KIND_UNCORRECTABLE 2'd1
`define MTM_ERR_KIND_FATAL 2'd2
`define MTM_ERR_KIND_AUDIT 2'd3

`endif
