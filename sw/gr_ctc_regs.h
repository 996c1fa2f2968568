#ifndef GR_CTC_REGS_H
#define GR_CTC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */

#define GR_CTC_ID             0x000u
#define GR_CTC_BUILD          0x004u
#define GR_CTC_CTRL           0x008u
#define GR_CTC_STATE          0x00Cu
#define GR_CTC_IRQ_STATUS     0x010u
#define GR_CTC_IRQ_ENABLE     0x014u
#define GR_CTC_CTX_N          0x020u
#define GR_CTC_CTX_P01        0x024u
#define GR_CTC_CTX_P23        0x028u
#define GR_CTC_CTX_MASK       0x02Cu
#define GR_CTC_CTX_CFG        0x030u
#define GR_CTC_CTX_MODE       0x034u
#define GR_CTC_CTX_PUSH       0x038u
#define GR_CTC_STAT_POP       0x040u
#define GR_CTC_CNT_JOBS       0x050u
#define GR_CTC_CNT_REFUSED    0x054u
#define GR_CTC_CNT_DISCARDED  0x058u
#define GR_CTC_CNT_EARLY      0x05Cu
#define GR_CTC_RING_BASE_LO   0x080u
#define GR_CTC_RING_BASE_HI   0x084u
#define GR_CTC_RING_SIZE      0x088u
#define GR_CTC_RING_HEAD      0x08Cu
#define GR_CTC_RING_TAIL      0x090u
#define GR_CTC_DESC_ERROR     0x094u

#define GR_CTC_ID_VALUE       0x47520100u

/* FIELDS */

#define GR_CTC_FIELD(value, shift, mask) (((uint32_t)(value) << (shift)) & (mask))
#define GR_CTC_GET(word, shift, mask)    (((uint32_t)(word) & (mask)) >> (shift))

#define GR_CTC_ID_TAG_SHIFT               16u
#define GR_CTC_ID_TAG_MASK                0xFFFF0000u
#define GR_CTC_ID_TAG                     0x4752u
#define GR_CTC_ID_MAJOR_SHIFT             8u
#define GR_CTC_ID_MAJOR_MASK              0x0000FF00u
#define GR_CTC_ID_MINOR_SHIFT             0u
#define GR_CTC_ID_MINOR_MASK              0x000000FFu

#define GR_CTC_BUILD_WINDOWS_SHIFT        0u
#define GR_CTC_BUILD_WINDOWS_MASK         0x0000001Fu
#define GR_CTC_BUILD_ENCODER              0x00000100u
#define GR_CTC_BUILD_DMA                  0x00000200u
#define GR_CTC_BUILD_CTX_DEPTH_SHIFT      16u
#define GR_CTC_BUILD_CTX_DEPTH_MASK       0x00FF0000u
#define GR_CTC_BUILD_STATUS_DEPTH_SHIFT   24u
#define GR_CTC_BUILD_STATUS_DEPTH_MASK    0xFF000000u

#define GR_CTC_CTRL_ABORT                 0x00000001u
#define GR_CTC_CTRL_RING_ENABLE           0x00000002u
#define GR_CTC_CTRL_QUIESCE               0x00000004u

#define GR_CTC_STATE_CTX_LEVEL_SHIFT      0u
#define GR_CTC_STATE_CTX_LEVEL_MASK       0x0000007Fu
#define GR_CTC_STATE_STATUS_LEVEL_SHIFT   8u
#define GR_CTC_STATE_STATUS_LEVEL_MASK    0x00001F00u
#define GR_CTC_STATE_LOADING              0x00010000u
#define GR_CTC_STATE_DECODING             0x00020000u
#define GR_CTC_STATE_OUTPUT_BUSY          0x00040000u
#define GR_CTC_STATE_ENCODER_BUSY         0x00080000u
#define GR_CTC_STATE_RING_ENABLED         0x00100000u
#define GR_CTC_STATE_DMA_IDLE             0x00200000u

#define GR_CTC_IRQ_STATUS_READY           0x00000001u
#define GR_CTC_IRQ_PUSH_REFUSED           0x00000002u
#define GR_CTC_IRQ_BURST_DISCARDED        0x00000004u
#define GR_CTC_IRQ_DESC_ERROR             0x00000008u

#define GR_CTC_CTX_N_SHIFT                0u
#define GR_CTC_CTX_N_MASK                 0x00001FFFu

#define GR_CTC_CTX_P0_SHIFT               0u
#define GR_CTC_CTX_P0_MASK                0x00000FFFu
#define GR_CTC_CTX_P1_SHIFT               16u
#define GR_CTC_CTX_P1_MASK                0x0FFF0000u
#define GR_CTC_CTX_P2_SHIFT               0u
#define GR_CTC_CTX_P2_MASK                0x00000FFFu
#define GR_CTC_CTX_P3_SHIFT               16u
#define GR_CTC_CTX_P3_MASK                0x0FFF0000u

