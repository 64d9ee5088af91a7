# ============================================================================
# fp_vectors.py : model arithmetic against softfloatpy and NumPy
# ============================================================================

import random
import subprocess

import numpy as np
import softfloatpy as sf

RTZ = sf.RoundingMode.MIN_MAG


# ---- bit conversion ----
def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def f64(bits):
    return sf.Float64.from_bytes(bits.to_bytes(8, "big"))


def raw(value):
    return int.from_bytes(value.to_bytes(), "big")


# ---- operand generators ----
F32_SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                0xFFC00001, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x80800000,
                0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x4B000000, 0x4F000000,
                0xCF000000, 0x4F800000, 0x3F000000, 0x33800000, 0x34000000]
F16_SPECIALS = [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x0001, 0x8001, 0x03FF,
                0x0400, 0x7BFF, 0xFBFF, 0x3C00, 0xBC00, 0x1400]
F64_SPECIALS = [0, 1 << 63, 0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000000,
                0x7FF0000000000001, 1, 0x000FFFFFFFFFFFFF, 0x0010000000000000,
                0x7FEFFFFFFFFFFFFF, 0x3FF0000000000000, 0xBFF0000000000000]


def operand(rng, width, specials):
    pick = rng.random()
    mant = {16: 10, 32: 23, 64: 52}[width]
    ebits = width - mant - 1
    if pick < 0.2:
        return rng.choice(specials)
    if pick < 0.35:
        return rng.getrandbits(mant) | (rng.getrandbits(1) << (width - 1))
    if pick < 0.6:
        # exponent near the bias, so sums and products cancel or round often
        bias = (1 << (ebits - 1)) - 1
        exp = bias + rng.randint(-3, 3)
        return (rng.getrandbits(1) << (width - 1)) | (exp << mant) | rng.getrandbits(mant)
    if pick < 0.7:
        # tiny exponents, results near the subnormal range
        exp = rng.randint(1, 30)
        return (rng.getrandbits(1) << (width - 1)) | (exp << mant) | rng.getrandbits(mant)
    return rng.getrandbits(width)


def fma_addend(rng, a, b, width, specials, fmt):
    """An addend close to -(a*b), to exercise cancellation."""
    if rng.random() < 0.5:
        return operand(rng, width, specials)
    product = {16: sf.f16_mul, 32: sf.f32_mul, 64: sf.f64_mul}[width](fmt(a), fmt(b))
    bits = raw(product) ^ (1 << (width - 1))
    return bits ^ rng.getrandbits(3)


def f32_is_nan(x):
    return (x & 0x7F800000) == 0x7F800000 and (x & 0x7FFFFF) != 0


def f32_key(x):
    mag = x & 0x7FFFFFFF
    return -mag if x >> 31 else mag


def ref_minmax(a, b, is_max):
    if f32_is_nan(a) and f32_is_nan(b):
        return 0x7FC00000
    if f32_is_nan(a):
        return b
    if f32_is_nan(b):
        return a
    ka, kb = f32_key(a), f32_key(b)
    if ka == kb:
        return (b if a >> 31 else a) if is_max else (a if a >> 31 else b)
    return (a if ka > kb else b) if is_max else (a if ka < kb else b)


def ref_compare(cond, a, b):
    x, y = f32(a), f32(b)
    return int([sf.f32_eq(x, y), not sf.f32_eq(x, y), sf.f32_lt_quiet(x, y), sf.f32_le_quiet(x, y),
                sf.f32_lt_quiet(y, x), sf.f32_le_quiet(y, x)][cond])


def halves(fn, *ops):
    lo = raw(fn(*[f16(v & 0xFFFF) for v in ops]))
    hi = raw(fn(*[f16(v >> 16) for v in ops]))
    return (hi << 16) | lo


