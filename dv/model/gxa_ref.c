#include "gxa_ref.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// SIZES
#define FULL_QUERIES 64
#define FULL_HEADS 16
#define FULL_NEIGHBORS 32
#define FULL_CHUNK_LEN 256
#define FULL_DIM 128
#define REDUCED_QUERIES 4
#define REDUCED_HEADS 2
#define REDUCED_NEIGHBORS 4
#define REDUCED_CHUNK_LEN 16
#define REDUCED_DIM 32

#define BEAT 64u
#define MAX_ELEMENTS (FULL_HEADS * FULL_QUERIES * FULL_DIM)
// Format word fields, output format [20] and group size [15:12] included.
#define FORMAT_USED_BITS 0x3317f1ffu
#define FP32_QNAN 0x7fc00000u
#define BF16_QNAN 0x7fc0u

// SPARSE MEMORY
#define PAGE_BYTES 4096u
#define TABLE_SLOTS 65536u

typedef struct page {
  uint64_t number;
  struct page *next;
  uint8_t bytes[PAGE_BYTES];
} page_t;

static page_t *pages[TABLE_SLOTS];

static unsigned page_slot(uint64_t number) {
  return (unsigned)((number * 0x9e3779b97f4a7c15ull) >> 48) & (TABLE_SLOTS - 1);
}

static page_t *page_find(uint64_t number, int create) {
  unsigned slot = page_slot(number);
  for (page_t *p = pages[slot]; p; p = p->next)
    if (p->number == number) return p;
  if (!create) return NULL;
  page_t *p = (page_t *)calloc(1, sizeof(page_t));
  if (!p) {
    fprintf(stderr, "gxa_ref: out of memory\n");
    exit(2);
  }
  p->number = number;
  p->next = pages[slot];
  pages[slot] = p;
  return p;
}

static void mem_clear(void) {
  for (unsigned i = 0; i < TABLE_SLOTS; i++) {
    page_t *p = pages[i];
    while (p) {
      page_t *next = p->next;
      free(p);
      p = next;
    }
    pages[i] = NULL;
  }
}

static uint8_t mem_byte(uint64_t addr) {
  page_t *p = page_find(addr / PAGE_BYTES, 0);
  return p ? p->bytes[addr % PAGE_BYTES] : 0;
}

static uint32_t mem_u32(uint64_t addr) {
  uint32_t v = 0;
  for (int i = 3; i >= 0; i--) v = (v << 8) | mem_byte(addr + (uint64_t)i);
  return v;
}

static uint64_t mem_u64(uint64_t addr) {
  return (uint64_t)mem_u32(addr) | ((uint64_t)mem_u32(addr + 4) << 32);
}

void gxa_ref_mem_write32(uint64_t addr, uint32_t data) {
  for (int i = 0; i < 4; i++) {
    uint64_t a = addr + (uint64_t)i;
    page_find(a / PAGE_BYTES, 1)->bytes[a % PAGE_BYTES] = (uint8_t)(data >> (8 * i));
  }
}

uint32_t gxa_ref_mem_read32(uint64_t addr) { return mem_u32(addr); }

// FAULTS
typedef struct {
  uint64_t base;
  uint64_t size;
  int kind;
} fault_t;

static fault_t *faults;
static size_t fault_count;
static size_t fault_room;

void gxa_ref_fault_add(uint64_t base, uint64_t size, int kind) {
  if (fault_count == fault_room) {
    fault_room = fault_room ? 2 * fault_room : 64;
    faults = (fault_t *)realloc(faults, fault_room * sizeof(fault_t));
    if (!faults) {
      fprintf(stderr, "gxa_ref: out of memory\n");
      exit(2);
    }
  }
  faults[fault_count].base = base;
  faults[fault_count].size = size;
  faults[fault_count].kind = kind;
  fault_count++;
}

void gxa_ref_fault_clear(void) { fault_count = 0; }

typedef struct {
  int resp;  // 0, 2 SLVERR, 3 DECERR
  int poison;
  int unanswered;
} beat_fault_t;

static int fault_hits(const fault_t *f, uint64_t beat) {
  return beat >= f->base && beat - f->base < f->size;
}

// A beat with both a response error and poison reports the response error,
// because RRESP is the stronger statement about the beat.
static beat_fault_t read_fault(uint64_t addr) {
  beat_fault_t r = {0, 0, 0};
  uint64_t beat = addr & ~(uint64_t)(BEAT - 1);
  for (size_t i = 0; i < fault_count; i++) {
    if (!fault_hits(&faults[i], beat)) continue;
    switch (faults[i].kind) {
      case GXA_FAULT_SLVERR:
        if (!r.resp) r.resp = 2;
        break;
      case GXA_FAULT_DECERR:
        if (!r.resp) r.resp = 3;
        break;
      case GXA_FAULT_POISON:
        r.poison = 1;
        break;
      case GXA_FAULT_UNANSWERED:
        r.unanswered = 1;
        break;
      default:
        break;
    }
  }
  return r;
}