#define GR_CTC_CTX_CFG_MASK_LEN_SHIFT     0u
#define GR_CTC_CTX_CFG_MASK_LEN_MASK      0x0000003Fu
#define GR_CTC_CTX_CFG_ITERATIONS_SHIFT   8u
#define GR_CTC_CTX_CFG_ITERATIONS_MASK    0x00001F00u
#define GR_CTC_CTX_CFG_SCALE_SHIFT        16u
#define GR_CTC_CTX_CFG_SCALE_MASK         0x001F0000u
#define GR_CTC_CTX_CFG_WINDOWS_SHIFT      24u
#define GR_CTC_CTX_CFG_WINDOWS_MASK       0x1F000000u

#define GR_CTC_CTX_MODE_LOG_MAP           0x00000001u
#define GR_CTC_CTX_MODE_CRC_SHIFT         1u
#define GR_CTC_CTX_MODE_CRC_MASK          0x00000006u
#define GR_CTC_CTX_MODE_EARLY_STOP        0x00000008u
#define GR_CTC_CTX_MODE_REENCODE          0x00000010u
#define GR_CTC_CTX_MODE_TAG_SHIFT         8u
#define GR_CTC_CTX_MODE_TAG_MASK          0x0000FF00u

#define GR_CTC_CRC_NONE                   0u
#define GR_CTC_CRC_16                     1u
#define GR_CTC_CRC_32                     2u

#define GR_CTC_RING_BASE_LO_MASK          0xFFFFFFC0u
#define GR_CTC_RING_INDEX_MASK            0x000000FFu
#define GR_CTC_RING_SIZE_MASK             0x000001FFu

/* STATUS WORD */

#define GR_CTC_STATUS_TAG_SHIFT           0u
#define GR_CTC_STATUS_TAG_MASK            0x000000FFu
#define GR_CTC_STATUS_SEQ_SHIFT           8u
#define GR_CTC_STATUS_SEQ_MASK            0x0000FF00u
#define GR_CTC_STATUS_HALVES_SHIFT        16u
#define GR_CTC_STATUS_HALVES_MASK         0x003F0000u
#define GR_CTC_STATUS_CRC_PASS            0x00400000u
#define GR_CTC_STATUS_EARLY_STOP          0x00800000u
#define GR_CTC_STATUS_CONFIG_ERROR        0x01000000u
#define GR_CTC_STATUS_INPUT_SHORT         0x02000000u
#define GR_CTC_STATUS_INPUT_LONG          0x04000000u
#define GR_CTC_STATUS_ABORTED             0x08000000u
#define GR_CTC_STATUS_INPUT_MISSING       0x10000000u
#define GR_CTC_STATUS_READ_ERROR          0x20000000u
#define GR_CTC_STATUS_WRITE_ERROR         0x40000000u

/* Jobs with one of these flags were not decoded and sent no output. */
#define GR_CTC_STATUS_NOT_DECODED \
  (GR_CTC_STATUS_CONFIG_ERROR | GR_CTC_STATUS_ABORTED | GR_CTC_STATUS_INPUT_MISSING | \
   GR_CTC_STATUS_READ_ERROR)

/* SOFT INPUT STREAM */

#define GR_CTC_TUSER_TAG_MASK             0x0FFu
#define GR_CTC_TUSER_START                0x100u

/* GATEWAY DESCRIPTOR */

#define GR_CTC_DESC_BYTES                 64u
#define GR_CTC_DESC_POST                  0x00000001u  /* status also posted in the FIFO */
#define GR_CTC_DESC_LENGTH_MASK           0x0000FFFFu

typedef struct {
  uint32_t ctx_n;      /* 0x00 */
  uint32_t ctx_p01;    /* 0x04 */
  uint32_t ctx_p23;    /* 0x08 */
  uint32_t ctx_mask;   /* 0x0C */
  uint32_t ctx_cfg;    /* 0x10 */
  uint32_t ctx_mode;   /* 0x14, tag and re-encode fields ignored */
  uint64_t in_addr;    /* 0x18, 16-byte aligned */
  uint64_t in_length;  /* 0x20, bytes, bits 15:0 */
  uint64_t out_addr;   /* 0x28, 16-byte aligned */
  uint64_t stat_addr;  /* 0x30, 16-byte aligned */
  uint64_t flags;      /* 0x38 */
} gr_ctc_desc_t;

_Static_assert(sizeof(gr_ctc_desc_t) == GR_CTC_DESC_BYTES, "descriptor is 64 bytes");

#endif
