#ifndef EMB_REGS_H
#define EMB_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define EMB_STATIC_ASSERT(condition, message) static_assert(condition, message)
#else
#define EMB_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

/* FIELD ACCESS */
/* masks are in place, so a field reads as (value & MASK) >> SHIFT */
#define EMB_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define EMB_SET(field, x) (((uint32_t)(x) << field##_SHIFT) & field##_MASK)

/* LIMITS */
#define EMB_MAX_TABLES 64u
#define EMB_MAX_RINGS 8u
#define EMB_JOB_TAGS 16u
#define EMB_VERSIONS 4u
#define EMB_MAX_PORTS 4u
#define EMB_CLASSES 8u
#define EMB_DIM_MIN 4u
#define EMB_DIM_MAX 1024u
#define EMB_ERRLOG_DEPTH 64u
#define EMB_RING_LOG2_MIN 1u
#define EMB_RING_LOG2_MAX 15u
#define EMB_ID_VALUE 0x454D4231u
#define EMB_VERSION_VALUE 0x00000100u /* release 1.0: [15:8] major, [7:0] minor */

/* GLOBAL REGISTERS */
#define EMB_REG_ID 0x000u
#define EMB_REG_BUILD 0x004u
#define EMB_REG_STATUS 0x008u
#define EMB_REG_COMMIT 0x00Cu
#define EMB_REG_EPOCH 0x010u
#define EMB_REG_OLDEST_EPOCH 0x014u
#define EMB_REG_INT_STATUS 0x018u
#define EMB_REG_INT_ENABLE 0x01Cu
#define EMB_REG_ERR_LEVEL 0x020u
#define EMB_REG_ERR_OVERFLOW 0x024u
#define EMB_REG_ERR_DATA0 0x028u
#define EMB_REG_ERR_DATA1 0x02Cu
#define EMB_REG_ERR_DATA2 0x030u
#define EMB_REG_ERR_DATA3 0x034u
#define EMB_REG_ERR_POP 0x038u
#define EMB_REG_STREAM_SEQ 0x03Cu
#define EMB_REG_SEGCAP_DIM 0x040u
#define EMB_REG_SEGCAP 0x044u
#define EMB_REG_CACHE_KB 0x048u
#define EMB_REG_BWD_READ_LIMIT 0x04Cu
#define EMB_REG_VERSION 0x050u
#define EMB_REG_CLASS_MASK_SHADOW(c) (0x080u + 4u * (uint32_t)(c))
#define EMB_REG_CLASS_MASK_ACTIVE(c) (0x0A0u + 4u * (uint32_t)(c))
#define EMB_REG_CACHE_HITS(p) (0x0C0u + 0x10u * (uint32_t)(p))
#define EMB_REG_CACHE_MISSES(p) (0x0C4u + 0x10u * (uint32_t)(p))
#define EMB_REG_CACHE_MERGES(p) (0x0C8u + 0x10u * (uint32_t)(p))
#define EMB_REG_CACHE_BYPASS(p) (0x0CCu + 0x10u * (uint32_t)(p))

#define EMB_BUILD_PORTS_SHIFT 0
#define EMB_BUILD_PORTS_MASK 0x000000FFu
#define EMB_BUILD_LANES_SHIFT 8
#define EMB_BUILD_LANES_MASK 0x0000FF00u
#define EMB_BUILD_TABLES_SHIFT 16
#define EMB_BUILD_TABLES_MASK 0x00FF0000u
#define EMB_BUILD_RINGS_SHIFT 24
#define EMB_BUILD_RINGS_MASK 0xFF000000u

#define EMB_STATUS_INIT_DONE (1u << 0)
#define EMB_STATUS_COMMIT_PENDING (1u << 1)
#define EMB_STATUS_IDLE (1u << 2)

#define EMB_SEGCAP_DIM_SHIFT 0
#define EMB_SEGCAP_DIM_MASK 0x000007FFu

#define EMB_BWD_READ_LIMIT_SHIFT 0
#define EMB_BWD_READ_LIMIT_MASK 0x000003FFu
#define EMB_BWD_READ_LIMIT_RESET 16u

