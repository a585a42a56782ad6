#ifndef SD_BDM_REGS_H
#define SD_BDM_REGS_H

#include <stdint.h>

/* byte offsets from the block base, 32-bit accesses */

/* GLOBAL REGISTERS */
#define SD_ID                     0x000u
#define SD_ID_VALUE               0x53440100u

#define SD_CTRL                   0x004u
#define SD_CTRL_RUN_SHIFT         0u
#define SD_CTRL_RUN_MASK          0x00000001u
#define SD_CTRL_SF_EXT_SHIFT      1u
#define SD_CTRL_SF_EXT_MASK       0x00000002u

#define SD_STATUS                 0x008u
#define SD_STATUS_IDLE_SHIFT      0u
#define SD_STATUS_IDLE_MASK       0x00000001u
#define SD_STATUS_BANK_SHIFT      1u
#define SD_STATUS_BANK_MASK       0x00000002u
#define SD_STATUS_SWITCH_PENDING_SHIFT 2u
#define SD_STATUS_SWITCH_PENDING_MASK  0x00000004u
#define SD_STATUS_RUNNING_SHIFT   3u
#define SD_STATUS_RUNNING_MASK    0x00000008u

#define SD_SF_LEN                 0x00Cu   /* clocks, at least 16384 */
#define SD_SF_DELAY               0x010u   /* clocks, at least 16384 */
#define SD_SF_MIN                 16384u

#define SD_SF_COUNT               0x014u
#define SD_SF_COUNT_MASK          0x00FFFFFFu

#define SD_PLAN_SWITCH            0x018u
#define SD_PLAN_SWITCH_REQ_MASK   0x00000001u

#define SD_TIME_LO                0x01Cu   /* reading it latches SD_TIME_HI */
#define SD_TIME_HI                0x020u
#define SD_TIME_HI_MASK           0x0000FFFFu

#define SD_FE_CTRL                0x024u
#define SD_FE_CTRL_DC_SHIFT_SHIFT 0u
#define SD_FE_CTRL_DC_SHIFT_MASK  0x0000001Fu
#define SD_FE_CTRL_DC_FREEZE_SHIFT 5u
#define SD_FE_CTRL_DC_FREEZE_MASK 0x00000020u
#define SD_FE_CTRL_POWER_LOG2_SHIFT 8u
#define SD_FE_CTRL_POWER_LOG2_MASK 0x00001F00u

#define SD_FE_POWER               0x028u
#define SD_FE_DC                  0x02Cu
#define SD_FE_DC_I_SHIFT          0u
#define SD_FE_DC_I_MASK           0x0000FFFFu
#define SD_FE_DC_Q_SHIFT          16u
#define SD_FE_DC_Q_MASK           0xFFFF0000u

#define SD_IRQ_STATUS             0x030u   /* write 1 to clear */
#define SD_IRQ_ENABLE             0x034u
#define SD_IRQ_REC_WRITTEN        (1u << 0)
#define SD_IRQ_REC_RING_FULL      (1u << 1)
#define SD_IRQ_PLAN_SWITCHED      (1u << 2)
#define SD_IRQ_PLAN_ERROR         (1u << 3)
#define SD_IRQ_DROPPED            (1u << 4)
#define SD_IRQ_BUS_ERROR          (1u << 5)
#define SD_IRQ_POWER_READY        (1u << 6)
#define SD_IRQ_LATE_CORRECTION    (1u << 7)
#define SD_IRQ_MISSED             (1u << 8)
#define SD_IRQ_DETECTED           (1u << 9)
#define SD_IRQ_ALL                0x000003FFu

#define SD_CARRIER_ACTIVE         0x038u
#define SD_CARRIER_ACTIVE_MASK    0x0000FFFFu

#define SD_REC_BASE               0x040u   /* bits 4:0 read 0 */
#define SD_REC_BASE_MASK          0xFFFFFFE0u
#define SD_REC_SIZE               0x044u   /* records, at least 2 */
#define SD_REC_RD                 0x048u
#define SD_REC_WR                 0x04Cu
#define SD_REC_INDEX_MASK         0x0000FFFFu

