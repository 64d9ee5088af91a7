# ============================================================================
# fp_operands.py : random and special floating-point operand patterns
# ============================================================================
"""Operand generators shared by the execution-unit vector generators."""

import random


class Format:
    def __init__(self, exp_w, man_w):
        self.exp_w = exp_w
        self.man_w = man_w
        self.width = 1 + exp_w + man_w
        self.bias = (1 << (exp_w - 1)) - 1
        self.exp_max = (1 << exp_w) - 1

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.man_w) | frac

    def exponent(self, bits):
        return (bits >> self.man_w) & self.exp_max


F16 = Format(5, 10)
F32 = Format(8, 23)
F64 = Format(11, 52)


def special(fmt, rng):
    """Zeros, infinities, NaNs, subnormal and range boundaries."""
    m = fmt.man_w
    choices = [
        fmt.pack(0, 0, 0),
        fmt.pack(0, fmt.exp_max, 0),
        fmt.pack(0, fmt.exp_max, 1 << (m - 1)),                       # quiet NaN
        fmt.pack(0, fmt.exp_max, rng.randrange(1, 1 << (m - 1))),     # signaling NaN
        fmt.pack(0, fmt.exp_max, (1 << (m - 1)) | rng.randrange(1 << (m - 1))),
        fmt.pack(0, 0, 1),                                            # smallest subnormal
        fmt.pack(0, 0, (1 << m) - 1),                                 # largest subnormal
        fmt.pack(0, 0, rng.randrange(1, 1 << m)),
        fmt.pack(0, 1, 0),                                            # smallest normal
        fmt.pack(0, fmt.exp_max - 1, (1 << m) - 1),                   # largest normal
        fmt.pack(0, fmt.bias, 0),                                     # one
        fmt.pack(0, fmt.bias, (1 << m) - 1),
    ]
    return choices[rng.randrange(len(choices))] | (rng.randrange(2) << (fmt.width - 1))


def sparse_frac(fmt, rng):
    """Few set bits, so products and sums often land on exact or halfway values."""
    frac = 0
    for _ in range(rng.randrange(0, 4)):
        frac |= 1 << rng.randrange(fmt.man_w)
    if rng.randrange(2):
        frac = ((1 << fmt.man_w) - 1) ^ frac
    return frac


def operand(fmt, rng, exp_lo=None, exp_hi=None):
    kind = rng.randrange(10)
    sign = rng.randrange(2)
    lo = 1 if exp_lo is None else max(0, exp_lo)
    hi = fmt.exp_max - 1 if exp_hi is None else min(fmt.exp_max - 1, exp_hi)
    if kind == 0:
        return special(fmt, rng)
    exp = rng.randrange(lo, hi + 1)
    if kind <= 3:
        return fmt.pack(sign, exp, sparse_frac(fmt, rng))
    return fmt.pack(sign, exp, rng.randrange(1 << fmt.man_w))


def triple(fmt, rng, fused):
    """Operands a, b, c with exponents steered to the interesting regions."""
    region = rng.randrange(8)
    bias = fmt.bias
    if region == 0:
        # product near the subnormal range
        ea = rng.randrange(1, fmt.exp_max - 1)
        eb = max(0, min(fmt.exp_max - 1, 2 * bias - ea - rng.randrange(-4, fmt.man_w + 6)))
        a = operand(fmt, rng, ea, ea)
        b = operand(fmt, rng, eb, eb)
        c = operand(fmt, rng, 0, 2)
    elif region == 1:
        # product near overflow
        ea = rng.randrange(bias, fmt.exp_max - 1)
        eb = max(1, min(fmt.exp_max - 1, fmt.exp_max - 1 + bias - ea + rng.randrange(-3, 3)))
        a = operand(fmt, rng, ea, ea)
        b = operand(fmt, rng, eb, eb)
        c = operand(fmt, rng)
    elif region in (2, 3):
        # addend close to the product: cancellation and halfway cases
        a = operand(fmt, rng, bias - 8, bias + 8)
        b = operand(fmt, rng, bias - 8, bias + 8)
        ep = fmt.exponent(a) + fmt.exponent(b) - bias
        ec = max(0, min(fmt.exp_max - 1, ep + rng.randrange(-fmt.man_w - 4, fmt.man_w + 4)))
        c = operand(fmt, rng, ec, ec)
    elif region == 4:
        # all subnormal or tiny
        a = operand(fmt, rng, 0, 3)
        b = operand(fmt, rng, 0, bias + 3)
        c = operand(fmt, rng, 0, 3)
    else:
        a = operand(fmt, rng)
        b = operand(fmt, rng)
        c = operand(fmt, rng)
    if rng.randrange(4) == 0:
        a, b = b, a
    return a, b, c


def add_pair(fmt, rng):
    """Addends with close or boundary exponent differences."""
    a = operand(fmt, rng)
    ea = fmt.exponent(a)
    if ea == fmt.exp_max:
        return a, operand(fmt, rng)
    kind = rng.randrange(5)
    if kind == 0:
        # exact negation
        return a, a ^ (1 << (fmt.width - 1))
    if kind == 1:
        # half an ulp or just around it
        d = fmt.man_w + rng.randrange(-1, 3)
        eb = max(0, ea - d)
        return a, fmt.pack(rng.randrange(2), eb, sparse_frac(fmt, rng) if rng.randrange(2) else 0)
    if kind == 2:
        eb = max(0, min(fmt.exp_max - 1, ea + rng.randrange(-3, 4)))
        return a, fmt.pack(rng.randrange(2), eb, rng.randrange(1 << fmt.man_w))
    return a, operand(fmt, rng)
