#ifndef LGS_REGS_H
#define LGS_REGS_H

#include <stdint.h>

/* register offsets (bytes) */
#define LGS_ID              0x0000u
#define LGS_BUILD           0x0004u
#define LGS_STATUS          0x0008u
#define LGS_EPOCH           0x000Cu
#define LGS_CMD_DATA        0x0010u
#define LGS_CMD_LEVEL       0x0014u
#define LGS_CMD_CTRL        0x0018u
#define LGS_RSP_STATUS      0x0020u
#define LGS_RSP_DATA(i)     (0x0024u + 4u * (i))
#define LGS_RSP_POP         0x0034u
#define LGS_IRQ_STATUS      0x0040u
#define LGS_IRQ_ENABLE      0x0044u
#define LGS_SCRUB_INTERVAL  0x0048u
#define LGS_SCRUB_INDEX     0x004Cu
#define LGS_INFLIGHT        0x0050u
#define LGS_RX_DROP(p, r)   (0x0100u + 0x20u * (p) + 4u * (r))
#define LGS_PERR(c)         (0x0180u + 4u * (c))
#define LGS_TX_DROP(p, r)   (0x01A0u + 8u * (p) + 4u * (r))
#define LGS_ECC_SBE         0x01C0u
#define LGS_ECC_DBE         0x01C4u
#define LGS_ECC_DBE_LOC     0x01C8u

#define LGS_ID_VALUE        0x4C475301u

/* BUILD */
#define LGS_BUILD_NUM_STAGES_SHIFT         0
#define LGS_BUILD_NUM_STAGES_MASK          0x0000000Fu
#define LGS_BUILD_EXACT_DEPTH_LOG2_SHIFT   8
#define LGS_BUILD_EXACT_DEPTH_LOG2_MASK    0x00000F00u
#define LGS_BUILD_TCAM_ENTRIES_LOG2_SHIFT  16
#define LGS_BUILD_TCAM_ENTRIES_LOG2_MASK   0x000F0000u
#define LGS_BUILD_SALU_DEPTH_LOG2_SHIFT    24
#define LGS_BUILD_SALU_DEPTH_LOG2_MASK     0x0F000000u

/* STATUS */
#define LGS_STATUS_READY          (1u << 0)
#define LGS_STATUS_CMD_OVF        (1u << 1)
#define LGS_STATUS_COMMIT_ACTIVE  (1u << 2)
#define LGS_STATUS_ENGINE_BUSY    (1u << 3)

/* EPOCH */
#define LGS_EPOCH_MASK  0x0000FFFFu

/* CMD_LEVEL */
#define LGS_CMD_LEVEL_CMD_COUNT_SHIFT  0
#define LGS_CMD_LEVEL_CMD_COUNT_MASK   0x0000001Fu
#define LGS_CMD_LEVEL_CMD_WORDS_SHIFT  8
#define LGS_CMD_LEVEL_CMD_WORDS_MASK   0x00000300u
#define LGS_CMD_LEVEL_RSP_COUNT_SHIFT  16
#define LGS_CMD_LEVEL_RSP_COUNT_MASK   0x001F0000u

/* CMD_CTRL */
#define LGS_CMD_CTRL_DISCARD  (1u << 0)

/* RSP_STATUS */
#define LGS_RSP_STATUS_SHIFT  0
#define LGS_RSP_STATUS_MASK   0x0000000Fu
#define LGS_RSP_MOVES_SHIFT   4
#define LGS_RSP_MOVES_MASK    0x000000F0u
#define LGS_RSP_OPCODE_SHIFT  8
#define LGS_RSP_OPCODE_MASK   0x0000FF00u
#define LGS_RSP_TAG_SHIFT     16
#define LGS_RSP_TAG_MASK      0x00FF0000u
#define LGS_RSP_VALID         (1u << 31)

/* IRQ_STATUS and IRQ_ENABLE */
#define LGS_IRQ_ECC_DBE  (1u << 0)
#define LGS_IRQ_CMD_OVF  (1u << 1)

/* SCRUB_INDEX */
#define LGS_SCRUB_INDEX_MASK  0x00003FFFu

/* INFLIGHT */
#define LGS_INFLIGHT_BANK0_SHIFT  0
#define LGS_INFLIGHT_BANK0_MASK   0x000003FFu
#define LGS_INFLIGHT_BANK1_SHIFT  16
#define LGS_INFLIGHT_BANK1_MASK   0x03FF0000u

/* ECC_DBE_LOC */
#define LGS_DBE_LOC_INDEX_SHIFT  0
#define LGS_DBE_LOC_INDEX_MASK   0x0000FFFFu
#define LGS_DBE_LOC_UNIT_SHIFT   16
#define LGS_DBE_LOC_UNIT_MASK    0x00070000u
#define LGS_DBE_LOC_STAGE_SHIFT  24
#define LGS_DBE_LOC_STAGE_MASK   0x0F000000u
#define LGS_DBE_LOC_VALID        (1u << 31)

/* ecc units */
#define LGS_ECC_UNIT_EXACT    0u
#define LGS_ECC_UNIT_ACTION   1u
#define LGS_ECC_UNIT_SALU0    2u
#define LGS_ECC_UNIT_SALU1    3u
#define LGS_ECC_UNIT_COUNTER  4u
#define LGS_ECC_UNIT_METER    5u

/* ingress drop reasons */
#define LGS_RX_DROP_RUNT       0u
#define LGS_RX_DROP_OVERSIZE   1u
#define LGS_RX_DROP_FCS        2u
#define LGS_RX_DROP_KEEP       3u
#define LGS_RX_DROP_KEEP_LAST  4u
#define LGS_RX_DROP_NO_SOP     5u
#define LGS_RX_DROP_NO_EOP     6u
#define LGS_RX_DROP_BUF_FULL   7u

