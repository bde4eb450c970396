/* =============================================================================
 * tqm_regs.h : Tanzanite-QAM register map for software
 * ============================================================================= */

#ifndef TQM_REGS_H
#define TQM_REGS_H

#include <stdint.h>

#define TQM_NUM_CHANNELS 16u

/* global registers */
#define TQM_ID            0x000u
#define TQM_BUILD         0x004u
#define TQM_CH_ENABLE     0x008u
#define TQM_CH_RESTART    0x00Cu
#define TQM_IRQ_STATUS    0x010u
#define TQM_IRQ_ENABLE    0x014u
#define TQM_IRQ_SET       0x018u
#define TQM_DIS_COUNT     0x01Cu
#define TQM_SNAP_CTRL     0x020u
#define TQM_SNAP_STATUS   0x024u

#define TQM_ID_VALUE      0x5451414Du
#define TQM_BUILD_CROSS   (1u << 0)
#define TQM_BUILD_SNAP    (1u << 1)

/* matched-filter banks */
#define TQM_MF_COEF(bank, tap)  (0x100u + 0x40u * (bank) + 4u * (tap))
#define TQM_MF_BANKS            4u
#define TQM_MF_TAPS             12u

/* channel configuration, shadow copy loaded at restart */
#define TQM_CFG(ch, word)       (0x400u + 0x40u * (ch) + (word))
#define TQM_CFG_MODE            0x00u
#define TQM_CFG_TIM_STEP        0x04u
#define TQM_CFG_RATE_RATIO      0x08u
#define TQM_CFG_TIM_GAIN        0x0Cu
#define TQM_CFG_CAR_GAIN        0x10u
#define TQM_CFG_ADAPT           0x14u
#define TQM_CFG_LOCK_MER        0x18u
#define TQM_CFG_LOCK_ERR        0x1Cu
#define TQM_CFG_TIMEOUT         0x20u
#define TQM_CFG_SWEEP_RANGE     0x24u
#define TQM_CFG_SWEEP_DWELL     0x28u
#define TQM_CFG_FREEZE          0x2Cu

/* MODE fields */
#define TQM_MODE_QAM(x)         (((uint32_t)(x) & 0x7u) << 0)
#define TQM_MODE_MF_BANK(x)     (((uint32_t)(x) & 0x3u) << 4)
#define TQM_MODE_MAIN_TAP(x)    (((uint32_t)(x) & 0xFu) << 8)
#define TQM_MODE_DFE_LIMIT(x)   (((uint32_t)(x) & 0xFFu) << 16)
#define TQM_MODE_DFE_CMA_SHIFT(x) (((uint32_t)(x) & 0x1Fu) << 24)
#define TQM_QAM16               0u
#define TQM_QAM32               1u
#define TQM_QAM64               2u
#define TQM_QAM128              3u
#define TQM_QAM256              4u

/* TIM_GAIN fields */
#define TQM_TIM_KP_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 0)
#define TQM_TIM_KI_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 8)
#define TQM_TIM_KP_LOCK(x)      (((uint32_t)(x) & 0x1Fu) << 16)
#define TQM_TIM_KI_LOCK(x)      (((uint32_t)(x) & 0x1Fu) << 24)

/* CAR_GAIN fields */
#define TQM_CAR_KP_MANT(x)      (((uint32_t)(x) & 0xFFu) << 0)
#define TQM_CAR_KP_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 8)
#define TQM_CAR_KI_MANT(x)      (((uint32_t)(x) & 0xFFu) << 16)
#define TQM_CAR_KI_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 24)

/* ADAPT fields */
#define TQM_MU_CMA_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 0)
#define TQM_MU_FFE_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 5)
#define TQM_MU_DFE_SHIFT(x)     (((uint32_t)(x) & 0x1Fu) << 10)
#define TQM_AGC_SHIFT(x)        (((uint32_t)(x) & 0xFu) << 16)
#define TQM_OFFLOAD_SHIFT(x)    (((uint32_t)(x) & 0x1Fu) << 24)

/* LOCK_MER and LOCK_ERR fields */
#define TQM_LOCK_MER(x)         (((uint32_t)(x) & 0xFFFFu) << 0)
#define TQM_SAVE_MER(x)         (((uint32_t)(x) & 0xFFFFu) << 16)
#define TQM_ACQ_ERR(x)          (((uint32_t)(x) & 0xFFFFu) << 0)
#define TQM_LOSS_ERR(x)         (((uint32_t)(x) & 0xFFFFu) << 16)