#define EMB_CLASS_MASK_WAYS_SHIFT 0
#define EMB_CLASS_MASK_WAYS_MASK 0x000000FFu
#define EMB_CLASS_MASK_RESET 0xFFu

/* INTERRUPTS */
#define EMB_INT_CPL(r) (1u << (r))
#define EMB_INT_FETCH_ERROR(r) (1u << (8 + (r)))
#define EMB_INT_STOPPED(r) (1u << (16 + (r)))
#define EMB_INT_ERRLOG (1u << 24)
#define EMB_INT_ERRLOG_DROP (1u << 25)
#define EMB_INT_COMMIT (1u << 26)

/* RING REGISTERS */
#define EMB_RING(r) (0x100u + 0x40u * (uint32_t)(r))
#define EMB_RING_REG(r, reg) (EMB_RING(r) + (reg))

#define EMB_RING_CMD_BASE_LO 0x00u
#define EMB_RING_CMD_BASE_HI 0x04u
#define EMB_RING_CPL_BASE_LO 0x08u
#define EMB_RING_CPL_BASE_HI 0x0Cu
#define EMB_RING_SIZE 0x10u
#define EMB_RING_PI 0x14u
#define EMB_RING_CI 0x18u
#define EMB_RING_CPL_PI 0x1Cu
#define EMB_RING_CTRL_SHADOW 0x20u
#define EMB_RING_CTRL_ACTIVE 0x24u
#define EMB_RING_CMD 0x28u
#define EMB_RING_STATUS 0x2Cu

#define EMB_RING_CMD_ALIGN 64u
#define EMB_RING_CPL_ALIGN 32u
#define EMB_RING_BASE_HI_MASK 0x0000FFFFu /* address bits [47:32] */

#define EMB_RING_SIZE_LOG2_SHIFT 0
#define EMB_RING_SIZE_LOG2_MASK 0x0000000Fu
#define EMB_RING_INDEX_MASK 0x0000FFFFu /* PI, CI and CPL_PI */

#define EMB_RING_CTRL_ENABLE (1u << 0)
#define EMB_RING_CTRL_WEIGHT_SHIFT 8
#define EMB_RING_CTRL_WEIGHT_MASK 0x0000FF00u

#define EMB_RING_CMD_DRAIN (1u << 0)
#define EMB_RING_CMD_ABORT (1u << 1)
#define EMB_RING_CMD_RESUME (1u << 2)

#define EMB_RING_STATUS_STOPPED (1u << 0)
#define EMB_RING_STATUS_BUSY (1u << 1)
#define EMB_RING_STATUS_FETCH_ERROR (1u << 2)

/* slots of ring entries, k a free-running index */
#define EMB_RING_SLOT(k, log2) ((uint32_t)(k) & ((1u << (log2)) - 1u))
#define EMB_RING_CMD_OFFSET(k, log2) (EMB_CMD_BYTES * EMB_RING_SLOT(k, log2))
#define EMB_RING_CPL_OFFSET(k, log2) (EMB_CPL_BYTES * EMB_RING_SLOT(k, log2))
#define EMB_RING_USED(pi, ci) (((uint32_t)(pi) - (uint32_t)(ci)) & EMB_RING_INDEX_MASK)
#define EMB_RING_PHASE(k, log2) (((uint32_t)(k) >> (log2)) & 1u)

/* TABLE REGISTERS */
#define EMB_TABLE_SHADOW(t) (0x1000u + 0x20u * (uint32_t)(t))
#define EMB_TABLE_ACTIVE(t) (0x2000u + 0x20u * (uint32_t)(t))

#define EMB_TABLE_BASE_LO 0x00u
#define EMB_TABLE_BASE_HI 0x04u
#define EMB_TABLE_ROWS 0x08u
#define EMB_TABLE_DIM 0x0Cu
#define EMB_TABLE_STRIDE 0x10u
#define EMB_TABLE_CONFIG 0x14u
#define EMB_TABLE_VERSION 0x18u /* active window only */