static int write_fault(uint64_t addr) {
  uint64_t beat = addr & ~(uint64_t)(BEAT - 1);
  for (size_t i = 0; i < fault_count; i++) {
    if (!fault_hits(&faults[i], beat)) continue;
    if (faults[i].kind == GXA_FAULT_WRITE_SLVERR) return 2;
    if (faults[i].kind == GXA_FAULT_WRITE_DECERR) return 3;
  }
  return 0;
}

static int read_detail(beat_fault_t f) {
  if (f.unanswered) return 4;
  if (f.resp == 2) return 1;
  if (f.resp == 3) return 2;
  if (f.poison) return 3;
  return 0;
}

// FORMAT CONVERSIONS
// The conversions give the exact value of a code, subnormals included. Inputs
// pass through the flush below before they enter the arithmetic. Codes are
// taken apart and built up in integers rather than through float, because a
// host FP mode with flush-to-zero or denormals-are-zero would otherwise
// flush the subnormal outputs this model must format.
static double binary_to_double(uint32_t bits, int mantissa_bits, int exponent_bits) {
  uint32_t mantissa = bits & ((1u << mantissa_bits) - 1);
  uint32_t biased = (bits >> mantissa_bits) & ((1u << exponent_bits) - 1);
  uint32_t top = (1u << exponent_bits) - 1;
  int bias = (1 << (exponent_bits - 1)) - 1;
  int negative = (bits >> (mantissa_bits + exponent_bits)) & 1;
  double mag;
  if (biased == top) mag = mantissa ? NAN : INFINITY;
  else if (biased == 0) mag = ldexp((double)mantissa, 1 - bias - mantissa_bits);
  else mag = ldexp((double)(mantissa | 1u << mantissa_bits), (int)biased - bias - mantissa_bits);
  return negative ? -mag : mag;
}

double gxa_ref_fp32_to_double(uint32_t bits) { return binary_to_double(bits, 23, 8); }

double gxa_ref_bf16_to_double(uint32_t bits) { return binary_to_double(bits & 0xffffu, 7, 8); }

double gxa_ref_fp8_to_double(uint32_t bits, int e5m2) {
  int sign = (bits >> 7) & 1;
  double mag;
  if (e5m2) {
    int e = (bits >> 2) & 0x1f;
    int m = bits & 3;
    if (e == 31) mag = m ? NAN : INFINITY;
    else if (e == 0) mag = ldexp(m, -16);
    else mag = ldexp(4 + m, e - 17);
  } else {
    // E4M3 has no infinity, and only S.1111.111 is NaN
    int e = (bits >> 3) & 0xf;
    int m = bits & 7;
    if (e == 15 && m == 7) mag = NAN;
    else if (e == 0) mag = ldexp(m, -9);
    else mag = ldexp(8 + m, e - 10);
  }
  return sign ? -mag : mag;
}

static double int8_to_double(uint32_t bits) { return (double)(int8_t)(uint8_t)bits; }

// SUBNORMAL FLUSH, to zero of the same sign below the format's smallest normal
static double flush(double x, int min_exp) {
  if (isfinite(x) && x != 0.0 && fabs(x) < ldexp(1.0, min_exp)) return copysign(0.0, x);
  return x;
}

static double input_fp32(uint32_t bits) { return flush(gxa_ref_fp32_to_double(bits), -126); }

static double input_bf16(uint32_t bits) { return flush(gxa_ref_bf16_to_double(bits), -126); }

static double input_fp8(uint32_t bits, int e5m2) {
  return flush(gxa_ref_fp8_to_double(bits, e5m2), e5m2 ? -14 : -6);
}

// ROUNDING to an 8-bit exponent format, nearest even, with gradual underflow.
// The quantum is taken at the exponent of the value, clamped at the smallest
// normal, so a subnormal result and a carry into the next binade both fall
// out of the same sum.
static uint32_t double_to_binary(double value, int mantissa_bits) {
  uint32_t sign = signbit(value) ? 1u << (mantissa_bits + 8) : 0;
  uint32_t inf = 0xffu << mantissa_bits;
  double a = fabs(value);
  if (a == 0.0) return sign;
  if (isinf(a)) return sign | inf;
  int k;
  frexp(a, &k);
  int e = k - 1;
  if (e > 127) return sign | inf;
  if (e < -126) e = -126;
  double steps = nearbyint(ldexp(a, mantissa_bits - e));
  uint32_t bits = ((uint32_t)(e + 127) << mantissa_bits) + (uint32_t)steps - (1u << mantissa_bits);
  return sign | (bits >= inf ? inf : bits);
}

uint32_t gxa_ref_double_to_fp32(double value) {
  if (isnan(value)) return FP32_QNAN;
  return double_to_binary(value, 23);
}

uint32_t gxa_ref_double_to_bf16(double value) {
  if (isnan(value)) return BF16_QNAN;
  return double_to_binary(value, 7);
}

static double bf16_ulp(double value) {
  double a = fabs(value);
  if (a == 0.0 || !isfinite(a)) return ldexp(1.0, -133);
  int k;
  frexp(a, &k);
  int e = k - 1;
  if (e < -126) e = -126;
  return ldexp(1.0, e - 7);
}