/* Saturating counters, cleared by any write, whatever its data and strobes */
#define SD_CNT_DETECTED           0x050u
#define SD_CNT_MISSED             0x054u
#define SD_CNT_DROPPED            0x058u
#define SD_CNT_PLAN_ERROR         0x05Cu
#define SD_CNT_LATE_CORR          0x060u
#define SD_CNT_BUS_ERROR          0x064u

/* PER-CARRIER LLR RINGS */
#define SD_NUM_CARRIERS           16u
#define SD_UNUSED_CARRIER         8u
#define SD_LLR_RING(c)            (0x100u + 16u * (uint32_t)(c))
#define SD_LLR_BASE(c)            (SD_LLR_RING(c) + 0x0u)   /* bits 2:0 read 0 */
#define SD_LLR_SIZE(c)            (SD_LLR_RING(c) + 0x4u)   /* bytes, bits 2:0 read 0 */
#define SD_LLR_RD(c)              (SD_LLR_RING(c) + 0x8u)   /* bits 2:0 read 0 */
#define SD_LLR_WR(c)              (SD_LLR_RING(c) + 0xCu)
#define SD_LLR_OFFSET_MASK        0x00FFFFFFu
#define SD_LLR_BASE_MASK          0xFFFFFFF8u
#define SD_LLR_ALIGNED_MASK       0x00FFFFF8u   /* SD_LLR_SIZE, SD_LLR_RD */

/* UW TABLE */
#define SD_UW_ENTRIES             8u
#define SD_UW_ENTRY(u)            (0x400u + 32u * (uint32_t)(u))
#define SD_UW_SYMBOLS(u, w)       (SD_UW_ENTRY(u) + 4u * (uint32_t)(w))   /* w = 0..3 */
#define SD_UW_CTRL(u)             (SD_UW_ENTRY(u) + 0x10u)
#define SD_UW_CTRL_LENGTH_SHIFT   0u
#define SD_UW_CTRL_LENGTH_MASK    0x00000003u
#define SD_UW_CTRL_THRESHOLD_SHIFT 16u
#define SD_UW_CTRL_THRESHOLD_MASK 0xFFFF0000u
#define SD_UW_LENGTH_32           0u
#define SD_UW_LENGTH_48           1u
#define SD_UW_LENGTH_64           2u
/* thresholds T (unsigned 4.12) for UW lengths 32, 48 and 64, as field values to shift by
   SD_UW_CTRL_THRESHOLD_SHIFT: noise passes about once in 5.6e5 positions */
#define SD_UW_CTRL_THRESHOLD_RECOMMENDED_32 0x0808u
#define SD_UW_CTRL_THRESHOLD_RECOMMENDED_48 0x041Bu
#define SD_UW_CTRL_THRESHOLD_RECOMMENDED_64 0x0296u

