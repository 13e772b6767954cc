#ifndef GXA_REF_H
#define GXA_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * MEMORY
 *
 * The model reads its own sparse byte memory, held on the C side. The
 * testbench fills it with gxa_ref_mem_write32() (the same data it loads into
 * the AXI memory model), registers the read faults that the memory model
 * will give, and then runs one job from its descriptor address. Faults are
 * per 64-byte beat: a beat is hit when its beat address lies in a registered
 * range. Rate-based faults of the memory model are registered after the job
 * from the memory model's fault log, which is stable because the memory
 * model keeps the fate of a beat address once drawn.
 *
 * The DUT's output is handed back word by word with gxa_ref_dut_write32()
 * and judged by gxa_ref_check(). Every function takes and returns plain
 * integers so it can be imported over DPI-C without svdpi.h.
 */

/* STATUS AND DETAIL CODES */
enum {
  GXA_OK = 0x00,
  GXA_NO_CONTEXT = 0x01,
  GXA_NONFINITE_RESULT = 0x02,
  GXA_NONFINITE_INPUT = 0x03,
  GXA_WRITE_ERROR = 0x04,
  GXA_QUERY_READ_ERROR = 0x05,
  GXA_TIMEOUT = 0x06,
  GXA_ABORTED = 0x07,
  GXA_DESC_INVALID = 0x08,
  GXA_DESC_READ_ERROR = 0x09
};

enum {
  GXA_DETAIL_NONE = 0,
  GXA_DETAIL_RESERVED,
  GXA_DETAIL_QUERY_COUNT,
  GXA_DETAIL_HEAD_COUNT,
  GXA_DETAIL_HEAD_DIM,
  GXA_DETAIL_NBR_COUNT,
  GXA_DETAIL_CHUNK_LEN,
  GXA_DETAIL_KV_FORMAT,
  GXA_DETAIL_SCORE_SCALE,
  GXA_DETAIL_QUERY_ALIGN,
  GXA_DETAIL_NBR_ALIGN,
  GXA_DETAIL_TABLE_ALIGN,
  GXA_DETAIL_SCALE_ALIGN,
  GXA_DETAIL_OUT_ALIGN,
  GXA_DETAIL_OUT_SIZE,
  GXA_DETAIL_GROUP_SIZE,
  GXA_DETAIL_GROUP_POOLED
};

/* fault kinds, the read ones equal to the read error detail codes */
enum {
  GXA_FAULT_SLVERR = 1,
  GXA_FAULT_DECERR = 2,
  GXA_FAULT_POISON = 3,
  GXA_FAULT_UNANSWERED = 4,
  GXA_FAULT_WRITE_SLVERR = 5,
  GXA_FAULT_WRITE_DECERR = 6
};

/* formats and modes */
enum { GXA_KV_BF16 = 0, GXA_KV_E4M3 = 1, GXA_KV_E5M2 = 2, GXA_KV_INT8 = 3 };
enum { GXA_OUT_BF16 = 0, GXA_OUT_FP32 = 1 };
enum { GXA_MODE_ATTN = 0, GXA_MODE_SUM = 1, GXA_MODE_MEAN = 2, GXA_MODE_MAX = 3 };

/* reasons the outcome is not fully determined by the inputs */
enum {
  GXA_UNSURE_DETAIL = 1,      /* detail depends on arrival order */
  GXA_UNSURE_TIMEOUT = 2,     /* an unanswered beat may or may not be read */
  GXA_UNSURE_COUNTS = 4,      /* counts unspecified for this status */
  GXA_UNSURE_OUTPUT = 8       /* output not written or unspecified */
};

/* SET-UP */
void gxa_ref_reset(void);
void gxa_ref_set_reduced(int reduced);
void gxa_ref_mem_write32(uint64_t addr, uint32_t data);
uint32_t gxa_ref_mem_read32(uint64_t addr);
void gxa_ref_fault_add(uint64_t base, uint64_t size, int kind);
void gxa_ref_fault_clear(void);

/* RUN: returns the status */
int gxa_ref_run(uint64_t desc_addr, int aborted);

/* RESULTS */
int gxa_ref_status(void);
int gxa_ref_detail(void);
uint32_t gxa_ref_masked_neighbors(void);
uint32_t gxa_ref_masked_rows(void);
uint32_t gxa_ref_no_context_mask(void);
uint32_t gxa_ref_tag(void);
int gxa_ref_unsure(void);
uint64_t gxa_ref_out_base(void);
uint32_t gxa_ref_out_bytes(void);       /* bytes the job writes, 0 if none */
uint32_t gxa_ref_out_word(uint32_t index);  /* expected image, 32-bit words */
double gxa_ref_out_value(uint32_t element); /* FP64 reference element */
uint32_t gxa_ref_elements(void);

/* CHECKS: returns the number of failing elements of the job */
void gxa_ref_dut_write32(uint32_t index, uint32_t data);
int gxa_ref_check(int verbose);
uint32_t gxa_ref_stat_elements(void);   /* over all checks since reset */
uint32_t gxa_ref_stat_ulp_misses(void);
double gxa_ref_stat_worst_error(void);  /* in units of 2^-9 x max|V| */

/* FORMAT CONVERSIONS, exposed for the cross-check */
double gxa_ref_bf16_to_double(uint32_t bits);
double gxa_ref_fp32_to_double(uint32_t bits);
double gxa_ref_fp8_to_double(uint32_t bits, int e5m2);
uint32_t gxa_ref_double_to_bf16(double value);
uint32_t gxa_ref_double_to_fp32(double value);

#ifdef __cplusplus
}
#endif

#endif