/* SWEEP and FREEZE fields */
#define TQM_SWEEP_RANGE(x)      (((uint32_t)(x) & 0xFFFFu) << 0)
#define TQM_SWEEP_STEP(x)       (((uint32_t)(x) & 0xFFFFu) << 16)
#define TQM_IMP_SHIFT(x)        (((uint32_t)(x) & 0xFu) << 0)
#define TQM_FREEZE_MAX_LEN(x)   (((uint32_t)(x) & 0xFFFu) << 4)
#define TQM_FREEZE_HANGOVER(x)  (((uint32_t)(x) & 0xFFu) << 16)

/* channel status and counters */
#define TQM_STAT(ch, word)      (0x800u + 0x40u * (ch) + (word))
#define TQM_STAT_STATE          0x00u
#define TQM_STAT_MER            0x04u
#define TQM_STAT_CAR_FREQ       0x08u
#define TQM_STAT_TIM_FREQ       0x0Cu
#define TQM_STAT_POWER          0x10u
#define TQM_STAT_STICKY         0x14u
#define TQM_STAT_DROPS          0x18u
#define TQM_STAT_OVERFLOWS      0x1Cu
#define TQM_STAT_LOCK_LOSS      0x20u
#define TQM_STAT_WARM           0x24u
#define TQM_STAT_COLD           0x28u
#define TQM_STAT_DIVERGE        0x2Cu
#define TQM_STAT_PHASE_JUMP     0x30u
#define TQM_STAT_IMPULSE        0x34u
#define TQM_STAT_LOCKS          0x38u

/* STATE fields */
#define TQM_STATE_SEQ(x)        ((x) & 0x7u)
#define TQM_STATE_LOCKED        (1u << 4)
#define TQM_STATE_SAVED_VALID   (1u << 5)
#define TQM_STATE_ENABLED       (1u << 6)
#define TQM_STATE_RESTART       (1u << 7)
#define TQM_STATE_JUMP_PLUS     (1u << 8)
#define TQM_STATE_DIR_VALID     (1u << 9)
#define TQM_SEQ_OFF             0u
#define TQM_SEQ_ACQUIRE         1u
#define TQM_SEQ_TRACK           2u
#define TQM_SEQ_LOCKED          3u
#define TQM_SEQ_WARM            4u
#define TQM_SEQ_COLD            5u

/* STICKY bits */
#define TQM_STICKY_OVERFLOW     (1u << 0)
#define TQM_STICKY_DROP         (1u << 1)
#define TQM_STICKY_SATURATE     (1u << 2)
#define TQM_STICKY_LOCK_LOSS    (1u << 3)
#define TQM_STICKY_IMPULSE      (1u << 4)

/* interrupt causes */
#define TQM_IRQ_IN_OVERFLOW     (1u << 0)
#define TQM_IRQ_OUT_DROP        (1u << 1)
#define TQM_IRQ_LOCK            (1u << 2)
#define TQM_IRQ_LOCK_LOSS       (1u << 3)
#define TQM_IRQ_REACQUIRE       (1u << 4)
#define TQM_IRQ_DIVERGE         (1u << 5)
#define TQM_IRQ_PHASE_JUMP      (1u << 6)
#define TQM_IRQ_IMPULSE         (1u << 7)
#define TQM_IRQ_SATURATE        (1u << 8)
#define TQM_IRQ_SNAP_DONE       (1u << 9)

/* snapshot */
#define TQM_SNAP_CHANNEL(x)     ((uint32_t)(x) & 0xFu)
#define TQM_SNAP_START          (1u << 8)
#define TQM_SNAP_BUSY           (1u << 0)
#define TQM_SNAP_DONE           (1u << 1)
#define TQM_SNAP_COUNT(s)       (((s) >> 8) & 0x3Fu)
#define TQM_SNAP_FFE(tap)       (0xC00u + 4u * (tap))
#define TQM_SNAP_DFE(tap)       (0xC40u + 4u * (tap))
#define TQM_SNAP_SOFT(k)        (0xCA0u + 4u * (k))
#define TQM_SNAP_SYMBOLS        32u

/* output beat */
#define TQM_BEAT_SOFT_I(b)      ((int32_t)(((uint64_t)(b) << 54) >> 32) >> 22)
#define TQM_BEAT_SOFT_Q(b)      ((int32_t)(((uint64_t)(b) << 44) >> 32) >> 22)
#define TQM_BEAT_LEVEL_I(b)     ((uint32_t)((b) >> 20) & 0xFu)
#define TQM_BEAT_LEVEL_Q(b)     ((uint32_t)((b) >> 24) & 0xFu)
#define TQM_BEAT_CHANNEL(b)     ((uint32_t)((b) >> 28) & 0xFu)
#define TQM_BEAT_LOCKED         (1ull << 32)
#define TQM_BEAT_DROP           (1ull << 33)
#define TQM_BEAT_ERASURE        (1ull << 34)
#define TQM_BEAT_PHASE_JUMP     (1ull << 35)
#define TQM_BEAT_FIRST          (1ull << 36)

#endif