/* SHADOW CARRIER SETTINGS (take effect with the plan switch) */
#define SD_CFG(c)                 (0x800u + 32u * (uint32_t)(c))
#define SD_CFG_CTRL(c)            (SD_CFG(c) + 0x00u)
#define SD_CFG_CTRL_ENABLE_SHIFT  0u
#define SD_CFG_CTRL_ENABLE_MASK   0x00000001u
#define SD_CFG_CTRL_ROLLOFF_SHIFT 1u
#define SD_CFG_CTRL_ROLLOFF_MASK  0x00000006u
#define SD_CFG_CTRL_WIN_TRACK_SHIFT 3u
#define SD_CFG_CTRL_WIN_TRACK_MASK 0x00000008u
#define SD_CFG_CTRL_LLR6_SHIFT    4u
#define SD_CFG_CTRL_LLR6_MASK     0x00000010u
#define SD_ROLLOFF_20             0u
#define SD_ROLLOFF_25             1u
#define SD_ROLLOFF_35             2u
#define SD_CFG_NCO_FREQ(c)        (SD_CFG(c) + 0x04u)   /* signed 0.32, f / 8 MHz */
#define SD_CFG_SYM_PERIOD(c)      (SD_CFG(c) + 0x08u)   /* clocks per symbol, 16.16 */
#define SD_CFG_SYM_INC(c)         (SD_CFG(c) + 0x0Cu)   /* unsigned 0.24 */
#define SD_CFG_SYM_INC_MASK       0x00FFFFFFu
#define SD_CFG_GAINS(c)           (SD_CFG(c) + 0x10u)
#define SD_CFG_GAINS_TIM_KP_SHIFT 0u
#define SD_CFG_GAINS_TIM_KP_MASK  0x0000000Fu
#define SD_CFG_GAINS_TIM_KI_SHIFT 4u
#define SD_CFG_GAINS_TIM_KI_MASK  0x000000F0u
#define SD_CFG_GAINS_CAR_KP_SHIFT 8u
#define SD_CFG_GAINS_CAR_KP_MASK  0x00000F00u
#define SD_CFG_GAINS_CAR_KI_SHIFT 12u
#define SD_CFG_GAINS_CAR_KI_MASK  0x0000F000u
/* timing 2^-4 and 2^-13, carrier 2^-5 and 2^-10: 0x0000A5D4 */
#define SD_CFG_GAINS_RECOMMENDED  ((4u << SD_CFG_GAINS_TIM_KP_SHIFT) | (13u << SD_CFG_GAINS_TIM_KI_SHIFT) | \
                                   (5u << SD_CFG_GAINS_CAR_KP_SHIFT) | (10u << SD_CFG_GAINS_CAR_KI_SHIFT))
#define SD_CFG_WIN_TAN(c)         (SD_CFG(c) + 0x14u)   /* unsigned 2.14 */
#define SD_CFG_WIN_TAN_MASK       0x0000FFFFu

/* SHADOW SEGMENT TABLE AND PLAN BANK */
#define SD_SEGMENT(c)             (0xC00u + 4u * (uint32_t)(c))
#define SD_SEGMENT_FIRST_SHIFT    0u
#define SD_SEGMENT_FIRST_MASK     0x000003FFu
#define SD_SEGMENT_COUNT_SHIFT    10u
#define SD_SEGMENT_COUNT_MASK     0x001FFC00u

#define SD_PLAN_DEPTH             1024u
#define SD_PLAN_LO(e)             (0x2000u + 8u * (uint32_t)(e))   /* entry bits 31:0 */
#define SD_PLAN_HI(e)             (0x2004u + 8u * (uint32_t)(e))   /* entry bits 63:32 */

/* Plan entry, as a 64-bit value */
#define SD_ENTRY_CARRIER_SHIFT    0u
#define SD_ENTRY_CARRIER_MASK     0x000000000000000FULL
#define SD_ENTRY_START_SHIFT      4u
#define SD_ENTRY_START_MASK       0x0000000000FFFFF0ULL
#define SD_ENTRY_LENGTH_M1_SHIFT  24u
#define SD_ENTRY_LENGTH_M1_MASK   0x0000000FFF000000ULL
#define SD_ENTRY_MOD_SHIFT        36u
#define SD_ENTRY_MOD_MASK         0x0000003000000000ULL
#define SD_ENTRY_UW_SHIFT         38u
#define SD_ENTRY_UW_MASK          0x000001C000000000ULL
#define SD_ENTRY_APERTURE_SHIFT   41u
#define SD_ENTRY_APERTURE_MASK    0x00003E0000000000ULL
#define SD_MOD_BPSK               0u   /* pi/2-BPSK */
#define SD_MOD_QPSK               1u
#define SD_MOD_8PSK               2u
#define SD_APERTURE_MAX           16u

/* BURST RECORD (32 bytes, four little-endian 64-bit words) */
#define SD_RECORD_BYTES           32u