// JOB STATE
typedef struct {
  uint64_t query_base, nbr_base, table_base, out_base, out_size;
  uint32_t chunk_stride, head_stride, row_stride, value_offset;
  uint32_t kscale_offset, vscale_offset, score_scale, table_bound, tag;
  uint32_t shape, format;
  int query_count, head_count, head_dim, nbr_count, chunk_len;
  int kv_fmt, out_fmt, mode, bias_en, nan_propagate, group_size;
} desc_t;

typedef struct {
  int status, detail, unsure;
  uint32_t masked_neighbors, masked_rows, no_context_mask, tag;
  uint64_t out_base;
  uint32_t out_bytes, elements;
  int out_fmt, mode, head_count, rows, head_dim;
} result_t;

static int reduced;
static desc_t job;
static result_t res;

static double ref_value[MAX_ELEMENTS];
static uint8_t row_kind[FULL_HEADS * FULL_QUERIES];
static double head_max_abs[FULL_HEADS];  // max |V| over unmasked rows
static double col_lo[FULL_HEADS * FULL_DIM];
static double col_hi[FULL_HEADS * FULL_DIM];
static uint32_t dut_words[MAX_ELEMENTS];

static uint32_t stat_elements;
static uint32_t stat_ulp_misses;
static double stat_worst;

void gxa_ref_set_reduced(int value) { reduced = value != 0; }

void gxa_ref_reset(void) {
  mem_clear();
  gxa_ref_fault_clear();
  memset(&res, 0, sizeof(res));
  stat_elements = 0;
  stat_ulp_misses = 0;
  stat_worst = 0.0;
}

static void decode(uint64_t addr, desc_t *d) {
  d->query_base = mem_u64(addr + 0x00);
  d->nbr_base = mem_u64(addr + 0x08);
  d->table_base = mem_u64(addr + 0x10);
  d->out_base = mem_u64(addr + 0x18);
  d->out_size = mem_u64(addr + 0x20);
  d->chunk_stride = mem_u32(addr + 0x28);
  d->head_stride = mem_u32(addr + 0x2c);
  d->row_stride = mem_u32(addr + 0x30);
  d->value_offset = mem_u32(addr + 0x34);
  d->kscale_offset = mem_u32(addr + 0x38);
  d->vscale_offset = mem_u32(addr + 0x3c);
  d->score_scale = mem_u32(addr + 0x40);
  d->table_bound = mem_u32(addr + 0x44);
  d->tag = mem_u32(addr + 0x48);
  d->shape = mem_u32(addr + 0x4c);
  d->format = mem_u32(addr + 0x50);
  d->query_count = d->shape & 0xff;
  d->head_count = (d->shape >> 8) & 0xff;
  d->head_dim = (d->shape >> 16) & 0xff;
  d->nbr_count = (d->shape >> 24) & 0xff;
  d->chunk_len = d->format & 0x1ff;
  d->kv_fmt = (d->format >> 16) & 7;
  d->out_fmt = (d->format >> 20) & 1;
  d->mode = (d->format >> 24) & 3;
  d->bias_en = (d->format >> 28) & 1;
  d->nan_propagate = (d->format >> 29) & 1;
  d->group_size = (int)((d->format >> 12) & 0xf) + 1;
}

static uint32_t row_bytes(const desc_t *d) {
  return d->kv_fmt == GXA_KV_BF16 ? 2u * (uint32_t)d->head_dim : (uint32_t)d->head_dim;
}

static uint32_t row_footprint(const desc_t *d) {
  uint32_t b = row_bytes(d);
  return b <= 64 ? 64 : b <= 128 ? 128 : 256;
}

static int fp32_finite(uint32_t bits) { return ((bits >> 23) & 0xff) != 0xff; }

// DESCRIPTOR CHECKS
static int check_desc(uint64_t addr, const desc_t *d) {
  int max_q = reduced ? REDUCED_QUERIES : FULL_QUERIES;
  int max_h = reduced ? REDUCED_HEADS : FULL_HEADS;
  int max_n = reduced ? REDUCED_NEIGHBORS : FULL_NEIGHBORS;
  int max_c = reduced ? REDUCED_CHUNK_LEN : FULL_CHUNK_LEN;
  int max_d = reduced ? REDUCED_DIM : FULL_DIM;
  int attention = d->mode == GXA_MODE_ATTN;

  for (uint64_t a = 0x54; a < 0x80; a++)
    if (mem_byte(addr + a)) return GXA_DETAIL_RESERVED;
  if (d->format & ~FORMAT_USED_BITS) return GXA_DETAIL_RESERVED;
  if (d->query_count < 1 || d->query_count > max_q) return GXA_DETAIL_QUERY_COUNT;
  if (d->head_count < 1 || d->head_count > max_h) return GXA_DETAIL_HEAD_COUNT;
  if ((d->head_dim != 32 && d->head_dim != 64 && d->head_dim != 96 && d->head_dim != 128) ||
      d->head_dim > max_d)
    return GXA_DETAIL_HEAD_DIM;
  if (d->nbr_count < 1 || d->nbr_count > max_n) return GXA_DETAIL_NBR_COUNT;
  if (d->chunk_len < 1 || d->chunk_len > max_c) return GXA_DETAIL_CHUNK_LEN;
  if (d->kv_fmt > 3) return GXA_DETAIL_KV_FORMAT;
  if (attention && (!fp32_finite(d->score_scale) || (d->score_scale & 0x7fffffffu) == 0))
    return GXA_DETAIL_SCORE_SCALE;
  if (attention && d->query_base % BEAT) return GXA_DETAIL_QUERY_ALIGN;
  if (d->nbr_base % BEAT) return GXA_DETAIL_NBR_ALIGN;

  uint32_t fp = row_footprint(d);
  if (d->table_base % fp || d->chunk_stride % fp || d->head_stride % fp || d->row_stride % fp ||
      d->value_offset % fp || d->row_stride == 0)
    return GXA_DETAIL_TABLE_ALIGN;
  if (d->kv_fmt == GXA_KV_INT8 && (d->kscale_offset % BEAT || d->vscale_offset % BEAT))
    return GXA_DETAIL_SCALE_ALIGN;
  if (d->out_base % BEAT) return GXA_DETAIL_OUT_ALIGN;

  uint64_t rows = attention ? (uint64_t)d->query_count : 1;
  uint64_t need = (uint64_t)d->head_count * rows * (uint64_t)d->head_dim *
                  (d->out_fmt == GXA_OUT_FP32 ? 4u : 2u);
  if (d->out_size < need) return GXA_DETAIL_OUT_SIZE;
  if (d->head_count % d->group_size) return GXA_DETAIL_GROUP_SIZE;
  if (!attention && d->group_size > 1) return GXA_DETAIL_GROUP_POOLED;
  return GXA_DETAIL_NONE;
}

