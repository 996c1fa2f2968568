#ifndef GR_DMD_REGS_H
#define GR_DMD_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */

#define GR_DMD_ID                 0x000u
#define GR_DMD_BUILD              0x004u
#define GR_DMD_CTRL               0x008u
#define GR_DMD_CARRIER_EN         0x00Cu
#define GR_DMD_IRQ_STATUS         0x010u
#define GR_DMD_IRQ_ENABLE         0x014u
#define GR_DMD_STATE              0x018u
#define GR_DMD_RATE_ERROR         0x01Cu
#define GR_DMD_SF_FLAGS           0x020u
#define GR_DMD_THRESHOLD          0x024u
#define GR_DMD_NOISE_HOLD         0x028u
#define GR_DMD_TIMING_LOOP        0x02Cu
#define GR_DMD_PHASE_LOOP         0x030u
#define GR_DMD_PLAN_START         0x040u
#define GR_DMD_PLAN_CFG           0x044u
#define GR_DMD_PLAN_DATA          0x048u
#define GR_DMD_PLAN_PUSH          0x04Cu
#define GR_DMD_PLAN_LEVEL0        0x050u
#define GR_DMD_PLAN_LEVEL1        0x054u
#define GR_DMD_STATUS_POP         0x080u
#define GR_DMD_CNT_REFUSED        0x0BCu

/* Tables and per-carrier registers */
#define GR_DMD_PRE_LEN(i)         (0x060u + 4u * (uint32_t)(i))
#define GR_DMD_STATUS(w)          (0x070u + 4u * (uint32_t)(w))
#define GR_DMD_CNT(result)        (0x0A0u + 4u * (uint32_t)(result))
#define GR_DMD_SF_COUNT(c)        (0x100u + 4u * (uint32_t)(c))
#define GR_DMD_SAMPLE_COUNT(c)    (0x140u + 4u * (uint32_t)(c))
#define GR_DMD_NOISE_FLOOR(c)     (0x200u + 4u * (uint32_t)(c))
#define GR_DMD_MF_COEF(k)         (0x300u + 4u * (uint32_t)(k))
#define GR_DMD_PRE_SYM(i, w)      (0x400u + 0x10u * (uint32_t)(i) + 4u * (uint32_t)(w))

#define GR_DMD_ID_VALUE           0x47440100u
#define GR_DMD_CARRIERS_MAX       16u
#define GR_DMD_PREAMBLES          4u
#define GR_DMD_PRE_SYM_WORDS      4u  /* 16 symbols a word */
#define GR_DMD_MF_COEFS           17u
#define GR_DMD_STATUS_WORDS       4u

/* FIELDS */

#define GR_DMD_FIELD(value, shift, mask) (((uint32_t)(value) << (shift)) & (mask))
#define GR_DMD_GET(word, shift, mask)    (((uint32_t)(word) & (mask)) >> (shift))

#define GR_DMD_ID_TAG_SHIFT                 16u
#define GR_DMD_ID_TAG_MASK                  0xFFFF0000u
#define GR_DMD_ID_TAG                       0x4744u
#define GR_DMD_ID_MAJOR_SHIFT               8u
#define GR_DMD_ID_MAJOR_MASK                0x0000FF00u
#define GR_DMD_ID_MINOR_SHIFT               0u
#define GR_DMD_ID_MINOR_MASK                0x000000FFu

#define GR_DMD_BUILD_CARRIERS_SHIFT         0u
#define GR_DMD_BUILD_CARRIERS_MASK          0x0000001Fu
#define GR_DMD_BUILD_COUNTER_WIDTH_SHIFT    8u
#define GR_DMD_BUILD_COUNTER_WIDTH_MASK     0x00003F00u
#define GR_DMD_BUILD_PLAN_DEPTH_SHIFT       16u
#define GR_DMD_BUILD_PLAN_DEPTH_MASK        0x00070000u
#define GR_DMD_BUILD_STATUS_DEPTH_SHIFT     24u
#define GR_DMD_BUILD_STATUS_DEPTH_MASK      0xFF000000u

