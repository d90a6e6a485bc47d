#ifndef JTG_REGS_H
#define JTG_REGS_H

#define JTG_ID_VALUE 0x4A544701u
#define JTG_INC_RESET 0x00029AAAAAAAAAABull

/* global registers, byte addresses */
#define JTG_ID 0x0000u
#define JTG_PARAMS 0x0004u
#define JTG_STATUS 0x0008u
#define JTG_CONTROL 0x000Cu
#define JTG_START_TIME_LO 0x0010u
#define JTG_START_TIME_HI 0x0014u
#define JTG_STOP_TIME_LO 0x0018u
#define JTG_STOP_TIME_HI 0x001Cu
#define JTG_APPLY_TIME_LO 0x0020u
#define JTG_APPLY_TIME_HI 0x0024u
#define JTG_SNAP_TIME_LO 0x0028u
#define JTG_SNAP_TIME_HI 0x002Cu
#define JTG_TIME_LO 0x0030u
#define JTG_TIME_HI 0x0034u
#define JTG_EPOCH 0x0038u
#define JTG_RUN_CYCLE_LO 0x003Cu
#define JTG_RUN_CYCLE_HI 0x0040u
#define JTG_INC_FRAC 0x0044u
#define JTG_INC_INT 0x0048u
#define JTG_STEP_LO 0x004Cu
#define JTG_STEP_HI 0x0050u
#define JTG_ERR 0x0054u
#define JTG_ERR_MASK 0x0058u
#define JTG_IRQ_STATUS 0x005Cu
#define JTG_TBL_CMD 0x0060u
#define JTG_TBL_INDEX 0x0064u
#define JTG_TBL_DATA(word) (0x0080u + 4u * (word))
#define JTG_TBL_WORDS 16u

/* per-port registers */
#define JTG_PORT_BASE(port) (0x0100u + 0x40u * (port))
#define JTG_TX_CORR_LO(port) (JTG_PORT_BASE(port) + 0x00u)
#define JTG_TX_CORR_HI(port) (JTG_PORT_BASE(port) + 0x04u)
#define JTG_RX_CORR_LO(port) (JTG_PORT_BASE(port) + 0x08u)
#define JTG_RX_CORR_HI(port) (JTG_PORT_BASE(port) + 0x0Cu)
#define JTG_HIST_BASE_LO(port) (JTG_PORT_BASE(port) + 0x10u)
#define JTG_HIST_BASE_HI(port) (JTG_PORT_BASE(port) + 0x14u)
#define JTG_HIST_SHIFT(port) (JTG_PORT_BASE(port) + 0x18u)
#define JTG_DRAIN_TIME(port) (JTG_PORT_BASE(port) + 0x1Cu)
#define JTG_RESYNC(port) (JTG_PORT_BASE(port) + 0x20u)

/* per-channel registers */
#define JTG_CREDIT_INIT(port, ch) (0x0400u + 0x20u * (port) + 4u * (ch))
#define JTG_CREDIT_COUNT(port, ch) (0x0600u + 0x20u * (port) + 4u * (ch))
#define JTG_STARVE_TIMEOUT(port, ch) (0x0800u + 0x20u * (port) + 4u * (ch))

/* PARAMS */
#define JTG_PARAMS_NUM_PORTS_SHIFT 0
#define JTG_PARAMS_NUM_PORTS_MASK 0x000000FFu
#define JTG_PARAMS_FLOWS_PER_PORT_SHIFT 8
#define JTG_PARAMS_FLOWS_PER_PORT_MASK 0x00FFFF00u
#define JTG_PARAMS_WINDOW_SHIFT 24
#define JTG_PARAMS_WINDOW_MASK 0xFF000000u

/* STATUS */
#define JTG_STATUS_INIT_DONE (1u << 0)
#define JTG_STATUS_RUNNING (1u << 1)
#define JTG_STATUS_FLUSHING (1u << 2)
#define JTG_STATUS_START_ARMED (1u << 3)
#define JTG_STATUS_STOP_ARMED (1u << 4)
#define JTG_STATUS_APPLY_ARMED (1u << 5)
#define JTG_STATUS_SNAP_ARMED (1u << 6)
#define JTG_STATUS_SNAP_BUSY (1u << 7)
#define JTG_STATUS_CLEAR_BUSY (1u << 8)
#define JTG_STATUS_TABLE_BUSY (1u << 9)
#define JTG_STATUS_APPLY_BUSY (1u << 10)