// READ TRACKING
typedef struct {
  int timeout;        // an answered-never beat that the job reads
  int timeout_ports;  // bit per port seen
  int query_error;
  int query_detail;
  int query_details;  // bit per detail seen
  int nonfinite_input;
  int nonfinite_result;
} flags_t;

static void note_timeout(flags_t *f, int port) {
  f->timeout = 1;
  f->timeout_ports |= port < 0 ? 3 : 1 << port;
}

// Scans the beats of [addr, addr + bytes). Returns 1 when a response error or
// poison was seen.
static int scan_beats(flags_t *f, uint64_t addr, uint32_t bytes, int port, int *detail_out) {
  int bad = 0;
  uint32_t beats = (bytes + BEAT - 1) / BEAT;
  for (uint32_t b = 0; b < beats; b++) {
    beat_fault_t bf = read_fault(addr + (uint64_t)b * BEAT);
    if (bf.unanswered) note_timeout(f, port);
    if (bf.resp || bf.poison) {
      if (!bad && detail_out) *detail_out = read_detail(bf);
      bad = 1;
    }
  }
  return bad;
}

// Rows of a neighbor masked by its scales may or may not be read.
static int maybe_read_unsure(uint64_t addr, uint32_t bytes) {
  uint32_t beats = (bytes + BEAT - 1) / BEAT;
  for (uint32_t b = 0; b < beats; b++)
    if (read_fault(addr + (uint64_t)b * BEAT).unanswered) return 1;
  return 0;
}

static double element(const desc_t *d, uint64_t row_addr, int i) {
  switch (d->kv_fmt) {
    case GXA_KV_BF16:
      return input_bf16(mem_byte(row_addr + 2u * i) |
                        ((uint32_t)mem_byte(row_addr + 2u * i + 1) << 8));
    case GXA_KV_E4M3:
      return input_fp8(mem_byte(row_addr + i), 0);
    case GXA_KV_E5M2:
      return input_fp8(mem_byte(row_addr + i), 1);
    default:
      return int8_to_double(mem_byte(row_addr + i));
  }
}

// Reads one scale vector. Returns 1 when the neighbor must be masked. Only
// +0 and -0 count as zero, so a subnormal scale passes the check and is then
// flushed to zero.
static int scale_vector(flags_t *f, uint64_t addr, int chunk_len, int port, double *scale) {
  int bad = scan_beats(f, addr, 4u * (uint32_t)chunk_len, port, NULL);
  for (int r = 0; r < chunk_len; r++) {
    uint32_t bits = mem_u32(addr + 4u * (uint32_t)r);
    scale[r] = input_fp32(bits);
    if (!fp32_finite(bits) || (bits & 0x7fffffffu) == 0) bad = 1;
  }
  return bad;
}

// PER-HEAD TOKENS
typedef struct {
  int count;
  int room;
  double *key;     // count x head_dim
  double *value;   // count x head_dim, value scale applied
  double *kscale;  // count
  double *bias;    // count
} tokens_t;

static void tokens_grow(tokens_t *t, int dim) {
  if (t->count < t->room) return;
  t->room = t->room ? 2 * t->room : 256;
  t->key = (double *)realloc(t->key, (size_t)t->room * dim * sizeof(double));
  t->value = (double *)realloc(t->value, (size_t)t->room * dim * sizeof(double));
  t->kscale = (double *)realloc(t->kscale, (size_t)t->room * sizeof(double));
  t->bias = (double *)realloc(t->bias, (size_t)t->room * sizeof(double));
  if (!t->key || !t->value || !t->kscale || !t->bias) {
    fprintf(stderr, "gxa_ref: out of memory\n");
    exit(2);
  }
}

static void tokens_free(tokens_t *t) {
  free(t->key);
  free(t->value);
  free(t->kscale);
  free(t->bias);
  memset(t, 0, sizeof(*t));
}