#define GR_DMD_CTRL_MF_SHIFT_SHIFT          0u
#define GR_DMD_CTRL_MF_SHIFT_MASK           0x0000000Fu
#define GR_DMD_CTRL_NOISE_SHIFT_SHIFT       8u
#define GR_DMD_CTRL_NOISE_SHIFT_MASK        0x00000F00u
#define GR_DMD_CTRL_RESET                   0x00000806u

#define GR_DMD_IRQ_STATUS_READY             0x00000001u
#define GR_DMD_IRQ_PUSH_REFUSED             0x00000002u
#define GR_DMD_IRQ_RATE_ERROR               0x00000004u
#define GR_DMD_IRQ_SUPERFRAME               0x00000008u

#define GR_DMD_STATE_STATUS_LEVEL_SHIFT     0u
#define GR_DMD_STATE_STATUS_LEVEL_MASK      0x0000007Fu
#define GR_DMD_STATE_OUT_LEVEL_SHIFT        8u
#define GR_DMD_STATE_OUT_LEVEL_MASK         0x00003F00u
#define GR_DMD_STATE_ACQ_BUSY               0x00010000u
#define GR_DMD_STATE_ACQ_QUEUE_SHIFT        24u
#define GR_DMD_STATE_ACQ_QUEUE_MASK         0xFF000000u

#define GR_DMD_THRESHOLD_MASK               0x0000FFFFu

/* TIMING_LOOP and PHASE_LOOP */
#define GR_DMD_LOOP_KP_SHIFT                0u
#define GR_DMD_LOOP_KP_MASK                 0x0000001Fu
#define GR_DMD_LOOP_KI_SHIFT                8u
#define GR_DMD_LOOP_KI_MASK                 0x00001F00u
#define GR_DMD_TIMING_LOOP_RESET            0x00000D03u
#define GR_DMD_PHASE_LOOP_RESET             0x00000F08u
#define GR_DMD_PHASE_LOOP_LIMIT_SHIFT       16u
#define GR_DMD_PHASE_LOOP_LIMIT_MASK        0x00FF0000u
#define GR_DMD_PHASE_LOOP_SOFT_SHIFT        24u
#define GR_DMD_PHASE_LOOP_SOFT_MASK         0x07000000u

#define GR_DMD_PLAN_CFG_CARRIER_SHIFT       0u
#define GR_DMD_PLAN_CFG_CARRIER_MASK        0x0000000Fu
#define GR_DMD_PLAN_CFG_HALF_WINDOW_SHIFT   4u
#define GR_DMD_PLAN_CFG_HALF_WINDOW_MASK    0x000001F0u
#define GR_DMD_PLAN_CFG_PREAMBLE_SHIFT      9u
#define GR_DMD_PLAN_CFG_PREAMBLE_MASK       0x00000600u
#define GR_DMD_PLAN_CFG_MODULATION_SHIFT    11u
#define GR_DMD_PLAN_CFG_MODULATION_MASK     0x00001800u
#define GR_DMD_PLAN_CFG_TAG_SHIFT           16u
#define GR_DMD_PLAN_CFG_TAG_MASK            0x00FF0000u

#define GR_DMD_PLAN_DATA_SYMBOLS_SHIFT      0u
#define GR_DMD_PLAN_DATA_SYMBOLS_MASK       0x00003FFFu
#define GR_DMD_PLAN_DATA_SCALE_SHIFT        16u
#define GR_DMD_PLAN_DATA_SCALE_MASK         0x00FF0000u

/* Plan level of carrier c in PLAN_LEVEL0 (c < 8) or PLAN_LEVEL1 */
#define GR_DMD_PLAN_LEVEL_SHIFT(c)          (4u * ((uint32_t)(c) % 8u))
#define GR_DMD_PLAN_LEVEL_MASK(c)           (0xFu << GR_DMD_PLAN_LEVEL_SHIFT(c))