/* CONTROL, write 1 */
#define JTG_CONTROL_ARM_START (1u << 0)
#define JTG_CONTROL_ARM_STOP (1u << 1)
#define JTG_CONTROL_ARM_APPLY (1u << 2)
#define JTG_CONTROL_ARM_SNAPSHOT (1u << 3)
#define JTG_CONTROL_CLEAR_STATS (1u << 4)
#define JTG_CONTROL_APPLY_STEP (1u << 5)

/* EPOCH, RUN_CYCLE_HI and the per-port fields */
#define JTG_EPOCH_MASK 0x000000FFu
#define JTG_RUN_CYCLE_HI_MASK 0x0000FFFFu
#define JTG_HIST_BASE_HI_MASK 0x000000FFu
#define JTG_HIST_SHIFT_MASK 0x0000003Fu
#define JTG_DRAIN_TIME_MASK 0x0000FFFFu
#define JTG_RESYNC_START (1u << 0)
#define JTG_RESYNC_PHASE_MASK 0x00000003u
#define JTG_RESYNC_PHASE_IDLE 0u
#define JTG_RESYNC_PHASE_STOP 1u
#define JTG_RESYNC_PHASE_DRAIN 2u
#define JTG_RESYNC_PHASE_LOAD 3u
#define JTG_CREDIT_MASK 0x00000FFFu
#define JTG_STARVE_TIMEOUT_MASK 0x00FFFFFFu

/* ERR, ERR_MASK and IRQ_STATUS */
#define JTG_ERR_CREDIT_OVERFLOW (1u << 0)
#define JTG_ERR_CREDIT_STARVED (1u << 1)
#define JTG_ERR_SLOW_OVERRUN (1u << 2)
#define JTG_ERR_LATE_MERGE (1u << 3)
#define JTG_ERR_SNAP_REFUSED (1u << 4)
#define JTG_ERR_SNAP_DONE (1u << 5)
#define JTG_ERR_TABLE (1u << 6)
#define JTG_ERR_HEADER (1u << 7)
#define JTG_ERR_FRAMING (1u << 8)
#define JTG_ERR_CRC (1u << 9)
#define JTG_ERR_STALE (1u << 10)
#define JTG_ERR_ALL 0x000007FFu

/* TBL_CMD */
#define JTG_TBL_CMD_TABLE_SHIFT 0
#define JTG_TBL_CMD_TABLE_MASK 0x0000000Fu
#define JTG_TBL_CMD_WRITE (1u << 8)
#define JTG_TBL_CMD_ERROR (1u << 30)
#define JTG_TBL_CMD_BUSY (1u << 31)
#define JTG_TBL_INDEX_MASK 0x0000FFFFu

/* table codes */
#define JTG_TABLE_TX_FLOW 1u
#define JTG_TABLE_PROFILE 2u
#define JTG_TABLE_RX_FLOW 3u
#define JTG_TABLE_STATS_LIVE 4u
#define JTG_TABLE_STATS_SNAP 5u
#define JTG_TABLE_SLIP 6u
#define JTG_TABLE_HIST_SNAP 7u
#define JTG_TABLE_PORT_LIVE 8u
#define JTG_TABLE_HIST_LIVE 9u
#define JTG_TABLE_PORT_SNAP 10u

/* table indexes */
#define JTG_PROFILES 64u
#define JTG_PROFILE_ACTIVE(profile) (64u + (profile))
#define JTG_HIST_BINS 64u
#define JTG_HIST_INDEX(port, bin) (64u * (port) + (bin))
#define JTG_PORT_COUNTERS 16u
#define JTG_PORT_COUNTER_INDEX(port, id) (16u * (port) + (id))

/* transmit flow, table 1 */
#define JTG_TX_FLOW_W0_ENABLE (1u << 0)
#define JTG_TX_FLOW_W0_CHANNEL_SHIFT 1
#define JTG_TX_FLOW_W0_CHANNEL_MASK 0x0000000Eu
#define JTG_TX_FLOW_W0_PROFILE_SHIFT 4
#define JTG_TX_FLOW_W0_PROFILE_MASK 0x000003F0u
#define JTG_TX_FLOW_W0_TAG_SHIFT 16
#define JTG_TX_FLOW_W0_TAG_MASK 0xFFFF0000u
#define JTG_TX_FLOW_W1_INITIAL_SEQ 1u
#define JTG_TX_FLOW_W2_START_OFFSET 2u
#define JTG_TX_FLOW_START_OFFSET_MASK 0x0003FFFFu
#define JTG_TX_FLOW_W3_SEED 3u
#define JTG_TX_FLOW_W4_NEXT_SEQ 4u
#define JTG_TX_FLOW_W5_LINKED 5u
#define JTG_TX_FLOW_LINKED (1u << 0)

