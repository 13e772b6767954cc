#include <math.h>
#include <stdint.h>
#include <string.h>

static float from_bits(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static double flush_input(uint32_t bits) {
  float value = from_bits(bits);
  if (fpclassify(value) == FP_SUBNORMAL) return signbit(value) ? -0.0 : 0.0;
  return (double)value;
}

static uint32_t finish(float value) {
  if (isnan(value)) return 0x7fc00000u;
  if (fpclassify(value) == FP_SUBNORMAL) return signbit(value) ? 0x80000000u : 0u;
  return to_bits(value);
}

// Verilator compiles this file as C++, so the DPI names need C linkage.
#ifdef __cplusplus
extern "C" {
#endif

// Tiny sums are exact, so the cast alone decides them.
uint32_t ref_fp32_add(uint32_t a, uint32_t b) {
  return finish((float)(flush_input(a) + flush_input(b)));
}

// The double product is exact. Rounding happens at 2^64 scale, so tininess is
// judged after rounding with an unbounded exponent.
uint32_t ref_fp32_mul(uint32_t a, uint32_t b) {
  double exact = flush_input(a) * flush_input(b);
  if (isnan(exact) || isinf(exact) || exact == 0.0) return finish((float)exact);
  double magnitude = fabs(exact);
  if (magnitude < ldexp(1.0, -130)) return signbit(exact) ? 0x80000000u : 0u;
  if (magnitude < ldexp(1.0, -100)) {
    float scaled = (float)ldexp(exact, 64);
    if (fabsf(scaled) < ldexpf(1.0f, -126 + 64)) return signbit(exact) ? 0x80000000u : 0u;
    return to_bits((float)ldexp((double)scaled, -64));
  }
  return finish((float)exact);
}

// IEEE arithmetic with subnormals. The host rounds the float operation once,
// so only the NaN encoding needs fixing.
uint32_t ref_fp32_add_gradual(uint32_t a, uint32_t b) {
  float value = from_bits(a) + from_bits(b);
  return isnan(value) ? 0x7fc00000u : to_bits(value);
}

uint32_t ref_fp32_mul_gradual(uint32_t a, uint32_t b) {
  float value = from_bits(a) * from_bits(b);
  return isnan(value) ? 0x7fc00000u : to_bits(value);
}

// Subnormal operands flushed, subnormal products kept
uint32_t ref_fp32_mul_results(uint32_t a, uint32_t b) {
  float value = (float)(flush_input(a) * flush_input(b));
  return isnan(value) ? 0x7fc00000u : to_bits(value);
}

#ifdef __cplusplus
}
#endif
