#ifndef GXA_REGS_H
#define GXA_REGS_H

#include <stdint.h>

#ifdef __cplusplus
#define GXA_STATIC_ASSERT static_assert
#else
#define GXA_STATIC_ASSERT _Static_assert
#endif

/* REGISTER OFFSETS */
#define GXA_REG_ID                 0x000u
#define GXA_REG_VERSION            0x004u
#define GXA_REG_CTRL               0x008u
#define GXA_REG_STATUS             0x00cu
#define GXA_REG_JOB_BASE_LO        0x010u
#define GXA_REG_JOB_BASE_HI        0x014u
#define GXA_REG_JOB_SIZE           0x018u
#define GXA_REG_JOB_HEAD           0x01cu
#define GXA_REG_JOB_TAIL           0x020u
#define GXA_REG_CPL_BASE_LO        0x030u
#define GXA_REG_CPL_BASE_HI        0x034u
#define GXA_REG_CPL_SIZE           0x038u
#define GXA_REG_CPL_HEAD           0x03cu
#define GXA_REG_CPL_TAIL           0x040u
#define GXA_REG_TIMEOUT            0x050u
#define GXA_REG_ABORT              0x054u
#define GXA_REG_CUR_SEQ            0x058u
#define GXA_REG_NEXT_SEQ           0x05cu
#define GXA_REG_IRQ_STATUS         0x060u
#define GXA_REG_IRQ_ENABLE         0x064u
#define GXA_REG_CNT_JOBS           0x070u
#define GXA_REG_CNT_ERRORS         0x074u
#define GXA_REG_CNT_STRAY_BEATS    0x078u
#define GXA_REG_CNT_DROPPED_WRITES 0x07cu

/* RESET AND FIXED VALUES */
#define GXA_ID_VALUE      0x47584131u
#define GXA_VERSION_VALUE 0x00010001u
#define GXA_TIMEOUT_RESET 0x00100000u
#define GXA_VERSION_MAJOR(v) (((v) >> 16) & 0xffffu)
#define GXA_VERSION_MINOR(v) ((v) & 0xffffu)

/* CTRL */
#define GXA_CTRL_ENABLE (1u << 0)

/* STATUS */
#define GXA_STATUS_BUSY      (1u << 0)
#define GXA_STATUS_ABORT_HIT (1u << 1)
#define GXA_STATUS_CPL_FULL  (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE, write one to clear in IRQ_STATUS */
#define GXA_IRQ_COMPLETION (1u << 0)
#define GXA_IRQ_ERROR      (1u << 1)

/* RINGS */
/* JOB_SIZE and CPL_SIZE hold log2 of the entry count. Base bits below the
 * entry size read as zero. */
#define GXA_RING_SIZE_MIN_LOG2 1u
#define GXA_RING_SIZE_MAX_LOG2 16u
#define GXA_JOB_BASE_ALIGN     128u
#define GXA_CPL_BASE_ALIGN     64u
#define GXA_DESC_BYTES         128u
#define GXA_RECORD_BYTES       64u
#define GXA_RING_MASK(size_log2) ((1u << (size_log2)) - 1u)
#define GXA_CPL_HAS_ROOM(tail, head, size_log2) \
  ((((tail) + 1u) & GXA_RING_MASK(size_log2)) != ((head) & GXA_RING_MASK(size_log2)))

/* DESCRIPTOR */
/* 128 bytes, little endian. Reserved words must be zero. */
typedef struct {
  uint64_t query_base;    /* 0x00 */
  uint64_t nbr_base;      /* 0x08 */
  uint64_t table_base;    /* 0x10 */
  uint64_t out_base;      /* 0x18 */
  uint64_t out_size;      /* 0x20, bytes */
  uint32_t chunk_stride;  /* 0x28, bytes */
  uint32_t head_stride;   /* 0x2c, bytes */
  uint32_t row_stride;    /* 0x30, bytes */
  uint32_t value_offset;  /* 0x34, bytes */
  uint32_t kscale_offset; /* 0x38, bytes, INT8 only */
  uint32_t vscale_offset; /* 0x3c, bytes, INT8 only */
  uint32_t score_scale;   /* 0x40, FP32 bits */
  uint32_t table_bound;   /* 0x44, chunks */
  uint32_t tag;           /* 0x48, copied to the record */
  uint32_t shape;         /* 0x4c, GXA_SHAPE() */
  uint32_t format;        /* 0x50, GXA_FORMAT() */
  uint32_t reserved[11];  /* 0x54 to 0x7f */
} gxa_desc_t;