// ATTENTION ROW
// Two-pass softmax in FP64: the maximum first, then the weights and sums.
static void attend(const desc_t *d, const tokens_t *t, const double *query, double scale,
                   double *out, int *overflow) {
  int dim = d->head_dim;
  double *score = (double *)malloc((size_t)t->count * sizeof(double));
  if (!score) exit(2);
  *overflow = 0;
  for (int i = 0; i < t->count; i++) {
    const double *k = t->key + (size_t)i * dim;
    double dot = 0.0;
    int operands_finite = 1;
    for (int j = 0; j < dim; j++) {
      dot += query[j] * k[j];
      if (!isfinite(k[j])) operands_finite = 0;
    }
    double combined = scale * t->kscale[i];
    double scaled = dot * combined;
    double s = scaled + t->bias[i];
    // The engine forms the score in FP32, so an FP32 overflow from finite
    // operands is a non-finite score even where FP64 stays finite.
    if (operands_finite && (isinf((float)dot) || isinf((float)combined) ||
                            isinf((float)scaled) || isinf((float)s)))
      *overflow = 1;
    score[i] = s;
  }

  double m = -INFINITY;
  int any_nan = 0;
  for (int i = 0; i < t->count; i++) {
    if (isnan(score[i])) any_nan = 1;
    else if (score[i] > m) m = score[i];
  }
  double l = 0.0;
  for (int j = 0; j < dim; j++) out[j] = 0.0;
  for (int i = 0; i < t->count; i++) {
    double w = exp(score[i] - m);
    l += w;
    const double *v = t->value + (size_t)i * dim;
    for (int j = 0; j < dim; j++) out[j] += w * v[j];
  }
  for (int j = 0; j < dim; j++) out[j] = any_nan ? NAN : out[j] / l;
  free(score);
}

static void pool(const desc_t *d, const tokens_t *t, double *out) {
  int dim = d->head_dim;
  for (int j = 0; j < dim; j++) {
    double acc = d->mode == GXA_MODE_MAX ? -INFINITY : 0.0;
    for (int i = 0; i < t->count; i++) {
      double v = t->value[(size_t)i * dim + j];
      if (d->mode == GXA_MODE_MAX) acc = (isnan(v) || isnan(acc)) ? NAN : fmax(acc, v);
      else acc += v;
    }
    if (d->mode == GXA_MODE_MEAN) acc /= t->count;
    out[j] = acc;
  }
}

static int element_nonfinite(double x, int out_fmt) {
  if (!isfinite(x)) return 1;
  if (out_fmt == GXA_OUT_FP32) return isinf((float)x);
  return (gxa_ref_double_to_bf16(x) & 0x7f80u) == 0x7f80u;
}

// Row kinds: a NaN row comes from a non-finite query element or an FP32
// score overflow. An overflow row has some element non-finite as computed,
// and is also accepted when written all NaN.
enum { ROW_NORMAL, ROW_NAN, ROW_OVERFLOW };

// RUN
static void finish_descriptor_only(int status, int detail) {
  res.status = status;
  res.detail = detail;
  res.masked_neighbors = 0;
  res.masked_rows = 0;
  res.no_context_mask = 0;
  res.out_bytes = 0;
}

