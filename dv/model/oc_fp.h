// ============================================================================
// oc_fp.h : bit-exact IEEE 754 arithmetic for the reference model
// ============================================================================

#pragma once

#include <cstdint>

namespace oc {

// ---- formats ----
struct FpFormat {
  int ebits;
  int mbits;
};

constexpr FpFormat kF16{5, 10};
constexpr FpFormat kF32{8, 23};
constexpr FpFormat kF64{11, 52};

// ---- generic operations on raw bits ----
uint64_t fp_add(FpFormat f, uint64_t a, uint64_t b);
uint64_t fp_mul(FpFormat f, uint64_t a, uint64_t b);
uint64_t fp_fma(FpFormat f, uint64_t a, uint64_t b, uint64_t c);
uint64_t fp_from_double(FpFormat f, double x);

// ---- binary32 helpers ----
uint32_t f32_min(uint32_t a, uint32_t b);
uint32_t f32_max(uint32_t a, uint32_t b);
bool f32_compare(unsigned cond, uint32_t a, uint32_t b);
uint32_t f32_to_int(uint32_t a, bool is_unsigned);
uint32_t int_to_f32(uint32_t a, bool is_unsigned);

// ---- packed binary16 ----
uint32_t h2_add(uint32_t a, uint32_t b);
uint32_t h2_mul(uint32_t a, uint32_t b);
uint32_t h2_fma(uint32_t a, uint32_t b, uint32_t c);

// ---- special functions in double, rounded to binary32 ----
// A result is exact (special-input table), within the function's bound, or
// unbounded (sine and cosine outside [-pi, pi])
enum class SfuBound { kExact, kBounded, kNone };

uint32_t sfu_eval(unsigned fn, uint32_t a);
SfuBound sfu_bound(unsigned fn, uint32_t a);
double sfu_reference(unsigned fn, uint32_t a);

}  // namespace oc
