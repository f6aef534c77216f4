/* Curassow-SLS registers and memory records */

#ifndef CUR_SLS_REGS_H
#define CUR_SLS_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Global registers */
#define CUR_SLS_ID             0x000u
#define CUR_SLS_VERSION        0x004u
#define CUR_SLS_BUILD0         0x008u
#define CUR_SLS_BUILD1         0x00Cu
#define CUR_SLS_IRQ_SUMMARY    0x010u
#define CUR_SLS_BUILD2         0x014u
#define CUR_SLS_CACHE_CTRL     0x020u
#define CUR_SLS_CACHE_CMD      0x024u

#define CUR_SLS_ID_VALUE       0x4355534Cu
#define CUR_SLS_VERSION_VALUE  0x00010002u

/* VERSION fields: 0x00010002 is version 1.2 */
#define CUR_SLS_VERSION_MAJOR(v)    (((uint32_t)(v) >> 16) & 0xFFFFu)
#define CUR_SLS_VERSION_MINOR(v)    ((uint32_t)(v) & 0xFFFFu)

/* BUILD0 and BUILD1 fields */
#define CUR_SLS_BUILD0_PORTS(v)     ((uint32_t)(v) & 0xFFu)
#define CUR_SLS_BUILD0_REDUCERS(v)  (((uint32_t)(v) >> 8) & 0xFFu)
#define CUR_SLS_BUILD0_LANES(v)     (((uint32_t)(v) >> 16) & 0xFFu)
#define CUR_SLS_BUILD0_JOBS(v)      (((uint32_t)(v) >> 24) & 0xFFu)
#define CUR_SLS_BUILD1_READS(v)     ((uint32_t)(v) & 0xFFFFu)
#define CUR_SLS_BUILD1_TRAINING(v)  (((uint32_t)(v) >> 16) & 0x1u)
#define CUR_SLS_BUILD2_CACHE_LINES(v) ((uint32_t)(v) & 0xFFFFu)

/* Hot-row cache: CACHE_CTRL and CACHE_CMD bits */
#define CUR_SLS_CACHE_CTRL_ENABLE      (1u << 0)
#define CUR_SLS_CACHE_CMD_INVALIDATE   (1u << 0)
#define CUR_SLS_CACHE_CMD_UNPIN        (1u << 1)
#define CUR_SLS_CACHE_CMD_CLEAR        (1u << 2)
#define CUR_SLS_CACHE_LINE_BYTES       64u

/* Pin windows, shared by every port */
#define CUR_SLS_PIN_WINDOWS    4u
#define CUR_SLS_PIN_BASE       0x040u
#define CUR_SLS_PIN_STRIDE     0x010u
#define CUR_SLS_PIN_REG(window, offset) \
  (CUR_SLS_PIN_BASE + CUR_SLS_PIN_STRIDE * (uint32_t)(window) + (uint32_t)(offset))

#define CUR_SLS_PIN_BASE_LO    0x0u
#define CUR_SLS_PIN_BASE_HI    0x4u
#define CUR_SLS_PIN_LINES      0x8u
#define CUR_SLS_PIN_CTRL       0xCu
#define CUR_SLS_PIN_CTRL_ENABLE  (1u << 0)
#define CUR_SLS_PIN_BASE_ALIGN   64u

/* Cache counters of each read port, 32 bits and wrapping */
#define CUR_SLS_CACHE_CNT_BASE     0x080u
#define CUR_SLS_CACHE_CNT_STRIDE   0x010u
#define CUR_SLS_CACHE_CNT_REG(port, offset) \
  (CUR_SLS_CACHE_CNT_BASE + CUR_SLS_CACHE_CNT_STRIDE * (uint32_t)(port) + (uint32_t)(offset))

#define CUR_SLS_CACHE_CNT_LOOKUPS        0x0u
#define CUR_SLS_CACHE_CNT_HITS           0x4u
#define CUR_SLS_CACHE_CNT_PIN_OVERFLOWS  0x8u

/* Ring register windows */
#define CUR_SLS_RINGS          4u
#define CUR_SLS_RING_BASE      0x100u
#define CUR_SLS_RING_STRIDE    0x040u
#define CUR_SLS_RING_REG(ring, offset) \
  (CUR_SLS_RING_BASE + CUR_SLS_RING_STRIDE * (uint32_t)(ring) + (uint32_t)(offset))

