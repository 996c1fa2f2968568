#ifndef GR_LDPC_REGS_H
#define GR_LDPC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */

#define GR_LDPC_ID                  0x000u
#define GR_LDPC_BUILD               0x004u
#define GR_LDPC_CTRL                0x008u
#define GR_LDPC_STATE               0x00Cu
#define GR_LDPC_IRQ_STATUS          0x010u
#define GR_LDPC_IRQ_ENABLE          0x014u
#define GR_LDPC_CTX_JOB             0x020u
#define GR_LDPC_CTX_MINSUM          0x024u
#define GR_LDPC_CTX_PUSH            0x038u
#define GR_LDPC_STAT_POP            0x040u
#define GR_LDPC_CNT_JOBS            0x050u
#define GR_LDPC_CNT_REFUSED         0x054u
#define GR_LDPC_CNT_DISCARDED       0x058u
#define GR_LDPC_CNT_EARLY           0x05Cu
#define GR_LDPC_CODE_SEL            0x100u
#define GR_LDPC_CODE_DESC           0x104u
#define GR_LDPC_CODE_ENTRY          0x108u
#define GR_LDPC_CODE_COMMIT         0x10Cu
#define GR_LDPC_CODE_STATE          0x110u
#define GR_LDPC_CODE_SLOTS          0x114u

#define GR_LDPC_ID_VALUE            0x474C0100u

/* FIELDS */

#define GR_LDPC_FIELD(value, shift, mask) (((uint32_t)(value) << (shift)) & (mask))
#define GR_LDPC_GET(word, shift, mask)    (((uint32_t)(word) & (mask)) >> (shift))

#define GR_LDPC_ID_TAG_SHIFT                16u
#define GR_LDPC_ID_TAG_MASK                 0xFFFF0000u
#define GR_LDPC_ID_TAG                      0x474Cu
#define GR_LDPC_ID_MAJOR_SHIFT              8u
#define GR_LDPC_ID_MAJOR_MASK               0x0000FF00u
#define GR_LDPC_ID_MINOR_SHIFT              0u
#define GR_LDPC_ID_MINOR_MASK               0x000000FFu

#define GR_LDPC_BUILD_LANES_SHIFT           0u
#define GR_LDPC_BUILD_LANES_MASK            0x0000007Fu
#define GR_LDPC_BUILD_CTX_DEPTH_SHIFT       8u
#define GR_LDPC_BUILD_CTX_DEPTH_MASK        0x0000FF00u
#define GR_LDPC_BUILD_STATUS_DEPTH_SHIFT    16u
#define GR_LDPC_BUILD_STATUS_DEPTH_MASK     0x00FF0000u
#define GR_LDPC_BUILD_CODE_SLOTS_SHIFT      24u
#define GR_LDPC_BUILD_CODE_SLOTS_MASK       0xFF000000u

#define GR_LDPC_CTRL_ABORT                  0x00000001u

#define GR_LDPC_STATE_CTX_LEVEL_SHIFT       0u
#define GR_LDPC_STATE_CTX_LEVEL_MASK        0x0000001Fu
#define GR_LDPC_STATE_STATUS_LEVEL_SHIFT    8u
#define GR_LDPC_STATE_STATUS_LEVEL_MASK     0x00001F00u
#define GR_LDPC_STATE_LOADING               0x00010000u
#define GR_LDPC_STATE_DECODING              0x00020000u
#define GR_LDPC_STATE_OUTPUT_BUSY           0x00040000u

/* IRQ_STATUS and IRQ_ENABLE. STATUS_READY follows the status FIFO and cannot be cleared. */
#define GR_LDPC_IRQ_STATUS_READY            0x00000001u
#define GR_LDPC_IRQ_PUSH_REFUSED            0x00000002u
#define GR_LDPC_IRQ_FRAME_DISCARDED         0x00000004u
#define GR_LDPC_IRQ_CODE_INVALID            0x00000008u

#define GR_LDPC_CTX_JOB_SLOT_SHIFT          0u
#define GR_LDPC_CTX_JOB_SLOT_MASK           0x00000007u
#define GR_LDPC_CTX_JOB_ITERATIONS_SHIFT    8u
#define GR_LDPC_CTX_JOB_ITERATIONS_MASK     0x00003F00u
#define GR_LDPC_CTX_JOB_EARLY_STOP          0x00010000u
#define GR_LDPC_CTX_JOB_TAG_SHIFT           24u
#define GR_LDPC_CTX_JOB_TAG_MASK            0xFF000000u

#define GR_LDPC_CTX_MINSUM_SCALE_SHIFT      0u
#define GR_LDPC_CTX_MINSUM_SCALE_MASK       0x0000001Fu
#define GR_LDPC_CTX_MINSUM_OFFSET_SHIFT     8u
#define GR_LDPC_CTX_MINSUM_OFFSET_MASK      0x00000F00u

/* Legal job contexts */
#define GR_LDPC_ITERATIONS_MIN              1u
#define GR_LDPC_ITERATIONS_MAX              32u
#define GR_LDPC_SCALE_MIN                   1u
#define GR_LDPC_SCALE_MAX                   16u  /* sixteenths */

/* CODE TABLE */