# ---- vector list ----
def build_vectors(seed, count):
    rng = random.Random(seed)
    vectors = []

    def add(op, expected, *ops):
        vectors.append((op, ops, expected))

    for _ in range(count):
        a = operand(rng, 32, F32_SPECIALS)
        b = operand(rng, 32, F32_SPECIALS)
        c = fma_addend(rng, a, b, 32, F32_SPECIALS, f32)
        add("f32_add", raw(sf.f32_add(f32(a), f32(b))), a, b)
        add("f32_mul", raw(sf.f32_mul(f32(a), f32(b))), a, b)
        add("f32_fma", raw(sf.f32_mul_add(f32(a), f32(b), f32(c))), a, b, c)
        add("f32_min", ref_minmax(a, b, False), a, b)
        add("f32_max", ref_minmax(a, b, True), a, b)
        cond = rng.randint(0, 5)
        add("f32_cmp%d" % cond, ref_compare(cond, a, b), a, b)
        add("f32_to_i32", sf.f32_to_i32(f32(a), RTZ, False).to_int() & 0xFFFFFFFF, a)
        add("f32_to_u32", sf.f32_to_ui32(f32(a), RTZ, False).to_int() & 0xFFFFFFFF, a)
        i = rng.getrandbits(32) >> rng.randint(0, 31)
        signed = i - (1 << 32) if i >> 31 else i
        add("i32_to_f32", raw(sf.i32_to_f32(sf.Int32.from_int(signed))), i)
        add("u32_to_f32", raw(sf.ui32_to_f32(sf.UInt32.from_int(i))), i)

        h = [operand(rng, 16, F16_SPECIALS) | (operand(rng, 16, F16_SPECIALS) << 16) for _ in range(2)]
        hc_lo = fma_addend(rng, h[0] & 0xFFFF, h[1] & 0xFFFF, 16, F16_SPECIALS, f16)
        hc_hi = fma_addend(rng, h[0] >> 16, h[1] >> 16, 16, F16_SPECIALS, f16)
        hc = hc_lo | (hc_hi << 16)
        add("h2_add", halves(sf.f16_add, h[0], h[1]), h[0], h[1])
        add("h2_mul", halves(sf.f16_mul, h[0], h[1]), h[0], h[1])
        add("h2_fma", halves(sf.f16_mul_add, h[0], h[1], hc), h[0], h[1], hc)

        d = [operand(rng, 64, F64_SPECIALS) for _ in range(2)]
        dc = fma_addend(rng, d[0], d[1], 64, F64_SPECIALS, f64)
        add("f64_add", raw(sf.f64_add(f64(d[0]), f64(d[1]))), d[0], d[1])
        add("f64_mul", raw(sf.f64_mul(f64(d[0]), f64(d[1]))), d[0], d[1])
        add("f64_fma", raw(sf.f64_mul_add(f64(d[0]), f64(d[1]), f64(dc))), d[0], d[1], dc)
    return vectors


# ---- special functions against NumPy ----
def sfu_cases(seed, count):
    rng = np.random.default_rng(seed)
    cases = []
    for fn in range(7):
        if fn in (0, 1, 2, 3):
            x = np.exp2(rng.uniform(-60, 60, count)).astype(np.float32)
        elif fn == 4:
            x = rng.uniform(-60, 60, count).astype(np.float32)
        else:
            x = rng.uniform(-np.pi, np.pi, count).astype(np.float32)
        for value in x:
            cases.append((fn, int(np.float32(value).view(np.uint32))))
    return cases


def sfu_reference(fn, bits):
    x = np.float64(np.uint32(bits).view(np.float32))
    with np.errstate(all="ignore"):
            return [1.0 / x, 1.0 / np.sqrt(x), np.sqrt(x), np.log2(x), np.exp2(x), np.sin(x), np.cos(x)][fn]


def ulp_distance(a, b):
    def key(x):
        return -(x & 0x7FFFFFFF) if x >> 31 else x & 0x7FFFFFFF
    return abs(key(a) - key(b))


def run(model, seed=1, count=3000):
    vectors = build_vectors(seed, count)
    sfu = sfu_cases(seed, 400)
    lines = []
    for op, ops, _ in vectors:
        lines.append(op + " " + " ".join("%x" % v for v in ops))
    for fn, bits in sfu:
        lines.append("sfu%d %x" % (fn, bits))
    proc = subprocess.run([model, "--vectors"], input="\n".join(lines) + "\n",
                          capture_output=True, text=True, check=True)
    got = [int(v, 16) for v in proc.stdout.split()]
    if len(got) != len(lines):
        return ["model returned %d results for %d vectors" % (len(got), len(lines))]

    failures = []
    for (op, ops, expected), value in zip(vectors, got):
        if value != expected:
            failures.append("%s %s: model %x, softfloat %x" %
                            (op, " ".join("%x" % v for v in ops), value, expected))
    bounds = [1, 1, 1, 1, 1, None, None]
    for (fn, bits), value in zip(sfu, got[len(vectors):]):
        with np.errstate(all="ignore"):
            ref = np.float32(sfu_reference(fn, bits))
        ref_bits = int(ref.view(np.uint32))
        if bounds[fn] is not None:
            ok = ulp_distance(value, ref_bits) <= 1
        else:
            ok = abs(float(np.uint32(value).view(np.float32)) - float(sfu_reference(fn, bits))) <= 2.0 ** -24
        if not ok:
            failures.append("sfu%d %x: model %x, numpy %x" % (fn, bits, value, ref_bits))
    return failures
