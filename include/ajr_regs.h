/* Aljanah-RX register map */
#ifndef AJR_REGS_H
#define AJR_REGS_H

#define AJR_ID_VALUE 0x414A5258u

/* Pages */
#define AJR_LANE_BASE 0x1000u
#define AJR_LANE_STRIDE 0x200u
#define AJR_LANE_REG(lane, offset) (AJR_LANE_BASE + (lane) * AJR_LANE_STRIDE + (offset))

/* Global page */
#define AJR_ID 0x000u
#define AJR_BUILD 0x004u
#define AJR_CTRL 0x008u
#define AJR_MAP_SHADOW 0x00Cu
#define AJR_LANES_SHADOW 0x010u
#define AJR_COMMIT 0x014u
#define AJR_MAP_ACTIVE 0x018u
#define AJR_LANES_ACTIVE 0x01Cu
#define AJR_IRQ_STATUS 0x020u
#define AJR_IRQ_ENABLE 0x024u
#define AJR_GROUP_STATUS 0x028u
#define AJR_FREQ_STATUS 0x02Cu
#define AJR_FREQ_CTRL 0x030u
#define AJR_MASTER_STATUS 0x034u
#define AJR_REPAIR_STATUS 0x038u
#define AJR_REPAIR_TIMEOUT 0x03Cu
#define AJR_HEALTH_MSE 0x040u
#define AJR_HEALTH_CFG 0x044u
#define AJR_RSP_DROPPED 0x048u
#define AJR_REPAIR_RELEASE 0x04Cu
#define AJR_REPAIR_RELEASE_GO (1u << 0)
#define AJR_EYE_CTRL 0x050u
#define AJR_EYE_WINDOW 0x054u
#define AJR_EYE_STATUS 0x058u
#define AJR_REPAIR_HOLDOFF 0x05Cu
#define AJR_ACQ_TIMEOUT 0x060u
#define AJR_HEALTH_ENERGY 0x064u
#define AJR_QUALITY_LIMIT 0x068u
#define AJR_EYE_BIN(i) (0x100u + 4u * (i))
#define AJR_EYE_BINS 64u

/* Global fields */
#define AJR_BUILD_NUM_LANES(v) ((v) & 0xFu)
#define AJR_BUILD_P(v) (((v) >> 8) & 0xFFu)
#define AJR_BUILD_NUM_TAPS(v) (((v) >> 16) & 0x1Fu)
#define AJR_BUILD_NUM_PRE(v) (((v) >> 24) & 0xFu)
#define AJR_CTRL_BOND_EN (1u << 0)
#define AJR_CTRL_REPAIR_EN (1u << 1)
#define AJR_CTRL_FREQ_SHARE_EN (1u << 2)
#define AJR_MAP_FIELD(map, l) (((map) >> (4u * (l))) & 0xFu)
#define AJR_MAP_NONE 0xFu
#define AJR_COMMIT_GO (1u << 0)
#define AJR_LANES_ACTIVE_COUNT(v) ((v) & 0xFu)
#define AJR_LANES_ACTIVE_PENDING (1u << 8)
#define AJR_LANES_ACTIVE_RESULT(v) (((v) >> 16) & 0x7u)
#define AJR_RESULT_OK 0u
#define AJR_RESULT_NOT_ONE2ONE 1u
#define AJR_RESULT_MISSING_LANE 2u
#define AJR_RESULT_RESERVED 3u
#define AJR_RESULT_DUP_ID 4u
#define AJR_RESULT_BAD_COUNT 5u
#define AJR_GROUP_UP (1u << 0)
#define AJR_GROUP_READ_PHASE(v) (((v) >> 12) & 0xFFFu)
#define AJR_GROUP_EXPECTED_SEQ(v) (((v) >> 24) & 0xFFu)
#define AJR_FREQ_CTRL_PREF_MASTER(v) ((v) & 0xFu)
#define AJR_FREQ_CTRL_TRANSFER_SHIFT(v) (((v) >> 8) & 0xFu)
#define AJR_MASTER_LANE(v) ((v) & 0xFu)
#define AJR_MASTER_VALID (1u << 4)
#define AJR_FREQ_VALID (1u << 5)
#define AJR_REPAIR_OUTSTANDING (1u << 0)
#define AJR_REPAIR_PENDING (1u << 1)
#define AJR_HEALTH_CFG_MSE_WINDOW_LOG2(v) ((v) & 0xFu)
#define AJR_HEALTH_CFG_BURST_THRESH(v) (((v) >> 8) & 0xFu)
#define AJR_HEALTH_CFG_BAD_MARKER_THRESH(v) (((v) >> 16) & 0xFu)
#define AJR_HEALTH_CFG_CLOSED_THRESH(v) (((v) >> 24) & 0xFFu)
#define AJR_HEALTH_ENERGY_LIMIT(v) ((v) & 0xFFu)
#define AJR_HEALTH_ENERGY_EXCURSION_LIMIT(v) (((v) >> 8) & 0xFFu)
#define AJR_QUALITY_LIMIT_BEATS(v) ((v) & 0xFFFFu)
#define AJR_EYE_START (1u << 0)
#define AJR_EYE_LANE(l) (((l) & 0xFu) << 4)
#define AJR_EYE_BUSY (1u << 0)
#define AJR_EYE_DONE (1u << 1)