/* word 0 */
#define SD_REC0_SEQ_SHIFT         0u
#define SD_REC0_SEQ_MASK          0x000000000000FFFFULL
#define SD_REC0_CARRIER_SHIFT     16u
#define SD_REC0_CARRIER_MASK      0x00000000000F0000ULL
#define SD_REC0_STATUS_SHIFT      20u
#define SD_REC0_STATUS_MASK       0x0000000000300000ULL
#define SD_REC0_REASON_SHIFT      22u
#define SD_REC0_REASON_MASK       0x0000000001C00000ULL
#define SD_REC0_ID_VALID_SHIFT    25u
#define SD_REC0_ID_VALID_MASK     0x0000000002000000ULL
#define SD_REC0_MOD_SHIFT         26u
#define SD_REC0_MOD_MASK          0x000000000C000000ULL
#define SD_REC0_LLR6_SHIFT        28u
#define SD_REC0_LLR6_MASK         0x0000000010000000ULL
#define SD_REC0_BANK_SHIFT        29u
#define SD_REC0_BANK_MASK         0x0000000020000000ULL
#define SD_REC0_ENTRY_SHIFT       30u
#define SD_REC0_ENTRY_MASK        0x000000FFC0000000ULL
#define SD_REC0_SUPERFRAME_SHIFT  40u
#define SD_REC0_SUPERFRAME_MASK   0xFFFFFF0000000000ULL

/* word 1 */
#define SD_REC1_LLR_OFFSET_SHIFT  0u
#define SD_REC1_LLR_OFFSET_MASK   0x0000000000FFFFFFULL
#define SD_REC1_RING_NEXT_SHIFT   24u
#define SD_REC1_RING_NEXT_MASK    0x0000FFFFFF000000ULL
#define SD_REC1_LLR_LENGTH_SHIFT  48u
#define SD_REC1_LLR_LENGTH_MASK   0xFFFF000000000000ULL

/* word 2 */
#define SD_REC2_FREQ_SHIFT        0u    /* cycles per symbol, signed 0.16 */
#define SD_REC2_FREQ_MASK         0x000000000000FFFFULL
#define SD_REC2_PHASE_SHIFT       16u   /* cycles, signed 0.16 */
#define SD_REC2_PHASE_MASK        0x00000000FFFF0000ULL
#define SD_REC2_TIMING_SHIFT      32u   /* symbols, signed 1.15 */
#define SD_REC2_TIMING_MASK       0x0000FFFF00000000ULL
#define SD_REC2_AMPLITUDE_SHIFT   48u
#define SD_REC2_AMPLITUDE_MASK    0xFFFF000000000000ULL

/* word 3 */
#define SD_REC3_SNR_SHIFT         0u    /* dB, signed 8.8 */
#define SD_REC3_SNR_MASK          0x000000000000FFFFULL
#define SD_REC3_METRIC_SHIFT      16u   /* C / (2P), unsigned 8.8 */
#define SD_REC3_METRIC_MASK       0x00000000FFFF0000ULL
#define SD_REC3_START_OFFSET_SHIFT 32u  /* half symbols, signed */
#define SD_REC3_START_OFFSET_MASK 0x0000FFFF00000000ULL

#define SD_STATUS_DETECTED        0u
#define SD_STATUS_MISSED          1u
#define SD_STATUS_DROPPED         2u

#define SD_REASON_NONE            0u
#define SD_REASON_PLAN_CONFLICT   1u
#define SD_REASON_PAYLOAD_RULE    2u
#define SD_REASON_QUEUE_FULL      3u
#define SD_REASON_LLR_SPACE       4u
#define SD_REASON_LLR_OVERFLOW    5u
#define SD_REASON_RING_OVERFLOW   6u
#define SD_REASON_BUS_ERROR       7u

typedef struct {
  uint64_t word[4];
} sd_record_t;

#define SD_FIELD(value, name)     (((value) & name##_MASK) >> name##_SHIFT)

#endif