GXA_STATIC_ASSERT(sizeof(gxa_desc_t) == GXA_DESC_BYTES, "descriptor is 128 bytes");

/* shape word */
#define GXA_SHAPE_QUERY_COUNT_SHIFT 0
#define GXA_SHAPE_HEAD_COUNT_SHIFT  8
#define GXA_SHAPE_HEAD_DIM_SHIFT    16
#define GXA_SHAPE_NBR_COUNT_SHIFT   24
#define GXA_SHAPE(queries, heads, head_dim, nbrs)                                  \
  ((((uint32_t)(queries) & 0xffu) << GXA_SHAPE_QUERY_COUNT_SHIFT) |                \
   (((uint32_t)(heads) & 0xffu) << GXA_SHAPE_HEAD_COUNT_SHIFT) |                   \
   (((uint32_t)(head_dim) & 0xffu) << GXA_SHAPE_HEAD_DIM_SHIFT) |                  \
   (((uint32_t)(nbrs) & 0xffu) << GXA_SHAPE_NBR_COUNT_SHIFT))

/* format word */
#define GXA_FORMAT_CHUNK_LEN_SHIFT  0
#define GXA_FORMAT_CHUNK_LEN_MASK   0x1ffu
#define GXA_FORMAT_GROUP_SIZE_SHIFT 12 /* group size minus one */
#define GXA_FORMAT_GROUP_SIZE_MASK  0xfu
#define GXA_FORMAT_KV_FMT_SHIFT     16
#define GXA_FORMAT_KV_FMT_MASK      0x7u
#define GXA_FORMAT_OUT_FMT_SHIFT    20
#define GXA_FORMAT_MODE_SHIFT       24
#define GXA_FORMAT_MODE_MASK        0x3u
#define GXA_FORMAT_BIAS_EN          (1u << 28)
#define GXA_FORMAT_NAN_PROPAGATE    (1u << 29)
#define GXA_FORMAT_USED_BITS        0x3317f1ffu
#define GXA_FORMAT(chunk_len, kv_fmt, out_fmt, mode)                                     \
  ((((uint32_t)(chunk_len) & GXA_FORMAT_CHUNK_LEN_MASK) << GXA_FORMAT_CHUNK_LEN_SHIFT) | \
   (((uint32_t)(kv_fmt) & GXA_FORMAT_KV_FMT_MASK) << GXA_FORMAT_KV_FMT_SHIFT) |          \
   (((uint32_t)(out_fmt) & 0x1u) << GXA_FORMAT_OUT_FMT_SHIFT) |                          \
   (((uint32_t)(mode) & GXA_FORMAT_MODE_MASK) << GXA_FORMAT_MODE_SHIFT))
/* query heads a key/value head, 1 to 16, to be ORed into GXA_FORMAT() */
#define GXA_FORMAT_GROUP_SIZE(group_size) \
  ((((uint32_t)(group_size) - 1u) & GXA_FORMAT_GROUP_SIZE_MASK) << GXA_FORMAT_GROUP_SIZE_SHIFT)
#define GXA_FORMAT_GROUP_SIZE_OF(format) \
  ((((format) >> GXA_FORMAT_GROUP_SIZE_SHIFT) & GXA_FORMAT_GROUP_SIZE_MASK) + 1u)

enum gxa_kv_fmt {
  GXA_KV_BF16 = 0,
  GXA_KV_FP8_E4M3 = 1,
  GXA_KV_FP8_E5M2 = 2,
  GXA_KV_INT8 = 3
};

enum gxa_out_fmt {
  GXA_OUT_BF16 = 0,
  GXA_OUT_FP32 = 1
};