/* Interrupt causes */
#define AJR_IRQ_COMMIT_DONE (1u << 0)
#define AJR_IRQ_COMMIT_ERR (1u << 1)
#define AJR_IRQ_REPAIR_DONE (1u << 2)
#define AJR_IRQ_REPAIR_REFUSED (1u << 3)
#define AJR_IRQ_REPAIR_TIMEOUT (1u << 4)
#define AJR_IRQ_REPAIR_NO_SPARE (1u << 5)
#define AJR_IRQ_LANE_FAILED (1u << 6)
#define AJR_IRQ_SKEW_ERR (1u << 7)
#define AJR_IRQ_ALIGN_DROP (1u << 8)
#define AJR_IRQ_DUP_ID (1u << 9)
#define AJR_IRQ_LOCK_LOSS (1u << 10)
#define AJR_IRQ_EYE_DONE (1u << 11)
#define AJR_IRQ_GROUP_DOWN (1u << 12)
#define AJR_IRQ_RSP_DROPPED (1u << 13)
#define AJR_IRQ_MASTER_CHANGE (1u << 14)
#define AJR_IRQ_ALL 0x7FFFu

/* Lane page offsets */
#define AJR_LANE_CTRL 0x000u
#define AJR_LANE_STATUS 0x004u
#define AJR_FE_OFFSET 0x008u
#define AJR_FE_TRIM 0x00Cu
#define AJR_AGC_CFG 0x010u
#define AJR_AGC_GAIN 0x014u
#define AJR_CDR_CFG 0x018u
#define AJR_CDR_STATUS 0x01Cu
#define AJR_BANK_CTRL 0x024u
#define AJR_SHADOW_ALPHA 0x028u
#define AJR_SHADOW_LEVELS 0x02Cu
#define AJR_ACTIVE_ALPHA 0x030u
#define AJR_ACTIVE_LEVELS 0x034u
#define AJR_ADAPT_CFG 0x038u
#define AJR_SHADOW_TAP(i) (0x040u + 4u * (i))
#define AJR_ACTIVE_TAP(i) (0x080u + 4u * (i))
#define AJR_CNT_BAD_MARKER 0x0C0u
#define AJR_CNT_CRC_ERR 0x0C4u
#define AJR_CNT_LOCK_LOSS 0x0C8u
#define AJR_CNT_ALIGN_ERR 0x0CCu
#define AJR_CNT_ERASED 0x0D0u
#define AJR_CNT_REPAIRS 0x0D4u
#define AJR_CNT_CTRL 0x0D8u
#define AJR_MSE 0x0E0u
#define AJR_DESKEW 0x0E4u
#define AJR_HUNT 0x0E8u

/* Lane fields */
#define AJR_LANE_CTRL_SOFT_RESET (1u << 0)
#define AJR_LANE_CTRL_AGC_EN (1u << 1)
#define AJR_LANE_CTRL_CDR_EN (1u << 2)
#define AJR_LANE_CTRL_LMS_EN (1u << 3)
#define AJR_LANE_CTRL_LEVEL_EN (1u << 4)
#define AJR_LANE_CTRL_TRAIN_EN (1u << 5)
#define AJR_LANE_STATUS_SIGNAL_DETECT (1u << 0)
#define AJR_LANE_STATUS_CDR_LOCK (1u << 1)
#define AJR_LANE_STATUS_MARKER_LOCK (1u << 2)
#define AJR_LANE_STATUS_ALIGNED (1u << 3)
#define AJR_LANE_STATUS_FAILED (1u << 4)
#define AJR_LANE_STATUS_MASTER (1u << 5)
#define AJR_LANE_STATUS_GOOD (1u << 6)
#define AJR_LANE_STATUS_SKEW_ERR (1u << 7)
#define AJR_LANE_STATUS_RESERVED (1u << 8)
#define AJR_LANE_STATUS_TRAIN(v) (((v) >> 9) & 0x7u)
#define AJR_LANE_STATUS_MARKER_ID(v) (((v) >> 12) & 0xFu)
#define AJR_LANE_STATUS_PHASE_ALARM (1u << 16)
#define AJR_LANE_STATUS_QUALITY_ALARM (1u << 17)
#define AJR_LANE_STATUS_ACQ_TIMEOUT (1u << 18)
#define AJR_LANE_STATUS_QUALITY_TIMEOUT (1u << 19)
#define AJR_BANK_CTRL_SW_OWN (1u << 0)
#define AJR_BANK_CTRL_COMMIT (1u << 1)
#define AJR_BANK_CTRL_ACTIVE (1u << 8)
#define AJR_BANK_CTRL_SWAP_PENDING (1u << 9)
#define AJR_CNT_CTRL_CLEAR (1u << 0)
#define AJR_HUNT_ID(v) ((v) & 0xFu)
#define AJR_HUNT_VALID (1u << 4)

/* Reset values */
#define AJR_CTRL_RESET 0x00000000u
#define AJR_MAP_SHADOW_RESET_8 0x76543210u
#define AJR_FREQ_CTRL_RESET 0x0000080Fu
#define AJR_REPAIR_TIMEOUT_RESET 0x00004000u
#define AJR_HEALTH_MSE_RESET 0x00000400u
#define AJR_HEALTH_CFG_RESET 0x14040408u
#define AJR_EYE_WINDOW_RESET 0x00000100u
#define AJR_REPAIR_HOLDOFF_RESET 0x00000400u
#define AJR_ACQ_TIMEOUT_RESET 0x00007530u
#define AJR_HEALTH_ENERGY_RESET 0x0000C030u
#define AJR_QUALITY_LIMIT_RESET 0x00003000u
#define AJR_LANE_CTRL_RESET 0x0000003Eu
#define AJR_FE_TRIM_RESET 0x00000080u
#define AJR_AGC_CFG_RESET 0x00000423u
#define AJR_AGC_GAIN_RESET 0x00000080u
#define AJR_CDR_CFG_RESET 0x00100A04u
#define AJR_ADAPT_CFG_RESET 0x0100000Bu
#define AJR_ALPHA_RESET 0x0000009Au
#define AJR_LEVELS_RESET 0x3010F0D0u
#define AJR_MAIN_TAP_VALUE 0x00000040u

#endif