#define CUR_SLS_RING_CTRL          0x00u
#define CUR_SLS_RING_STATUS        0x04u
#define CUR_SLS_RING_DESC_BASE_LO  0x08u
#define CUR_SLS_RING_DESC_BASE_HI  0x0Cu
#define CUR_SLS_RING_DESC_SIZE     0x10u
#define CUR_SLS_RING_DESC_TAIL     0x14u
#define CUR_SLS_RING_DESC_HEAD     0x18u
#define CUR_SLS_RING_CPL_BASE_LO   0x1Cu
#define CUR_SLS_RING_CPL_BASE_HI   0x20u
#define CUR_SLS_RING_CPL_SIZE      0x24u
#define CUR_SLS_RING_CPL_HEAD      0x28u
#define CUR_SLS_RING_CPL_TAIL      0x2Cu
#define CUR_SLS_RING_IRQ_STATUS    0x30u
#define CUR_SLS_RING_ERR_STATUS    0x34u
#define CUR_SLS_RING_ERR_BAG       0x38u
#define CUR_SLS_RING_ERR_POS       0x3Cu

/* CTRL, STATUS and IRQ_STATUS bits */
#define CUR_SLS_CTRL_ENABLE        (1u << 0)
#define CUR_SLS_CTRL_ABORT         (1u << 1)
#define CUR_SLS_CTRL_IRQ_ENABLE    (1u << 2)
#define CUR_SLS_STATUS_HALTED      (1u << 0)
#define CUR_SLS_STATUS_BUSY        (1u << 1)
#define CUR_SLS_IRQ_DONE           (1u << 0)
#define CUR_SLS_IRQ_ERROR          (1u << 1)
#define CUR_SLS_IRQ_HALTED         (1u << 2)

/* ERR_STATUS fields */
#define CUR_SLS_ERR_STATUS_CODE(v)       ((uint32_t)(v) & 0xFFu)
#define CUR_SLS_ERR_STATUS_DESC_INDEX(v) (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Queue limits and alignment */
#define CUR_SLS_DESC_BASE_ALIGN    128u
#define CUR_SLS_CPL_BASE_ALIGN     16u
#define CUR_SLS_RING_SIZE_MAX      65535u
#define CUR_SLS_CPL_SIZE_MIN       2u

/* Status codes */
#define CUR_SLS_STATUS_OK             0x00u
#define CUR_SLS_STATUS_DESC_ERROR     0x01u
#define CUR_SLS_STATUS_OFFSET_ORDER   0x02u
#define CUR_SLS_STATUS_BAG_TOO_LONG   0x03u
#define CUR_SLS_STATUS_OUT_OF_RANGE   0x04u
#define CUR_SLS_STATUS_READ_ERROR     0x05u
#define CUR_SLS_STATUS_ABORTED        0x06u
#define CUR_SLS_STATUS_WRITE_ERROR    0x07u

/* Descriptor control word fields */
#define CUR_SLS_CTRL_DIM_SHIFT        0
#define CUR_SLS_CTRL_DIM_MASK         0x7FFu
#define CUR_SLS_CTRL_ROW_FMT_SHIFT    12
#define CUR_SLS_CTRL_ROW_FMT_MASK     0x7u
#define CUR_SLS_CTRL_OFFSET64         (1u << 16)
#define CUR_SLS_CTRL_INDEX64          (1u << 17)
#define CUR_SLS_CTRL_WEIGHTS_EN       (1u << 18)
#define CUR_SLS_CTRL_PAD_EN           (1u << 19)
#define CUR_SLS_CTRL_POOL_SHIFT       20
#define CUR_SLS_CTRL_POOL_MASK        0x3u
#define CUR_SLS_CTRL_OUT_FMT_SHIFT    22
#define CUR_SLS_CTRL_OUT_FMT_MASK     0x3u
#define CUR_SLS_CTRL_LOG2_C_SHIFT     24
#define CUR_SLS_CTRL_LOG2_C_MASK      0xFu
#define CUR_SLS_CTRL_BOUNDS_ABORT     (1u << 28)
#define CUR_SLS_CTRL_OP_SHIFT         29
#define CUR_SLS_CTRL_OP_MASK          0x3u
#define CUR_SLS_CTRL_IRQ              (1u << 31)

#define CUR_SLS_DIM_MAX               1024u
#define CUR_SLS_LOG2_C_MIN            4u
#define CUR_SLS_LOG2_C_MAX            12u
#define CUR_SLS_BAG_LEN_MAX           (1u << 24)

enum cur_sls_row_fmt {
  CUR_SLS_ROW_FP32 = 0,
  CUR_SLS_ROW_FP16 = 1,
  CUR_SLS_ROW_BF16 = 2,
  CUR_SLS_ROW_INT8 = 3,
  CUR_SLS_ROW_INT4 = 4,
  CUR_SLS_ROW_E4M3 = 5,
  CUR_SLS_ROW_E5M2 = 6
};

enum cur_sls_pool {
  CUR_SLS_POOL_SUM = 0,
  CUR_SLS_POOL_WEIGHTED = 1,
  CUR_SLS_POOL_MEAN = 2,
  CUR_SLS_POOL_MAX = 3
};

