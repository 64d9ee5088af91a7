#!/usr/bin/env python3
# ============================================================================
# gen_sfu_vectors.py : SFU vectors with NumPy acceptance intervals
# ============================================================================
"""Writes a $readmemh image: the chunk count, then per chunk request

fn chunk last mask x[4] low[4] high[4]

one hexadecimal word a line. low and high bound the accepted result as
ordered keys (negative floats inverted, positive floats with bit 31 set), so
that -0 and +0 are neighbours. The reference is the NumPy float64 result
rounded to binary32. Bounds: 1 ulp for RCP, RSQ and SQRT, 2 ulp for LG2 and
EX2, an absolute error of 2^-21 for SIN and COS up to |x| = 1024 (the
specification asks for [-pi, pi]); beyond that any value in [-1, 1] passes.

Subnormal inputs are read as zero of the same sign, and results below the
normal range may be flushed to zero of the same sign.
"""

import argparse
import math
import random

import numpy as np

LANES = 4
CANON_NAN = 0x7FC00000
MIN_NORMAL = 2.0**-126
FUNCTIONS = {"RCP": 0, "RSQ": 1, "SQRT": 2, "LG2": 3, "EX2": 4, "SIN": 5, "COS": 6}
ULP_BOUND = {"RCP": 1, "RSQ": 1, "SQRT": 1, "LG2": 2, "EX2": 2}
ABS_BOUND = 2.0**-21
SINCOS_RANGE = 1024.0


def to_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def from_bits(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def key(bits):
    return (~bits) & 0xFFFFFFFF if bits >> 31 else bits | 0x80000000


def unkey(k):
    return k & 0x7FFFFFFF if k >> 31 else (~k) & 0xFFFFFFFF


def reference(name, x):
    with np.errstate(all="ignore"):
        v = np.float64(x)
        if name == "RCP":
            return 1.0 / v
        if name == "RSQ":
            return 1.0 / np.sqrt(v) if v != 0 else math.copysign(math.inf, v)
        if name == "SQRT":
            return np.sqrt(v)
        if name == "LG2":
            return np.log2(v) if v != 0 else -math.inf
        if name == "EX2":
            return np.exp2(v)
        if name == "SIN":
            return np.sin(v)
        return np.cos(v)


def interval(name, x_bits):
    """Accepted key range for one input."""
    x = from_bits(x_bits)
    if (x_bits >> 23) & 0xFF == 0:
        x = math.copysign(0.0, x)
    r = reference(name, x)
    if name in ("SIN", "COS") and math.isfinite(x) and abs(x) > SINCOS_RANGE:
        return key(to_bits(np.float32(-1.0))), key(to_bits(np.float32(1.0)))
    if math.isnan(r):
        return key(CANON_NAN), key(CANON_NAN)
    with np.errstate(all="ignore"):
        r32 = np.float32(r)
    center = key(to_bits(r32))
    if math.isinf(r) or name in ULP_BOUND:
        bound = ULP_BOUND.get(name, 0)
        low, high = center - bound, center + bound
        if math.isinf(r) or r == 0:
            low = high = center
    else:
        lo = np.float32(r - ABS_BOUND)
        if lo < r - ABS_BOUND:
            lo = np.nextafter(lo, np.float32(np.inf))
        hi = np.float32(r + ABS_BOUND)
        if hi > r + ABS_BOUND:
            hi = np.nextafter(hi, np.float32(-np.inf))
        low, high = key(to_bits(lo)), key(to_bits(hi))
    # Flushed results: a bound reaching below the normal range admits zero
    if abs(from_bits(unkey(low))) < MIN_NORMAL or abs(from_bits(unkey(high))) < MIN_NORMAL:
        low = min(low, key(0x80000000) if r <= 0 else key(0))
        high = max(high, key(0) if r >= 0 else key(0x80000000))
    return low, high


def random_float(rng, exp_lo, exp_hi, sign=None):
    s = rng.randrange(2) if sign is None else sign
    e = rng.randrange(exp_lo, exp_hi + 1)
    if rng.randrange(4) == 0:
        f = rng.choice([0, 1, 0x7FFFFF, 0x400000, 0x3FFFFF, rng.getrandbits(3)])
    else:
        f = rng.getrandbits(23)
    return (s << 31) | (e << 23) | f


def special(rng):
    return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, CANON_NAN, 0x7F800001, 0xFFC12345,
                       0x00000001, 0x807FFFFF, 0x00400000, 0x00800000, 0x7F7FFFFF, 0x3F800000,
                       0xBF800000])


def operand(name, rng):
    if rng.randrange(10) == 0:
        return special(rng)
    if name == "RCP":
        return random_float(rng, 1, 254)
    if name in ("RSQ", "SQRT"):
        return random_float(rng, 1, 254, sign=0 if rng.randrange(8) else 1)
    if name == "LG2":
        kind = rng.randrange(4)
        if kind == 0:
            return random_float(rng, 126, 127, sign=0)
        if kind == 1:
            # just around one
            return to_bits(np.float32(1.0 + rng.uniform(-2.0**-8, 2.0**-8)))
        return random_float(rng, 1, 254, sign=0 if rng.randrange(8) else 1)
    if name == "EX2":
        kind = rng.randrange(4)
        if kind == 0:
            return to_bits(np.float32(rng.uniform(-130.0, 130.0)))
        if kind == 1:
            return to_bits(np.float32(rng.randrange(-128, 129)))
        return random_float(rng, 90, 133)
    kind = rng.randrange(5)
    if kind == 0:
        return random_float(rng, 100, 127)
    if kind == 4:
        return random_float(rng, 127, 136)
    if kind == 1:
        # multiples of pi/4 and their neighbours
        base = np.float32(rng.randrange(-4, 5) * math.pi / 4.0)
        return to_bits(base) + rng.randrange(-3, 4) if base != 0 else 0
    return to_bits(np.float32(rng.uniform(-math.pi, math.pi)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--instructions", type=int, default=160, help="warp instructions per function")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    instructions = [name for name in FUNCTIONS for _ in range(args.instructions)]
    rng.shuffle(instructions)
    words = []
    for name in instructions:
        for chunk in range(8):
            xs = [operand(name, rng) & 0xFFFFFFFF for _ in range(LANES)]
            bounds = [interval(name, x) for x in xs]
            mask = rng.getrandbits(LANES) if rng.randrange(4) == 0 else 0xF
            words.append([FUNCTIONS[name], chunk, int(chunk == 7), mask] + xs +
                         [b[0] for b in bounds] + [b[1] for b in bounds])
    with open(args.out, "w") as out:
        out.write(f"{len(words):x}\n")
        for fields in words:
            out.write("\n".join(f"{v:x}" for v in fields) + "\n")
    print(f"{len(words)} chunk requests written to {args.out}")


if __name__ == "__main__":
    main()