#define EMB_TABLE_BASE_ALIGN 4096u
#define EMB_TABLE_BASE_HI_MASK 0x0000FFFFu
#define EMB_TABLE_DIM_SHIFT 0
#define EMB_TABLE_DIM_MASK 0x000007FFu
#define EMB_TABLE_STRIDE_SHIFT 0
#define EMB_TABLE_STRIDE_MASK 0x000FFFFFu

#define EMB_CONFIG_FORMAT_SHIFT 0
#define EMB_CONFIG_FORMAT_MASK 0x00000007u
#define EMB_CONFIG_SCALE_SHIFT 4
#define EMB_CONFIG_SCALE_MASK 0x00000010u
#define EMB_CONFIG_POLICY_SHIFT 8
#define EMB_CONFIG_POLICY_MASK 0x00000100u
#define EMB_CONFIG_CLASS_SHIFT 16
#define EMB_CONFIG_CLASS_MASK 0x00070000u

#define EMB_VERSION_SLOT_SHIFT 0
#define EMB_VERSION_SLOT_MASK 0x00000003u
#define EMB_VERSION_VALID (1u << 8)

/* FORMATS */
#define EMB_FMT_FP32 0u
#define EMB_FMT_FP16 1u
#define EMB_FMT_BF16 2u
#define EMB_FMT_INT8 3u
#define EMB_FMT_INT4 4u

#define EMB_SCALE_FP16 0u
#define EMB_SCALE_FP32 1u

#define EMB_POLICY_ZERO 0u
#define EMB_POLICY_FAULT 1u

/* bytes of one row, codes then scale and bias for INT8 and INT4 */
#define EMB_SCALE_BYTES(layout) ((layout) == EMB_SCALE_FP32 ? 8u : 4u)
#define EMB_ROW_BYTES(fmt, layout, dim)                                        \
  ((fmt) == EMB_FMT_FP32   ? 4u * (uint32_t)(dim)                              \
   : (fmt) == EMB_FMT_INT8 ? (uint32_t)(dim) + EMB_SCALE_BYTES(layout)          \
   : (fmt) == EMB_FMT_INT4 ? ((uint32_t)(dim) + 1u) / 2u + EMB_SCALE_BYTES(layout) \
                           : 2u * (uint32_t)(dim))

/* COMMANDS */
#define EMB_CMD_BYTES 64u

#define EMB_OP_NOP 0u
#define EMB_OP_FORWARD 1u
#define EMB_OP_BACKWARD 2u

#define EMB_FLAG_BARRIER (1u << 0)
#define EMB_FLAG_INDEX64 (1u << 1)
#define EMB_FLAG_WEIGHTS (1u << 2)
#define EMB_FLAG_OUT_MEMORY (1u << 3)
#define EMB_FLAG_IRQ (1u << 4)

#define EMB_MODE_POOL_SHIFT 0
#define EMB_MODE_POOL_MASK 0x03u
#define EMB_MODE_OFMT_SHIFT 2
#define EMB_MODE_OFMT_MASK 0x0Cu
#define EMB_MODE_OPT_SHIFT 4
#define EMB_MODE_OPT_MASK 0x10u
#define EMB_MODE(pool, ofmt, opt)                                              \
  ((uint8_t)(EMB_SET(EMB_MODE_POOL, pool) | EMB_SET(EMB_MODE_OFMT, ofmt) |     \
             EMB_SET(EMB_MODE_OPT, opt)))

#define EMB_POOL_SUM 0u
#define EMB_POOL_WSUM 1u
#define EMB_POOL_MEAN 2u
#define EMB_POOL_MAX 3u

#define EMB_OFMT_FP32 0u
#define EMB_OFMT_FP16 1u
#define EMB_OFMT_BF16 2u

#define EMB_OPT_SGD 0u
#define EMB_OPT_ADAGRAD 1u

#pragma pack(push, 1)

struct emb_cmd {
  uint8_t opcode;
  uint8_t flags;
  uint8_t table;
  uint8_t mode;
  uint32_t bags;
  uint64_t offsets;
  uint64_t indices;
  uint64_t weights;
  uint64_t output;        /* gradient address for backward */
  uint32_t output_stride; /* gradient stride for backward */
  uint32_t cookie;
  float learning_rate;
  float epsilon;
  uint64_t adagrad_state;
};