enum cur_sls_out_fmt {
  CUR_SLS_OUT_FP32 = 0,
  CUR_SLS_OUT_BF16 = 1,
  CUR_SLS_OUT_FP16 = 2
};

enum cur_sls_op {
  CUR_SLS_OP_FORWARD = 0,
  CUR_SLS_OP_BACKWARD = 1
};

/* Control word at descriptor byte 0x44: training bits, and cache bits of both variants */
#define CUR_SLS_TRAIN_ADAGRAD         (1u << 0)
#define CUR_SLS_TRAIN_TABLE_BF16      (1u << 1)
#define CUR_SLS_CACHE_NO_ALLOC        (1u << 2)
#define CUR_SLS_CACHE_INVALIDATE      (1u << 3)

/* Build the descriptor control word */
#define CUR_SLS_CTRL_WORD(dim, row_fmt, pool, out_fmt, log2_c, op)                      \
  ((((uint32_t)(dim) & CUR_SLS_CTRL_DIM_MASK) << CUR_SLS_CTRL_DIM_SHIFT) |               \
   (((uint32_t)(row_fmt) & CUR_SLS_CTRL_ROW_FMT_MASK) << CUR_SLS_CTRL_ROW_FMT_SHIFT) |   \
   (((uint32_t)(pool) & CUR_SLS_CTRL_POOL_MASK) << CUR_SLS_CTRL_POOL_SHIFT) |            \
   (((uint32_t)(out_fmt) & CUR_SLS_CTRL_OUT_FMT_MASK) << CUR_SLS_CTRL_OUT_FMT_SHIFT) |   \
   (((uint32_t)(log2_c) & CUR_SLS_CTRL_LOG2_C_MASK) << CUR_SLS_CTRL_LOG2_C_SHIFT) |      \
   (((uint32_t)(op) & CUR_SLS_CTRL_OP_MASK) << CUR_SLS_CTRL_OP_SHIFT))

/*
 * Both records are little endian in memory. The structs match that layout on
 * little-endian hosts only.
 */

/* Descriptor, 128 bytes */
struct cur_sls_desc {
  uint64_t table_base;
  uint32_t row_count;
  uint32_t row_stride;
  uint32_t ctrl;
  uint32_t bag_count;
  uint64_t pad_index;
  uint64_t offsets_addr;
  uint64_t indices_addr;
  uint64_t weights_addr;
  uint64_t out_base;
  uint32_t out_stride;
  uint32_t train_ctrl;
  uint64_t grad_base;
  uint32_t grad_stride;
  uint32_t lr;
  uint32_t eps;
  uint32_t reserved_5c;
  uint64_t state_base;
  uint32_t reserved_68[6];
};

/* Completion record, 16 bytes */
struct cur_sls_cpl {
  uint32_t info;
  uint32_t bags_emitted;
  uint32_t error_bag;
  uint32_t error_pos;
};

#define CUR_SLS_CPL_STATUS(info)      ((uint32_t)(info) & 0xFFu)
#define CUR_SLS_CPL_ZEROED(info)      (((uint32_t)(info) >> 8) & 0x1u)
#define CUR_SLS_CPL_DESC_INDEX(info)  (((uint32_t)(info) >> 16) & 0xFFFFu)

/* Layout checks */
#if defined(__cplusplus)
#define CUR_SLS_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define CUR_SLS_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

CUR_SLS_STATIC_ASSERT(sizeof(struct cur_sls_desc) == 128, "descriptor is 128 bytes");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, row_count) == 0x08, "row_count at 0x08");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, row_stride) == 0x0C, "row_stride at 0x0C");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, ctrl) == 0x10, "ctrl at 0x10");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, bag_count) == 0x14, "bag_count at 0x14");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, pad_index) == 0x18, "pad_index at 0x18");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, offsets_addr) == 0x20, "offsets_addr at 0x20");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, indices_addr) == 0x28, "indices_addr at 0x28");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, weights_addr) == 0x30, "weights_addr at 0x30");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, out_base) == 0x38, "out_base at 0x38");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, out_stride) == 0x40, "out_stride at 0x40");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, train_ctrl) == 0x44, "train_ctrl at 0x44");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, grad_base) == 0x48, "grad_base at 0x48");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, grad_stride) == 0x50, "grad_stride at 0x50");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, lr) == 0x54, "lr at 0x54");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, eps) == 0x58, "eps at 0x58");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_desc, state_base) == 0x60, "state_base at 0x60");
CUR_SLS_STATIC_ASSERT(sizeof(struct cur_sls_cpl) == 16, "completion record is 16 bytes");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_cpl, bags_emitted) == 0x04, "bags_emitted at 0x04");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_cpl, error_bag) == 0x08, "error_bag at 0x08");
CUR_SLS_STATIC_ASSERT(offsetof(struct cur_sls_cpl, error_pos) == 0x0C, "error_pos at 0x0C");

#endif