#define GR_LDPC_CODE_SEL_SLOT_MASK          0x00000007u

#define GR_LDPC_CODE_DESC_Z_SHIFT           0u
#define GR_LDPC_CODE_DESC_Z_MASK            0x0000007Fu
#define GR_LDPC_CODE_DESC_NB_SHIFT          8u
#define GR_LDPC_CODE_DESC_NB_MASK           0x00003F00u
#define GR_LDPC_CODE_DESC_MB_SHIFT          16u
#define GR_LDPC_CODE_DESC_MB_MASK           0x001F0000u
#define GR_LDPC_CODE_DESC_P_SHIFT           24u
#define GR_LDPC_CODE_DESC_P_MASK            0x03000000u

#define GR_LDPC_CODE_ENTRY_COLUMN_SHIFT     0u
#define GR_LDPC_CODE_ENTRY_COLUMN_MASK      0x0000001Fu
#define GR_LDPC_CODE_ENTRY_SHIFT_SHIFT      8u
#define GR_LDPC_CODE_ENTRY_SHIFT_MASK       0x00007F00u
#define GR_LDPC_CODE_ENTRY_LAST             0x00010000u  /* closes its layer */

#define GR_LDPC_CODE_STATE_STATE_SHIFT      0u
#define GR_LDPC_CODE_STATE_STATE_MASK       0x00000003u
#define GR_LDPC_CODE_STATE_RULE_SHIFT       4u
#define GR_LDPC_CODE_STATE_RULE_MASK        0x000000F0u
#define GR_LDPC_CODE_STATE_ENTRIES_SHIFT    8u
#define GR_LDPC_CODE_STATE_ENTRIES_MASK     0x0000FF00u
#define GR_LDPC_CODE_STATE_JOBS_SHIFT       16u
#define GR_LDPC_CODE_STATE_JOBS_MASK        0x003F0000u

/* State of slot s in CODE_SLOTS */
#define GR_LDPC_CODE_SLOTS_SHIFT(s)         (2u * (uint32_t)(s))
#define GR_LDPC_CODE_SLOTS_MASK(s)          (0x3u << GR_LDPC_CODE_SLOTS_SHIFT(s))

#define GR_LDPC_SLOT_EMPTY                  0u
#define GR_LDPC_SLOT_VALID                  1u
#define GR_LDPC_SLOT_INVALID                2u

/* First rule broken, as CODE_STATE reports it */
#define GR_LDPC_RULE_NONE                   0u
#define GR_LDPC_RULE_DESCRIPTOR             1u
#define GR_LDPC_RULE_COLUMN                 2u
#define GR_LDPC_RULE_SHIFT                  3u
#define GR_LDPC_RULE_DEGREE_HIGH            4u
#define GR_LDPC_RULE_REPEAT                 5u
#define GR_LDPC_RULE_ENTRIES                6u
#define GR_LDPC_RULE_DEGREE_LOW             7u
#define GR_LDPC_RULE_OPEN                   8u
#define GR_LDPC_RULE_LAYERS                 9u
#define GR_LDPC_RULE_UNUSED                 10u

/* Limits of a legal code */
#define GR_LDPC_CODE_SLOT_COUNT             8u
#define GR_LDPC_COLUMNS_MIN                 2u
#define GR_LDPC_COLUMNS_MAX                 32u
#define GR_LDPC_LAYERS_MIN                  1u
#define GR_LDPC_LAYERS_MAX                  16u
#define GR_LDPC_PUNCTURED_MAX               3u
#define GR_LDPC_DEGREE_MIN                  2u
#define GR_LDPC_DEGREE_MAX                  24u
#define GR_LDPC_ENTRIES_MAX                 128u

/* STATUS WORD */

#define GR_LDPC_STATUS_TAG_SHIFT            0u
#define GR_LDPC_STATUS_TAG_MASK             0x000000FFu
#define GR_LDPC_STATUS_SEQ_SHIFT            8u
#define GR_LDPC_STATUS_SEQ_MASK             0x0000FF00u
#define GR_LDPC_STATUS_ITERATIONS_SHIFT     16u
#define GR_LDPC_STATUS_ITERATIONS_MASK      0x003F0000u
#define GR_LDPC_STATUS_PARITY_OK            0x00400000u
#define GR_LDPC_STATUS_EARLY_STOP           0x00800000u
#define GR_LDPC_STATUS_CONFIG_ERROR         0x01000000u
#define GR_LDPC_STATUS_INPUT_SHORT          0x02000000u
#define GR_LDPC_STATUS_INPUT_LONG           0x04000000u
#define GR_LDPC_STATUS_ABORTED              0x08000000u
#define GR_LDPC_STATUS_INPUT_MISSING        0x10000000u

/* Jobs with one of these flags were not decoded and sent no output. */
#define GR_LDPC_STATUS_NOT_DECODED \
  (GR_LDPC_STATUS_CONFIG_ERROR | GR_LDPC_STATUS_ABORTED | GR_LDPC_STATUS_INPUT_MISSING)

/* SOFT INPUT STREAM */

#define GR_LDPC_TUSER_TAG_MASK              0x0FFu
#define GR_LDPC_TUSER_START                 0x100u

#endif
