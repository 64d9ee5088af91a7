// ============================================================================
// oc_fp.cpp : bit-exact IEEE 754 arithmetic for the reference model
// ============================================================================

#include "oc_fp.h"

#include <cmath>
#include <cstring>
#include <utility>

namespace oc {

using u128 = unsigned __int128;

namespace {

// ---- unpacked values ----
enum class FpClass { kZero, kFinite, kInf, kNan };

struct Unpacked {
  FpClass cls;
  bool sign;
  int exp;  // value = sig * 2^exp
  u128 sig;
};

int bias(FpFormat f) { return (1 << (f.ebits - 1)) - 1; }

uint64_t mant_mask(FpFormat f) { return (uint64_t(1) << f.mbits) - 1; }

uint64_t exp_max(FpFormat f) { return (uint64_t(1) << f.ebits) - 1; }

uint64_t sign_bit(FpFormat f) { return uint64_t(1) << (f.ebits + f.mbits); }

uint64_t canonical_nan(FpFormat f) {
  return (exp_max(f) << f.mbits) | (uint64_t(1) << (f.mbits - 1));
}

uint64_t infinity(FpFormat f, bool sign) {
  return (sign ? sign_bit(f) : 0) | (exp_max(f) << f.mbits);
}

uint64_t zero(FpFormat f, bool sign) { return sign ? sign_bit(f) : 0; }

Unpacked unpack(FpFormat f, uint64_t bits) {
  Unpacked u;
  u.sign = (bits & sign_bit(f)) != 0;
  uint64_t e = (bits >> f.mbits) & exp_max(f);
  uint64_t frac = bits & mant_mask(f);
  u.exp = 0;
  u.sig = 0;
  if (e == exp_max(f)) {
    u.cls = frac ? FpClass::kNan : FpClass::kInf;
  } else if (e == 0) {
    u.cls = frac ? FpClass::kFinite : FpClass::kZero;
    u.sig = frac;
    u.exp = 1 - bias(f) - f.mbits;
  } else {
    u.cls = FpClass::kFinite;
    u.sig = frac | (uint64_t(1) << f.mbits);
    u.exp = int(e) - bias(f) - f.mbits;
  }
  return u;
}

int msb_index(u128 x) {
  uint64_t hi = uint64_t(x >> 64);
  if (hi) return 127 - __builtin_clzll(hi);
  return 63 - __builtin_clzll(uint64_t(x));
}

// Rounds sig * 2^exp (sig nonzero, sticky for discarded lower bits) to nearest even
uint64_t round_pack(FpFormat f, bool sign, int exp, u128 sig, bool sticky) {
  int lead = exp + msb_index(sig);
  int emin = 1 - bias(f);
  int lsb = (lead > emin ? lead : emin) - f.mbits;
  int shift = lsb - exp;
  u128 q;
  bool guard = false;
  bool rest = sticky;
  if (shift <= 0) {
    q = sig << -shift;
  } else if (shift > 128) {
    q = 0;
    rest = true;
  } else if (shift == 128) {
    q = 0;
    guard = (sig >> 127) & 1;
    rest = rest || (sig & ((u128(1) << 127) - 1)) != 0;
  } else {
    q = sig >> shift;
    guard = (sig >> (shift - 1)) & 1;
    if (shift > 1) rest = rest || (sig & ((u128(1) << (shift - 1)) - 1)) != 0;
  }
  if (guard && (rest || (q & 1))) q++;
  if (q >> (f.mbits + 1)) {
    q >>= 1;
    lsb++;
  }
  uint64_t s = sign ? sign_bit(f) : 0;
  if (q >> f.mbits) {
    int64_t biased = int64_t(lsb) + f.mbits + bias(f);
    if (biased >= int64_t(exp_max(f))) return infinity(f, sign);
    return s | (uint64_t(biased) << f.mbits) | (uint64_t(q) & mant_mask(f));
  }
  return s | uint64_t(q);
}

// Exact sum of two nonzero finite values, rounded once
uint64_t add_finite(FpFormat f, bool sa, int ea, u128 siga, bool sb, int eb, u128 sigb) {
  const int top = 125;
  int na = top - msb_index(siga);
  siga <<= na;
  ea -= na;
  int nb = top - msb_index(sigb);
  sigb <<= nb;
  eb -= nb;
  if (ea < eb) {
    std::swap(sa, sb);
    std::swap(ea, eb);
    std::swap(siga, sigb);
  }
  int d = ea - eb;
  if (d >= 127) {
    sigb = 1;
  } else if (d > 0) {
    bool lost = (sigb & ((u128(1) << d) - 1)) != 0;
    sigb = (sigb >> d) | (lost ? 1 : 0);
  }
  if (sa == sb) return round_pack(f, sa, ea, siga + sigb, false);
  if (siga == sigb) return zero(f, false);
  if (siga > sigb) return round_pack(f, sa, ea, siga - sigb, false);
  return round_pack(f, sb, ea, sigb - siga, false);
}

int64_t order_key(uint32_t x) {
  int64_t mag = x & 0x7FFFFFFF;
  return (x >> 31) ? -mag : mag;
}

bool f32_is_nan(uint32_t x) { return (x & 0x7F800000) == 0x7F800000 && (x & 0x7FFFFF); }

}  // namespace

// ---- arithmetic ----
uint64_t fp_add(FpFormat f, uint64_t a, uint64_t b) {
  Unpacked x = unpack(f, a);
  Unpacked y = unpack(f, b);
  if (x.cls == FpClass::kNan || y.cls == FpClass::kNan) return canonical_nan(f);
  if (x.cls == FpClass::kInf || y.cls == FpClass::kInf) {
    if (x.cls == FpClass::kInf && y.cls == FpClass::kInf && x.sign != y.sign) return canonical_nan(f);
    return x.cls == FpClass::kInf ? infinity(f, x.sign) : infinity(f, y.sign);
  }
  if (x.cls == FpClass::kZero && y.cls == FpClass::kZero) return zero(f, x.sign && y.sign);
  if (x.cls == FpClass::kZero) return b;
  if (y.cls == FpClass::kZero) return a;
  return add_finite(f, x.sign, x.exp, x.sig, y.sign, y.exp, y.sig);
}

uint64_t fp_mul(FpFormat f, uint64_t a, uint64_t b) {
  Unpacked x = unpack(f, a);
  Unpacked y = unpack(f, b);
  bool sign = x.sign != y.sign;
  if (x.cls == FpClass::kNan || y.cls == FpClass::kNan) return canonical_nan(f);
  if (x.cls == FpClass::kInf || y.cls == FpClass::kInf) {
    if (x.cls == FpClass::kZero || y.cls == FpClass::kZero) return canonical_nan(f);
    return infinity(f, sign);
  }
  if (x.cls == FpClass::kZero || y.cls == FpClass::kZero) return zero(f, sign);
  return round_pack(f, sign, x.exp + y.exp, x.sig * y.sig, false);
}

uint64_t fp_fma(FpFormat f, uint64_t a, uint64_t b, uint64_t c) {
  Unpacked x = unpack(f, a);
  Unpacked y = unpack(f, b);
  Unpacked z = unpack(f, c);
  bool psign = x.sign != y.sign;
  if (x.cls == FpClass::kNan || y.cls == FpClass::kNan || z.cls == FpClass::kNan) return canonical_nan(f);
  bool pinf = x.cls == FpClass::kInf || y.cls == FpClass::kInf;
  bool pzero = x.cls == FpClass::kZero || y.cls == FpClass::kZero;
  if (pinf && pzero) return canonical_nan(f);
  if (pinf) {
    if (z.cls == FpClass::kInf && z.sign != psign) return canonical_nan(f);
    return infinity(f, psign);
  }
  if (z.cls == FpClass::kInf) return c;
  if (pzero) {
    if (z.cls == FpClass::kZero) return zero(f, psign && z.sign);
    return c;
  }
  u128 psig = x.sig * y.sig;
  int pexp = x.exp + y.exp;
  if (z.cls == FpClass::kZero) return round_pack(f, psign, pexp, psig, false);
  return add_finite(f, psign, pexp, psig, z.sign, z.exp, z.sig);
}

uint64_t fp_from_double(FpFormat f, double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  Unpacked u = unpack(kF64, bits);
  switch (u.cls) {
    case FpClass::kNan: return canonical_nan(f);
    case FpClass::kInf: return infinity(f, u.sign);
    case FpClass::kZero: return zero(f, u.sign);
    default: return round_pack(f, u.sign, u.exp, u.sig, false);
  }
}

// ---- binary32 helpers ----
uint32_t f32_min(uint32_t a, uint32_t b) {
  if (f32_is_nan(a) && f32_is_nan(b)) return uint32_t(canonical_nan(kF32));
  if (f32_is_nan(a)) return b;
  if (f32_is_nan(b)) return a;
  int64_t ka = order_key(a), kb = order_key(b);
  if (ka == kb) return (a >> 31) ? a : b;
  return ka < kb ? a : b;
}

uint32_t f32_max(uint32_t a, uint32_t b) {
  if (f32_is_nan(a) && f32_is_nan(b)) return uint32_t(canonical_nan(kF32));
  if (f32_is_nan(a)) return b;
  if (f32_is_nan(b)) return a;
  int64_t ka = order_key(a), kb = order_key(b);
  if (ka == kb) return (a >> 31) ? b : a;
  return ka > kb ? a : b;
}

bool f32_compare(unsigned cond, uint32_t a, uint32_t b) {
  bool unordered = f32_is_nan(a) || f32_is_nan(b);
  int64_t ka = order_key(a), kb = order_key(b);
  switch (cond) {
    case 0: return !unordered && ka == kb;
    case 1: return unordered || ka != kb;
    case 2: return !unordered && ka < kb;
    case 3: return !unordered && ka <= kb;
    case 4: return !unordered && ka > kb;
    case 5: return !unordered && ka >= kb;
    default: return false;
  }
}

uint32_t f32_to_int(uint32_t a, bool is_unsigned) {
  Unpacked u = unpack(kF32, a);
  const uint32_t pos_sat = is_unsigned ? 0xFFFFFFFFu : 0x7FFFFFFFu;
  const uint32_t neg_sat = is_unsigned ? 0u : 0x80000000u;
  if (u.cls == FpClass::kNan) return pos_sat;
  if (u.cls == FpClass::kInf) return u.sign ? neg_sat : pos_sat;
  if (u.cls == FpClass::kZero) return 0;
  u128 mag;
  if (u.exp >= 0) {
    if (u.exp > 40) return u.sign ? neg_sat : pos_sat;
    mag = u.sig << u.exp;
  } else {
    mag = (-u.exp >= 127) ? 0 : (u.sig >> -u.exp);
  }
  if (is_unsigned) {
    if (u.sign) return 0;
    return mag > 0xFFFFFFFFu ? pos_sat : uint32_t(mag);
  }
  if (u.sign) return mag > 0x80000000u ? neg_sat : uint32_t(-int64_t(mag));
  return mag > 0x7FFFFFFFu ? pos_sat : uint32_t(mag);
}

uint32_t int_to_f32(uint32_t a, bool is_unsigned) {
  bool sign = !is_unsigned && (a >> 31);
  uint64_t mag = sign ? uint64_t(-int64_t(int32_t(a))) : uint64_t(a);
  if (mag == 0) return 0;
  return uint32_t(round_pack(kF32, sign, 0, mag, false));
}

// ---- packed binary16 ----
uint32_t h2_add(uint32_t a, uint32_t b) {
  uint32_t lo = uint32_t(fp_add(kF16, a & 0xFFFF, b & 0xFFFF));
  uint32_t hi = uint32_t(fp_add(kF16, a >> 16, b >> 16));
  return (hi << 16) | lo;
}

uint32_t h2_mul(uint32_t a, uint32_t b) {
  uint32_t lo = uint32_t(fp_mul(kF16, a & 0xFFFF, b & 0xFFFF));
  uint32_t hi = uint32_t(fp_mul(kF16, a >> 16, b >> 16));
  return (hi << 16) | lo;
}

uint32_t h2_fma(uint32_t a, uint32_t b, uint32_t c) {
  uint32_t lo = uint32_t(fp_fma(kF16, a & 0xFFFF, b & 0xFFFF, c & 0xFFFF));
  uint32_t hi = uint32_t(fp_fma(kF16, a >> 16, b >> 16, c >> 16));
  return (hi << 16) | lo;
}

// ---- special functions ----
namespace {

constexpr uint32_t kF32Sign = 0x80000000u;
constexpr uint32_t kF32Inf = 0x7F800000u;
constexpr uint32_t kF32Nan = 0x7FC00000u;
constexpr uint32_t kF32One = 0x3F800000u;
constexpr uint32_t kF32MinNormal = 0x00800000u;
constexpr uint32_t kF32Tiny = 0x39800000u;    // 2^-12
constexpr uint32_t kF32Exp2Max = 0x43000000u;  // 128

double f32_value(uint32_t a) {
  float xf;
  std::memcpy(&xf, &a, sizeof xf);
  return double(xf);
}

// Subnormal inputs are read as zero of their sign
uint32_t sfu_input(uint32_t a) { return (a & ~kF32Sign) < kF32MinNormal ? (a & kF32Sign) : a; }

// Results of the special-input table, false for an ordinary input
bool sfu_table(unsigned fn, uint32_t a, uint32_t& result) {
  const uint32_t x = sfu_input(a);
  const uint32_t sign = x & kF32Sign;
  const uint32_t mag = x & ~kF32Sign;
  const bool zero = mag == 0;
  const bool inf = mag == kF32Inf;
  if (mag > kF32Inf) {
    result = kF32Nan;
    return true;
  }
  switch (fn) {
    case 0:
      if (zero) result = sign | kF32Inf;
      else if (inf) result = sign;
      else return false;
      return true;
    case 1:
      if (zero) result = sign | kF32Inf;
      else if (sign) result = kF32Nan;
      else if (inf) result = 0;
      else return false;
      return true;
    case 2:
      if (zero) result = x;
      else if (sign) result = kF32Nan;
      else if (inf) result = kF32Inf;
      else return false;
      return true;
    case 3:
      if (zero) result = kF32Sign | kF32Inf;
      else if (sign) result = kF32Nan;
      else if (inf) result = kF32Inf;
      else if (x == kF32One) result = 0;
      else return false;
      return true;
    case 4:
      if (zero) result = kF32One;
      else if (mag >= kF32Exp2Max) result = sign ? 0 : kF32Inf;
      else return false;
      return true;
    case 5:
    case 6:
      if (inf) result = kF32Nan;
      else if (mag < kF32Tiny) result = fn == 5 ? x : kF32One;
      else return false;
      return true;
    default:
      result = kF32Nan;
      return true;
  }
}

}  // namespace

double sfu_reference(unsigned fn, uint32_t a) {
  double x = f32_value(sfu_input(a));
  switch (fn) {
    case 0: return 1.0 / x;
    case 1: return 1.0 / std::sqrt(x);
    case 2: return std::sqrt(x);
    case 3: return std::log2(x);
    case 4: return std::exp2(x);
    case 5: return std::sin(x);
    case 6: return std::cos(x);
    default: return std::nan("");
  }
}

uint32_t sfu_eval(unsigned fn, uint32_t a) {
  uint32_t result;
  if (sfu_table(fn, a, result)) return result;
  double value = sfu_reference(fn, a);

  // results below 2^-126 flush to zero of their sign
  if (std::fabs(value) < std::ldexp(1.0, -126)) return std::signbit(value) ? kF32Sign : 0;
  return uint32_t(fp_from_double(kF32, value));
}

SfuBound sfu_bound(unsigned fn, uint32_t a) {
  uint32_t result;
  if (sfu_table(fn, a, result)) return SfuBound::kExact;
  if ((fn == 5 || fn == 6) && std::fabs(f32_value(sfu_input(a))) > M_PI) return SfuBound::kNone;
  return SfuBound::kBounded;
}

}  // namespace oc