/* profile, table 2; A, B and STEP are 16.24 values in two words, bits 7:0 of the second word on top */
#define JTG_PROFILE_W0_KIND_SHIFT 0
#define JTG_PROFILE_W0_KIND_MASK 0x00000007u
#define JTG_PROFILE_W0_LENGTH_SHIFT 16
#define JTG_PROFILE_W0_LENGTH_MASK 0x01FF0000u
#define JTG_PROFILE_W1_A_LO 1u
#define JTG_PROFILE_W2_A_HI 2u
#define JTG_PROFILE_W3_B_LO 3u
#define JTG_PROFILE_W4_B_HI 4u
#define JTG_PROFILE_W5_STEP_LO 5u
#define JTG_PROFILE_W6_STEP_HI 6u
#define JTG_PROFILE_HI_MASK 0x000000FFu
#define JTG_PROFILE_W7_BURST 7u
#define JTG_PROFILE_BURST_MASK 0x0000FFFFu

#define JTG_PROFILE_CONSTANT 0u
#define JTG_PROFILE_ON_OFF 1u
#define JTG_PROFILE_RAMP 2u
#define JTG_PROFILE_RANDOM 3u
#define JTG_PROFILE_PACED 4u

/* receive flow, table 3 */
#define JTG_RX_FLOW_W0_NEXT 0u
#define JTG_RX_FLOW_W1_BITMAP 1u

/* live and snapshot statistics, tables 4 and 5 */
#define JTG_STATS_W0_CELLS_LO 0u
#define JTG_STATS_W1_CELLS_HI 1u
#define JTG_STATS_W2_BYTES_LO 2u
#define JTG_STATS_W3_BYTES_HI 3u
#define JTG_STATS_W4_LOST 4u
#define JTG_STATS_W5_DUPLICATED 5u
#define JTG_STATS_W6_REORDERED 6u
#define JTG_STATS_W7_BEYOND 7u
#define JTG_STATS_W8_MISDELIVERED 8u
#define JTG_STATS_W9_BIT_ERRORS 9u
#define JTG_STATS_W10_LAT_MIN_LO 10u
#define JTG_STATS_W11_LAT_MIN_HI 11u
#define JTG_STATS_W12_LAT_MAX_LO 12u
#define JTG_STATS_W13_LAT_MAX_HI 13u
#define JTG_STATS_W14_LAT_SUM_LO 14u
#define JTG_STATS_W15_LAT_SUM_HI 15u
#define JTG_STATS_COUNT_HI_MASK 0x0000FFFFu
#define JTG_STATS_LATENCY_HI_MASK 0x000000FFu

/* slip, table 6 */
#define JTG_SLIP_W0_SLIPPED 0u
#define JTG_SLIP_W1_SUM 1u
#define JTG_SLIP_W2_LARGEST 2u
#define JTG_SLIP_W3_SENT 3u

/* port counter ids, tables 8 and 10 */
#define JTG_PC_TX_CELLS 0u
#define JTG_PC_TX_BYTES 1u
#define JTG_PC_RX_IN_ORDER 2u
#define JTG_PC_RX_REORDERED 3u
#define JTG_PC_RX_DUPLICATE 4u
#define JTG_PC_RX_BEYOND 5u
#define JTG_PC_HEADER_ERROR 6u
#define JTG_PC_FRAMING_ERROR 7u
#define JTG_PC_CRC_ERROR 8u
#define JTG_PC_STALE_EPOCH 9u
#define JTG_PC_OVERRUN 10u
#define JTG_PC_LATE_MERGE 11u
#define JTG_PC_MISDELIVERED 12u
#define JTG_PC_CREDIT_OVERFLOW 13u
#define JTG_PC_TX_DROPPED 14u
#define JTG_PC_RX_CELLS 15u

/* credit sideband word */
#define JTG_CREDIT_CHANNEL_SHIFT 0
#define JTG_CREDIT_CHANNEL_MASK 0x0007u
#define JTG_CREDIT_PORT_SHIFT 3
#define JTG_CREDIT_PORT_MASK 0x0038u
#define JTG_CREDIT_COUNT_SHIFT 8
#define JTG_CREDIT_COUNT_MASK 0xFF00u

#endif