int gxa_ref_run(uint64_t desc_addr, int aborted) {
  memset(&res, 0, sizeof(res));

  // descriptor beats, one burst, the lower beat giving the detail
  beat_fault_t beat0 = read_fault(desc_addr);
  beat_fault_t beat1 = read_fault(desc_addr + BEAT);
  if (beat0.unanswered || beat1.unanswered) {
    finish_descriptor_only(GXA_DESC_READ_ERROR, 4);
    res.unsure |= GXA_UNSURE_OUTPUT;
    return res.status;
  }
  int detail0 = read_detail(beat0);
  int detail1 = read_detail(beat1);
  if (detail0 || detail1) {
    finish_descriptor_only(GXA_DESC_READ_ERROR, detail0 ? detail0 : detail1);
    if (detail0 && detail1 && detail0 != detail1) res.unsure |= GXA_UNSURE_DETAIL;
    res.unsure |= GXA_UNSURE_OUTPUT;
    return res.status;
  }

  decode(desc_addr, &job);
  desc_t *d = &job;
  res.tag = d->tag;
  int detail = check_desc(desc_addr, d);
  if (detail) {
    finish_descriptor_only(GXA_DESC_INVALID, detail);
    res.unsure |= GXA_UNSURE_OUTPUT;
    return res.status;
  }

  int attention = d->mode == GXA_MODE_ATTN;
  int heads = d->head_count;
  int dim = d->head_dim;
  int rows = attention ? d->query_count : 1;
  res.out_fmt = d->out_fmt;
  res.mode = d->mode;
  res.head_count = heads;
  res.rows = rows;
  res.head_dim = dim;
  res.out_base = d->out_base;
  res.elements = (uint32_t)(heads * rows * dim);

  flags_t f;
  memset(&f, 0, sizeof(f));

  // neighbor list
  int nbr_masked[FULL_NEIGHBORS];
  uint32_t nbr_index[FULL_NEIGHBORS];
  double nbr_bias[FULL_NEIGHBORS];
  int list_beats = (d->nbr_count * 8 + (int)BEAT - 1) / (int)BEAT;
  for (int b = 0; b < list_beats; b++) {
    int bad = scan_beats(&f, d->nbr_base + (uint64_t)b * BEAT, BEAT, 0, NULL);
    for (int e = b * 8; e < b * 8 + 8 && e < d->nbr_count; e++) {
      uint64_t entry = d->nbr_base + 8u * (uint64_t)e;
      nbr_index[e] = mem_u32(entry);
      uint32_t bias_bits = mem_u32(entry + 4);
      nbr_bias[e] = d->bias_en ? input_fp32(bias_bits) : 0.0;
      nbr_masked[e] = bad || nbr_index[e] >= d->table_bound || (d->bias_en && !fp32_finite(bias_bits));
      if (nbr_masked[e]) res.masked_neighbors += (uint32_t)heads;
    }
  }

  // queries, read for every head in attention mode unless every entry is
  // masked as a whole, also for a head whose rows all end up masked
  static double query[FULL_HEADS][FULL_QUERIES][FULL_DIM];
  static uint8_t qflag[FULL_HEADS][FULL_QUERIES];
  int live_entries = 0;
  for (int e = 0; e < d->nbr_count; e++) live_entries += !nbr_masked[e];
  memset(qflag, 0, sizeof(qflag));
  if (attention && live_entries > 0) {
    for (int h = 0; h < heads; h++) {
      for (int q = 0; q < d->query_count; q++) {
        uint64_t addr = d->query_base + ((uint64_t)h * d->query_count + q) * dim * 2u;
        int qdetail = 0;
        if (scan_beats(&f, addr, 2u * dim, -1, &qdetail)) {
          if (!f.query_error) f.query_detail = qdetail;
          f.query_error = 1;
          f.query_details |= 1 << qdetail;
        }
        qflag[h][q] = 0;
        for (int j = 0; j < dim; j++) {
          double x = input_bf16(mem_byte(addr + 2u * j) |
                                ((uint32_t)mem_byte(addr + 2u * j + 1) << 8));
          query[h][q][j] = x;
          if (!isfinite(x)) qflag[h][q] = 1;
        }
        if (qflag[h][q]) f.nonfinite_input = 1;
      }
    }
  }

  // query heads, each over the rows of its own key/value head
  double score_scale = input_fp32(d->score_scale);
  uint32_t rbytes = row_bytes(d);
  static double kscale[FULL_CHUNK_LEN];
  static double vscale[FULL_CHUNK_LEN];
  tokens_t tok;
  memset(&tok, 0, sizeof(tok));
  double *key_row = (double *)malloc((size_t)dim * sizeof(double));
  double *value_row = (double *)malloc((size_t)dim * sizeof(double));
  double *out_row = (double *)malloc((size_t)dim * sizeof(double));
  if (!key_row || !value_row || !out_row) exit(2);

  for (int h = 0; h < heads; h++) {
    tok.count = 0;
    for (int n = 0; n < d->nbr_count; n++) {
      if (nbr_masked[n]) continue;
      uint64_t base = d->table_base + (uint64_t)nbr_index[n] * d->chunk_stride +
                      (uint64_t)(h / d->group_size) * d->head_stride;

      // INT8 scale vectors
      int scale_bad = 0;
      for (int r = 0; r < d->chunk_len; r++) kscale[r] = vscale[r] = 1.0;
      if (d->kv_fmt == GXA_KV_INT8) {
        if (attention && scale_vector(&f, base + d->kscale_offset, d->chunk_len, 0, kscale))
          scale_bad = 1;
        if (scale_vector(&f, base + d->vscale_offset, d->chunk_len, 1, vscale)) scale_bad = 1;
      }
      if (scale_bad) {
        res.masked_neighbors++;
        for (int r = 0; r < d->chunk_len; r++) {
          uint64_t row = base + (uint64_t)r * d->row_stride;
          if ((attention && maybe_read_unsure(row, rbytes)) ||
              maybe_read_unsure(row + d->value_offset, rbytes))
            res.unsure |= GXA_UNSURE_TIMEOUT;
        }
        continue;
      }

      // rows
      for (int r = 0; r < d->chunk_len; r++) {
        uint64_t row = base + (uint64_t)r * d->row_stride;
        int masked = 0;
        int nonfinite = 0;
        if (attention) {
          if (scan_beats(&f, row, rbytes, 0, NULL)) masked = 1;
          else
            for (int j = 0; j < dim; j++) {
              key_row[j] = element(d, row, j);
              if (!isfinite(key_row[j])) nonfinite = 1;
            }
        }
        if (scan_beats(&f, row + d->value_offset, rbytes, 1, NULL)) masked = 1;
        else
          for (int j = 0; j < dim; j++) {
            value_row[j] = element(d, row + d->value_offset, j);
            if (!isfinite(value_row[j])) nonfinite = 1;
          }
        if (nonfinite && !d->nan_propagate) masked = 1;
        if (masked) {
          res.masked_rows++;
          continue;
        }

        // A non-finite element flags the job only when its row is used.
        if (nonfinite) f.nonfinite_input = 1;
        tokens_grow(&tok, dim);
        int i = tok.count++;
        for (int j = 0; j < dim; j++) {
          tok.key[(size_t)i * dim + j] = attention ? key_row[j] : 0.0;
          tok.value[(size_t)i * dim + j] = value_row[j] * vscale[r];
        }
        tok.kscale[i] = kscale[r];
        tok.bias[i] = nbr_bias[n];
      }
    }

    // value column statistics for the checks, on values after their INT8 scale
    head_max_abs[h] = 0.0;
    for (int j = 0; j < dim; j++) {
      double lo = INFINITY, hi = -INFINITY;
      for (int i = 0; i < tok.count; i++) {
        double v = tok.value[(size_t)i * dim + j];
        if (!isfinite(v)) continue;
        lo = fmin(lo, v);
        hi = fmax(hi, v);
        head_max_abs[h] = fmax(head_max_abs[h], fabs(v));
      }
      col_lo[h * FULL_DIM + j] = lo;
      col_hi[h * FULL_DIM + j] = hi;
    }

    // outputs
    if (tok.count == 0) res.no_context_mask |= 1u << h;
    for (int q = 0; q < rows; q++) {
      double *out = ref_value + ((size_t)h * rows + q) * dim;
      int kind = ROW_NORMAL;
      // A query with a non-finite element writes NaN even in a head without
      // rows. Such a head still sets its no-context bit.
      if (attention && qflag[h][q]) {
        kind = ROW_NAN;
      } else if (tok.count == 0) {
        for (int j = 0; j < dim; j++) out[j] = 0.0;
      } else {
        int score_overflow = 0;
        if (attention) attend(d, &tok, query[h][q], score_scale, out_row, &score_overflow);
        else pool(d, &tok, out_row);
        for (int j = 0; j < dim; j++) {
          out[j] = out_row[j];
          if (element_nonfinite(out_row[j], d->out_fmt)) {
            if (isfinite(out[j])) out[j] = copysign(INFINITY, out[j]);
            kind = ROW_OVERFLOW;
          }
        }
        if (score_overflow) kind = ROW_NAN;
        if (kind != ROW_NORMAL) f.nonfinite_result = 1;
      }
      row_kind[h * rows + q] = (uint8_t)kind;
      if (kind == ROW_NAN)
        for (int j = 0; j < dim; j++) out[j] = NAN;
    }
  }
  tokens_free(&tok);
  free(key_row);
  free(value_row);
  free(out_row);

  // write responses over the output rows, the lowest failing beat giving the
  // detail because the order of B responses is not known here
  uint32_t esize = d->out_fmt == GXA_OUT_FP32 ? 4u : 2u;
  uint32_t out_bytes = res.elements * esize;
  int write_detail = 0;
  for (uint32_t b = 0; b < out_bytes; b += BEAT) {
    int w = write_fault(d->out_base + b);
    if (w && !write_detail) write_detail = w;
    else if (w && w != write_detail) res.unsure |= GXA_UNSURE_DETAIL;
  }

  // status, highest priority first
  res.out_bytes = out_bytes;
  if (aborted) {
    res.status = GXA_ABORTED;
  } else if (f.timeout && f.query_error) {
    // A query read error ends the job early. A row read may then never be
    // issued, or time out only while the job drains, so TIMEOUT is accepted too.
    res.status = GXA_QUERY_READ_ERROR;
    res.detail = f.query_detail;
    res.unsure |= GXA_UNSURE_TIMEOUT;
    if (f.query_details & (f.query_details - 1)) res.unsure |= GXA_UNSURE_DETAIL;
  } else if (f.timeout) {
    res.status = GXA_TIMEOUT;
    if (f.timeout_ports == 1) res.detail = 0;
    else if (f.timeout_ports == 2) res.detail = 1;
    else {
      res.detail = 0;
      res.unsure |= GXA_UNSURE_DETAIL;
    }
  } else if (f.query_error) {
    res.status = GXA_QUERY_READ_ERROR;
    res.detail = f.query_detail;
    if (f.query_details & (f.query_details - 1)) res.unsure |= GXA_UNSURE_DETAIL;
  } else if (write_detail) {
    res.status = GXA_WRITE_ERROR;
    res.detail = write_detail;
  } else if (f.nonfinite_input) {
    res.status = GXA_NONFINITE_INPUT;
  } else if (f.nonfinite_result) {
    res.status = GXA_NONFINITE_RESULT;
  } else if (res.no_context_mask) {
    res.status = GXA_NO_CONTEXT;
  } else {
    res.status = GXA_OK;
  }
  if (res.status == GXA_ABORTED || res.status == GXA_TIMEOUT ||
      res.status == GXA_QUERY_READ_ERROR) {
    res.unsure |= GXA_UNSURE_COUNTS | GXA_UNSURE_OUTPUT;
    res.out_bytes = 0;
  }
  return res.status;
}

