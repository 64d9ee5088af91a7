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


def to_format(fmt, sign, value, scale):
    """value * 2**scale rounded up in magnitude to fmt, or None past the range."""
    m = fmt.man_w
    top = value.bit_length() - 1 + scale
    biased = max(top + fmt.bias, 1)
    shift = (biased - fmt.bias - m) - scale
    sig = -((-value) >> shift) if shift > 0 else value << -shift
    if sig >> (m + 1):
        sig >>= 1
        biased += 1
    if biased >= fmt.exp_max:
        return None
    exp = biased if sig >> m else 0
    return fmt.pack(sign, exp, sig & ((1 << m) - 1))


def near_power(fmt, rng):
    """Subnormal times normal just above a power of two, less an addend that
    leaves the sum just below it. The addend reaches below the product's LSB,
    so its low bits are folded into the window's jam bit, and one bit cancels."""
    m = fmt.man_w
    sig_a = rng.randrange(1, 1 << rng.randrange(1, m - 2))
    top = m + sig_a.bit_length()
    sig_b = -((-(1 << top)) // sig_a) + rng.randrange(1 << rng.randrange(0, m // 2))
    if sig_b >> m != 1:
        sig_b = (1 << m) + rng.randrange(1 << rng.randrange(0, m // 2))
    eb_lo = min(fmt.exp_max - 2, fmt.bias + m - sig_a.bit_length() + 1)
    eb = rng.randrange(eb_lo, min(fmt.exp_max - 1, eb_lo + 24))
    sign_a = rng.randrange(2)
    sign_b = rng.randrange(2)
    prod = sig_a * sig_b
    scale = (1 - fmt.bias - m) + (eb - fmt.bias - m)
    excess = prod - (1 << (prod.bit_length() - 1))
    extra = rng.randrange(1, m + 1)
    addend = (excess << extra) + rng.randrange(1, 1 << extra)
    c = to_format(fmt, 1 - (sign_a ^ sign_b), addend, scale - extra)
    if excess == 0 or c is None:
        return None
    return fmt.pack(sign_a, 0, sig_a), fmt.pack(sign_b, eb, sig_b & ((1 << m) - 1)), c


def triple(fmt, rng, fused):
    """Operands a, b, c with exponents steered to the interesting regions."""
    region = rng.randrange(9)
    if region == 8 and fused:
        found = near_power(fmt, rng)
        if found is not None:
            a, b, c = found
            return (b, a, c) if rng.randrange(2) else (a, b, c)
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