/* parse error codes */
#define LGS_PERR_TRUNC      1u
#define LGS_PERR_LEN_MIN    2u
#define LGS_PERR_LEN_MATCH  3u
#define LGS_PERR_STACK      4u
#define LGS_PERR_BUDGET     5u
#define LGS_PERR_MISS       6u

/* egress drop reasons */
#define LGS_TX_DROP_PARSE   0u
#define LGS_TX_DROP_ACTION  1u

/* opcodes */
#define LGS_OP_ARG            0x01u
#define LGS_OP_CFG_WRITE      0x02u
#define LGS_OP_COMMIT         0x03u
#define LGS_OP_EXACT_INSERT   0x04u
#define LGS_OP_EXACT_DELETE   0x05u
#define LGS_OP_TCAM_WRITE     0x06u
#define LGS_OP_REG_READ       0x07u
#define LGS_OP_REG_WRITE      0x08u
#define LGS_OP_COUNTER_READ   0x09u
#define LGS_OP_METER_CFG      0x0Au
#define LGS_OP_EXACT_SEED     0x0Bu
#define LGS_OP_METER_READ     0x0Cu

/* status codes */
#define LGS_ST_OK          0u
#define LGS_ST_DUP         1u
#define LGS_ST_FULL        2u
#define LGS_ST_MISSING     3u
#define LGS_ST_BAD_INDEX   4u
#define LGS_ST_BAD_STAGE   5u
#define LGS_ST_BAD_OPCODE  6u
#define LGS_ST_RESERVED    7u
#define LGS_ST_BUSY        8u
#define LGS_ST_ARG_ERROR   9u
#define LGS_ST_ECC_ERROR   10u
#define LGS_ST_LOCKED      11u
#define LGS_ST_BAD_ARRAY   12u

/* configuration targets */
#define LGS_CFG_PARSE_ENTRY     0u
#define LGS_CFG_PARSE_POLICY    1u
#define LGS_CFG_PARSE_GLOBAL    2u
#define LGS_CFG_DEPARSE_HDR_ID  3u
#define LGS_CFG_DEPARSE_GLOBAL  4u
#define LGS_CFG_XBAR_SELECT     5u
#define LGS_CFG_HASH_CFG        6u
#define LGS_CFG_STAGE_POLICY    7u
#define LGS_CFG_ACTION_WORD     8u
#define LGS_CFG_SALU_PROGRAM    9u

/* descriptor word 0 */
#define LGS_DESC_OPCODE_SHIFT  0
#define LGS_DESC_OPCODE_MASK   0x000000FFu
#define LGS_DESC_TAG_SHIFT     8
#define LGS_DESC_TAG_MASK      0x0000FF00u
#define LGS_DESC_STAGE_SHIFT   16
#define LGS_DESC_STAGE_MASK    0x000F0000u
#define LGS_DESC_COUNT_SHIFT   20
#define LGS_DESC_COUNT_MASK    0x01F00000u

#define LGS_DESC_W0(opcode, tag, stage, count)                   \
  ((((uint32_t)(opcode) << LGS_DESC_OPCODE_SHIFT) & LGS_DESC_OPCODE_MASK) | \
   (((uint32_t)(tag) << LGS_DESC_TAG_SHIFT) & LGS_DESC_TAG_MASK) |          \
   (((uint32_t)(stage) << LGS_DESC_STAGE_SHIFT) & LGS_DESC_STAGE_MASK) |    \
   (((uint32_t)(count) << LGS_DESC_COUNT_SHIFT) & LGS_DESC_COUNT_MASK))

/* descriptor word 1 */
#define LGS_DESC_INDEX_SHIFT   0
#define LGS_DESC_INDEX_MASK    0x0000FFFFu
#define LGS_DESC_ARRAY_SHIFT   16
#define LGS_DESC_ARRAY_MASK    0x000F0000u
#define LGS_DESC_CLEAR         (1u << 20)
#define LGS_DESC_TARGET_SHIFT  24
#define LGS_DESC_TARGET_MASK   0x1F000000u

#define LGS_DESC_W1(index, array, clear, target)                 \
  ((((uint32_t)(index) << LGS_DESC_INDEX_SHIFT) & LGS_DESC_INDEX_MASK) |    \
   (((uint32_t)(array) << LGS_DESC_ARRAY_SHIFT) & LGS_DESC_ARRAY_MASK) |    \
   ((clear) ? LGS_DESC_CLEAR : 0u) |                                        \
   (((uint32_t)(target) << LGS_DESC_TARGET_SHIFT) & LGS_DESC_TARGET_MASK))

/* argument buffer */
#define LGS_ARG_SLOTS       24u
#define LGS_ARG_SLOT_BITS   96u

/* limits */
#define LGS_CMD_DEPTH      16u
#define LGS_RSP_DEPTH      16u
#define LGS_NUM_COUNTERS   1024u
#define LGS_NUM_METERS     512u
#define LGS_NUM_ARRAYS     2u
#define LGS_SCRUB_WRAP     16384u

/* control slot argument layouts, bit positions in the argument data */
#define LGS_TCAM_VALUE_LSB       0u
#define LGS_TCAM_MASK_LSB        64u
#define LGS_TCAM_ACTION_LSB      128u
#define LGS_TCAM_DATA_LSB        136u
#define LGS_TCAM_VALID_BIT       168u
#define LGS_METER_CIR_LSB        0u
#define LGS_METER_CBS_LSB        32u
#define LGS_METER_PIR_LSB        64u
#define LGS_METER_PBS_LSB        96u
#define LGS_METER_COLOR_AWARE_BIT 128u

#endif