// RESULTS
int gxa_ref_status(void) { return res.status; }
int gxa_ref_detail(void) { return res.detail; }
uint32_t gxa_ref_masked_neighbors(void) { return res.masked_neighbors; }
uint32_t gxa_ref_masked_rows(void) { return res.masked_rows; }
uint32_t gxa_ref_no_context_mask(void) { return res.no_context_mask; }
uint32_t gxa_ref_tag(void) { return res.tag; }
int gxa_ref_unsure(void) { return res.unsure; }
uint64_t gxa_ref_out_base(void) { return res.out_base; }
uint32_t gxa_ref_out_bytes(void) { return res.out_bytes; }
uint32_t gxa_ref_elements(void) { return res.out_bytes ? res.elements : 0; }

double gxa_ref_out_value(uint32_t element_index) {
  return element_index < res.elements ? ref_value[element_index] : 0.0;
}

static uint32_t expected_bits(uint32_t element_index) {
  double x = ref_value[element_index];
  if (res.out_fmt == GXA_OUT_FP32) return gxa_ref_double_to_fp32(x);
  return gxa_ref_double_to_bf16(x);
}

uint32_t gxa_ref_out_word(uint32_t index) {
  if (res.out_fmt == GXA_OUT_FP32) return index < res.elements ? expected_bits(index) : 0;
  uint32_t lo = 2 * index, hi = 2 * index + 1;
  uint32_t w = lo < res.elements ? expected_bits(lo) : 0;
  if (hi < res.elements) w |= expected_bits(hi) << 16;
  return w;
}