#define GR_DMD_PRE_LEN_MASK                 0x0000000Fu
#define GR_DMD_PRE_SYM_I_SIGN(m)            (1u << (2u * (uint32_t)(m)))
#define GR_DMD_PRE_SYM_Q_SIGN(m)            (2u << (2u * (uint32_t)(m)))
#define GR_DMD_MF_COEF_MASK                 0x0000FFFFu

#define GR_DMD_MOD_QPSK                     0u
#define GR_DMD_MOD_8PSK                     1u
#define GR_DMD_MOD_16QAM                    2u

/* Legal plan entries */
#define GR_DMD_HALF_WINDOW_MAX              16u
#define GR_DMD_DATA_SYMBOLS_MIN             32u
#define GR_DMD_DATA_SYMBOLS_MAX             8192u
#define GR_DMD_SEGMENTS_MIN                 2u
#define GR_DMD_SEGMENTS_MAX                 8u

/* STATUS WORDS */

#define GR_DMD_STATUS_TAG_SHIFT             0u
#define GR_DMD_STATUS_TAG_MASK              0x000000FFu
#define GR_DMD_STATUS_CARRIER_SHIFT         8u
#define GR_DMD_STATUS_CARRIER_MASK          0x00000F00u
#define GR_DMD_STATUS_RESULT_SHIFT          12u
#define GR_DMD_STATUS_RESULT_MASK           0x0000F000u
#define GR_DMD_STATUS_SYMBOLS_SHIFT         16u
#define GR_DMD_STATUS_SYMBOLS_MASK          0x3FFF0000u

/* Word 1: timing in 2^-8 sample and frequency in 2^-16 cycle a symbol, both signed */
#define GR_DMD_STATUS_TIMING_SHIFT          0u
#define GR_DMD_STATUS_TIMING_MASK           0x0000FFFFu
#define GR_DMD_STATUS_FREQ_SHIFT            16u
#define GR_DMD_STATUS_FREQ_MASK             0xFFFF0000u

/* Word 2: amplitude, and phase in 2^-16 cycle */
#define GR_DMD_STATUS_AMPLITUDE_SHIFT       0u
#define GR_DMD_STATUS_AMPLITUDE_MASK        0x0000FFFFu
#define GR_DMD_STATUS_PHASE_SHIFT           16u
#define GR_DMD_STATUS_PHASE_MASK            0xFFFF0000u

#define GR_DMD_RESULT_DETECTED              0u
#define GR_DMD_RESULT_MISSED                1u
#define GR_DMD_RESULT_LATE                  2u
#define GR_DMD_RESULT_CONFIG_ERROR          3u
#define GR_DMD_RESULT_OVERRUN               4u
#define GR_DMD_RESULT_RATE_ERROR            5u
#define GR_DMD_RESULT_ABORTED               6u
#define GR_DMD_RESULTS                      7u

typedef struct {
  uint32_t word[GR_DMD_STATUS_WORDS];  /* STATUS_0 .. STATUS_3 */
} gr_dmd_status_t;

static inline int16_t gr_dmd_status_timing(const gr_dmd_status_t *status) {
  return (int16_t)(uint16_t)GR_DMD_GET(status->word[1], GR_DMD_STATUS_TIMING_SHIFT,
                                       GR_DMD_STATUS_TIMING_MASK);
}

static inline int16_t gr_dmd_status_freq(const gr_dmd_status_t *status) {
  return (int16_t)(uint16_t)GR_DMD_GET(status->word[1], GR_DMD_STATUS_FREQ_SHIFT,
                                       GR_DMD_STATUS_FREQ_MASK);
}

/* SOFT VALUE STREAM */

#define GR_DMD_TUSER_TAG_MASK               0x0FFu
#define GR_DMD_TUSER_START                  0x100u

#endif