/* COMPLETION RECORDS */
struct emb_cpl {
  uint8_t status;
  uint8_t ring;
  uint8_t tag;
  uint8_t flags;
  uint32_t cookie;
  uint32_t epoch;
  uint32_t bags;
  uint32_t zero_rows;
  uint32_t first_seq;
  uint16_t cmd_index;
  uint8_t table;
  uint8_t version;
  uint32_t reserved;
};

#pragma pack(pop)

#define EMB_CPL_BYTES 32u
#define EMB_CPL_FLAG_ZERO_ROWS (1u << 0)
#define EMB_CPL_FLAG_PHASE (1u << 7)

EMB_STATIC_ASSERT(sizeof(float) == 4, "FP32 fields");
EMB_STATIC_ASSERT(sizeof(struct emb_cmd) == EMB_CMD_BYTES, "command size");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, bags) == 0x04, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, offsets) == 0x08, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, indices) == 0x10, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, weights) == 0x18, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, output) == 0x20, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, output_stride) == 0x28, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, cookie) == 0x2C, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, learning_rate) == 0x30, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, epsilon) == 0x34, "command layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cmd, adagrad_state) == 0x38, "command layout");
EMB_STATIC_ASSERT(sizeof(struct emb_cpl) == EMB_CPL_BYTES, "completion size");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, cookie) == 0x04, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, epoch) == 0x08, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, bags) == 0x0C, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, zero_rows) == 0x10, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, first_seq) == 0x14, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, cmd_index) == 0x18, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, table) == 0x1A, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, version) == 0x1B, "completion layout");
EMB_STATIC_ASSERT(offsetof(struct emb_cpl, reserved) == 0x1C, "completion layout");

/* COMPLETION STATUS */
#define EMB_ST_OK 0u
#define EMB_ST_INDEX_FAULT 1u
#define EMB_ST_ROW_FAULT 2u
#define EMB_ST_CTRL_ERROR 3u
#define EMB_ST_WRITE_ERROR 4u
#define EMB_ST_ABORTED 5u
#define EMB_ST_UNSUPPORTED 6u
#define EMB_ST_BAD_TABLE 7u
#define EMB_ST_BAD_COMMAND 8u
#define EMB_ST_BAD_OFFSETS 9u

/* ERROR LOG */
#define EMB_ERR0_CODE_SHIFT 0
#define EMB_ERR0_CODE_MASK 0x000000FFu
#define EMB_ERR0_TAG_SHIFT 8
#define EMB_ERR0_TAG_MASK 0x00000F00u
#define EMB_ERR0_RING_SHIFT 12
#define EMB_ERR0_RING_MASK 0x0000F000u
#define EMB_ERR0_TABLE_SHIFT 16
#define EMB_ERR0_TABLE_MASK 0x00FF0000u
#define EMB_ERR0_FAULT (1u << 24)

#define EMB_ERR_INDEX_RANGE 1u
#define EMB_ERR_ROW_SLVERR 2u
#define EMB_ERR_ROW_DECERR 3u
#define EMB_ERR_CTRL_SLVERR 4u
#define EMB_ERR_CTRL_DECERR 5u
#define EMB_ERR_WRITE 6u
#define EMB_ERR_CMD_FETCH 7u
#define EMB_ERR_BAD_OFFSETS 8u

/* STREAM SIDEBAND */
#define EMB_TUSER_TAG_SHIFT 0
#define EMB_TUSER_TAG_MASK 0x0Fu
#define EMB_TUSER_EMPTY (1u << 4)
#define EMB_TUSER_ERROR (1u << 5)
#define EMB_TUSER_ABORTED (1u << 6)
#define EMB_TUSER_FIRST (1u << 7)

/* CANONICAL NANS */
#define EMB_FP32_QNAN 0x7FC00000u
#define EMB_FP16_QNAN 0x7E00u
#define EMB_BF16_QNAN 0x7FC0u

#endif