// CHECKS
void gxa_ref_dut_write32(uint32_t index, uint32_t data) {
  if (index < MAX_ELEMENTS) dut_words[index] = data;
}

static double dut_value(uint32_t element_index) {
  if (res.out_fmt == GXA_OUT_FP32) return gxa_ref_fp32_to_double(dut_words[element_index]);
  uint32_t w = dut_words[element_index / 2];
  return gxa_ref_bf16_to_double(element_index & 1 ? w >> 16 : w & 0xffffu);
}

// Output range "up to rounding": one rounding of the output format at the
// column's largest magnitude, plus 2^-16 of it for the normalization.
static double range_slack(double lo, double hi) {
  double m = fmax(fabs(lo), fabs(hi));
  return (res.out_fmt == GXA_OUT_BF16 ? ldexp(m, -8) : 0.0) + ldexp(m, -16);
}

// Pooled outputs are held to the attention bound as well.
static double accuracy_bound(int head, double ref) {
  double bound = ldexp(head_max_abs[head], -9);
  if (res.out_fmt == GXA_OUT_BF16) bound += 0.5 * bf16_ulp(ref);
  return bound;
}

int gxa_ref_check(int verbose) {
  int failures = 0;
  uint32_t worst_element = 0;
  double worst_ratio = 0.0;
  if (!res.out_bytes) return 0;
  int dim = res.head_dim;
  for (uint32_t e = 0; e < res.elements; e++) {
    int h = (int)(e / (uint32_t)(res.rows * dim));
    int q = (int)(e / (uint32_t)dim) % res.rows;
    int j = (int)(e % (uint32_t)dim);
    int kind = row_kind[h * res.rows + q];
    double ref = ref_value[e];
    double got = dut_value(e);
    const char *why = NULL;
    double bound = accuracy_bound(h, ref);

    if (res.no_context_mask >> h & 1) {
      if (got != 0.0) why = "expected zero";
    } else if (kind == ROW_NAN) {
      if (!isnan(got)) why = "expected NaN";
    } else if (kind == ROW_OVERFLOW && isnan(got)) {
      // accepted: the row may be written all NaN
    } else if (!isfinite(ref)) {
      if (isfinite(got)) why = "expected non-finite";
    } else if (!isfinite(got)) {
      why = "non-finite";
    } else {
      double err = fabs(got - ref);
      stat_elements++;
      if (err > bf16_ulp(ref)) stat_ulp_misses++;
      if (head_max_abs[h] > 0.0) stat_worst = fmax(stat_worst, err / ldexp(head_max_abs[h], -9));
      if (err > bound) {
        why = "outside accuracy bound";
        if (err / bound > worst_ratio) {
          worst_ratio = err / bound;
          worst_element = e;
        }
      }
      if (!why && res.mode == GXA_MODE_ATTN) {
        double lo = col_lo[h * FULL_DIM + j], hi = col_hi[h * FULL_DIM + j];
        double slack = range_slack(lo, hi);
        if (got < lo - slack || got > hi + slack) why = "outside value column range";
      }
    }
    if (why) {
      failures++;
      if (verbose && failures <= 20)
        fprintf(stderr,
                "gxa_ref: element %u (head %d row %d dim %d): %s, model %.9g, seen %.9g, bound %.3g\n",
                e, h, q, j, why, ref, got, bound);
    }
  }
  if (verbose && worst_ratio > 0.0) {
    int h = (int)(worst_element / (uint32_t)(res.rows * dim));
    double bound = accuracy_bound(h, ref_value[worst_element]);
    fprintf(stderr, "gxa_ref: worst element %u: model %.9g, seen %.9g, bound %.3g (%.3g times)\n",
            worst_element, ref_value[worst_element], dut_value(worst_element), bound, worst_ratio);
  }
  return failures;
}

uint32_t gxa_ref_stat_elements(void) { return stat_elements; }
uint32_t gxa_ref_stat_ulp_misses(void) { return stat_ulp_misses; }
double gxa_ref_stat_worst_error(void) { return stat_worst; }