enum gxa_mode {
  GXA_MODE_ATTENTION = 0,
  GXA_MODE_POOL_SUM = 1,
  GXA_MODE_POOL_MEAN = 2,
  GXA_MODE_POOL_MAX = 3
};

/* NEIGHBOR LIST ENTRY */
typedef struct {
  uint32_t chunk_index;
  uint32_t bias; /* FP32 bits */
} gxa_nbr_t;

GXA_STATIC_ASSERT(sizeof(gxa_nbr_t) == 8, "neighbor entry is 8 bytes");

/* COMPLETION RECORD */
typedef struct {
  uint32_t status_word;   /* 0x00, GXA_RECORD_STATUS() and friends */
  uint32_t seq;           /* 0x04 */
  uint32_t tag;           /* 0x08, 0 for DESC_READ_ERROR */
  uint32_t index_mask;    /* 0x0c, ring index [15:0], no-context mask [31:16] */
  uint32_t masked_nbrs;   /* 0x10, [15:0] */
  uint32_t masked_rows;   /* 0x14 */
  uint32_t zero[10];      /* 0x18 to 0x3f */
} gxa_record_t;

GXA_STATIC_ASSERT(sizeof(gxa_record_t) == GXA_RECORD_BYTES, "record is 64 bytes");

#define GXA_RECORD_STATUS(r)      ((r)->status_word & 0xffu)
#define GXA_RECORD_DETAIL(r)      (((r)->status_word >> 8) & 0xffu)
#define GXA_RECORD_PHASE(r)       (((r)->status_word >> 16) & 0x1u)
#define GXA_RECORD_RING_INDEX(r)  ((r)->index_mask & 0xffffu)
#define GXA_RECORD_NO_CONTEXT(r)  (((r)->index_mask >> 16) & 0xffffu)
#define GXA_RECORD_MASKED_NBRS(r) ((r)->masked_nbrs & 0xffffu)

/* STATUS CODES, higher wins when several apply */
enum gxa_status {
  GXA_STATUS_OK = 0x00,
  GXA_STATUS_NO_CONTEXT = 0x01,
  GXA_STATUS_NONFINITE_RESULT = 0x02,
  GXA_STATUS_NONFINITE_INPUT = 0x03,
  GXA_STATUS_WRITE_ERROR = 0x04,
  GXA_STATUS_QUERY_READ_ERROR = 0x05,
  GXA_STATUS_TIMEOUT = 0x06,
  GXA_STATUS_ABORTED = 0x07,
  GXA_STATUS_DESC_INVALID = 0x08,
  GXA_STATUS_DESC_READ_ERROR = 0x09
};

/* DETAIL OF DESC_INVALID, the first failing check */
enum gxa_desc_detail {
  GXA_DETAIL_RESERVED = 0x01,
  GXA_DETAIL_QUERY_COUNT = 0x02,
  GXA_DETAIL_HEAD_COUNT = 0x03,
  GXA_DETAIL_HEAD_DIM = 0x04,
  GXA_DETAIL_NBR_COUNT = 0x05,
  GXA_DETAIL_CHUNK_LEN = 0x06,
  GXA_DETAIL_KV_FORMAT = 0x07,
  GXA_DETAIL_SCORE_SCALE = 0x08,
  GXA_DETAIL_QUERY_ALIGN = 0x09,
  GXA_DETAIL_NBR_ALIGN = 0x0a,
  GXA_DETAIL_TABLE_ALIGN = 0x0b,
  GXA_DETAIL_SCALE_ALIGN = 0x0c,
  GXA_DETAIL_OUT_ALIGN = 0x0d,
  GXA_DETAIL_OUT_SIZE = 0x0e,
  GXA_DETAIL_GROUP_SIZE = 0x0f,
  GXA_DETAIL_GROUP_POOLED = 0x10
};

/* DETAIL OF DESC_READ_ERROR AND QUERY_READ_ERROR */
enum gxa_read_detail {
  GXA_DETAIL_READ_SLVERR = 0x01,
  GXA_DETAIL_READ_DECERR = 0x02,
  GXA_DETAIL_READ_POISON = 0x03,
  GXA_DETAIL_READ_TIMEOUT = 0x04
};

#endif
