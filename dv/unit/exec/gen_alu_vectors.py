#!/usr/bin/env python3
# ============================================================================
# gen_alu_vectors.py : FP32/INT32 lane vectors from softfloatpy
# ============================================================================
"""Writes a $readmemh image: the request count, then per half-warp request

opcode modifier imm half mask psel a[16] b[16] c[16] result[16] pred

one hexadecimal word a line. Expected values come from softfloatpy (SoftFloat 3e,
RISC-V specialization) and from Python integer arithmetic.
"""

import argparse
import random

import softfloatpy as sf

import fp_operands as fpo

LANES = 16
MASK32 = 0xFFFFFFFF
RTZ = sf.RoundingMode.MIN_MAG
RNE = sf.RoundingMode.NEAR_EVEN

OPCODES = {
    "MOV": 0x08, "MOVI": 0x09, "S2R": 0x0A, "SEL": 0x0B,
    "IADD": 0x10, "ISUB": 0x11, "IMUL": 0x12, "IMAD": 0x13,
    "SHL": 0x14, "SHR": 0x15, "SRA": 0x16, "AND": 0x17, "OR": 0x18, "XOR": 0x19,
    "IMIN": 0x1B, "IMAX": 0x1C, "ISETP": 0x1D,
    "FADD": 0x20, "FMUL": 0x21, "FFMA": 0x22, "FMIN": 0x23, "FMAX": 0x24,
    "FSETP": 0x25, "F2I": 0x26, "I2F": 0x27,
    "HADD2": 0x30, "HMUL2": 0x31, "HFMA2": 0x32,
}


# ---- conversions between bit patterns and softfloatpy objects ----
def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def signed32(x):
    return x - (1 << 32) if x & 0x80000000 else x


# ---- reference operations ----
def cond_eval(cond, eq, lt_ab, le_ab, lt_ba, le_ba):
    return [eq, not eq, lt_ab, le_ab, lt_ba, le_ba][cond]


def ref_fsetp(cond, a, b):
    fa, fb = f32(a), f32(b)
    return cond_eval(cond, sf.f32_eq(fa, fb), sf.f32_lt_quiet(fa, fb), sf.f32_le_quiet(fa, fb),
                     sf.f32_lt_quiet(fb, fa), sf.f32_le_quiet(fb, fa))


def ref_isetp(cond, unsigned, a, b):
    x, y = (a, b) if unsigned else (signed32(a), signed32(b))
    return cond_eval(cond, x == y, x < y, x <= y, y < x, y <= x)


def is_nan32(x):
    return (x >> 23) & 0xFF == 0xFF and x & 0x7FFFFF


def ref_fminmax(is_max, a, b):
    if is_nan32(a) and is_nan32(b):
        return 0x7FC00000
    if is_nan32(a):
        return b
    if is_nan32(b):
        return a
    fa, fb = f32(a), f32(b)
    if sf.f32_eq(fa, fb):
        # only the zeros differ in bits: -0 orders below +0
        neg = a if a >> 31 else b
        pos = b if a >> 31 else a
        return pos if is_max else neg
    a_less = sf.f32_lt_quiet(fa, fb)
    return (b if a_less else a) if is_max else (a if a_less else b)


def ref_half2(op, a, b, c):
    out = 0
    for shift in (0, 16):
        x, y, z = (f16((v >> shift) & 0xFFFF) for v in (a, b, c))
        if op == "HADD2":
            r = sf.f16_add(x, y)
        elif op == "HMUL2":
            r = sf.f16_mul(x, y)
        else:
            r = sf.f16_mul_add(x, y, z)
        out |= bits_of(r) << shift
    return out


def reference(op, mod, imm, lane_index, psel, a, b, c):
    """Returns (data, pred) for one lane."""
    if op == "FADD":
        return bits_of(sf.f32_add(f32(a), f32(b))), 0
    if op == "FMUL":
        return bits_of(sf.f32_mul(f32(a), f32(b))), 0
    if op == "FFMA":
        return bits_of(sf.f32_mul_add(f32(a), f32(b), f32(c))), 0
    if op in ("FMIN", "FMAX"):
        return ref_fminmax(op == "FMAX", a, b), 0
    if op == "FSETP":
        return 0, int(ref_fsetp(mod & 7, a, b))
    if op == "F2I":
        if mod & 1:
            return sf.f32_to_ui32(f32(a), RTZ, False).to_int() & MASK32, 0
        return sf.f32_to_i32(f32(a), RTZ, False).to_int() & MASK32, 0
    if op == "I2F":
        if mod & 1:
            return bits_of(sf.ui32_to_f32(sf.UInt32.from_int(a))), 0
        return bits_of(sf.i32_to_f32(sf.Int32.from_int(signed32(a)))), 0
    if op in ("HADD2", "HMUL2", "HFMA2"):
        return ref_half2(op, a, b, c), 0
    if op == "IADD":
        return (a + b) & MASK32, 0
    if op == "ISUB":
        return (a - b) & MASK32, 0
    if op == "IMUL":
        return (a * b) & MASK32, 0
    if op == "IMAD":
        return (a * b + c) & MASK32, 0
    if op == "SHL":
        return (a << (b & 31)) & MASK32, 0
    if op == "SHR":
        return a >> (b & 31), 0
    if op == "SRA":
        return (signed32(a) >> (b & 31)) & MASK32, 0
    if op == "AND":
        return a & b, 0
    if op == "OR":
        return a | b, 0
    if op == "XOR":
        return a ^ b, 0
    if op in ("IMIN", "IMAX"):
        x, y = (a, b) if mod & 1 else (signed32(a), signed32(b))
        pick_a = (x <= y) if op == "IMIN" else (x >= y)
        return a if pick_a else b, 0
    if op == "ISETP":
        return 0, int(ref_isetp(mod & 7, mod >> 3, a, b))
    if op == "SEL":
        return a if psel else b, 0
    if op == "MOV":
        return a, 0
    if op == "MOVI":
        return imm, 0
    if op == "S2R":
        return (imm + (lane_index if mod & 1 else 0)) & MASK32, 0
    raise ValueError(op)


# ---- operand generators ----
def int_operand(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return rng.choice([0, 1, 2, MASK32, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFE])
    if kind == 1:
        return rng.randrange(64)
    if kind == 2:
        return (-rng.randrange(1, 64)) & MASK32
    if kind == 3:
        return rng.getrandbits(rng.randrange(1, 33))
    return rng.getrandbits(32)


def f2i_operand(rng):
    if rng.randrange(6) == 0:
        return fpo.special(fpo.F32, rng)
    # exponents from below one to beyond the 32-bit range
    exp = rng.randrange(120, 162)
    frac = fpo.sparse_frac(fpo.F32, rng) if rng.randrange(2) else rng.getrandbits(23)
    return fpo.F32.pack(rng.randrange(2), exp, frac)


def i2f_operand(rng):
    kind = rng.randrange(4)
    if kind == 0:
        # halfway and near-halfway patterns above 24 bits
        width = rng.randrange(25, 33)
        top = rng.getrandbits(24) | (1 << 23)
        low_w = width - 24
        low = rng.choice([1 << (low_w - 1), (1 << (low_w - 1)) - 1, (1 << (low_w - 1)) + 1, 0])
        return ((top << low_w) | (low & ((1 << low_w) - 1))) & MASK32
    return int_operand(rng)


def lane_operands(op, rng):
    fmt = fpo.F32
    if op == "FFMA":
        return fpo.triple(fmt, rng, True)
    if op == "FMUL":
        a, b, _ = fpo.triple(fmt, rng, False)
        return a, b, rng.getrandbits(32)
    if op in ("FADD", "FMIN", "FMAX", "FSETP"):
        a, b = fpo.add_pair(fmt, rng)
        if rng.randrange(2):
            a, b = b, a
        if op != "FADD" and rng.randrange(4) == 0:
            b = a if rng.randrange(2) else a ^ 0x80000000
        return a, b, rng.getrandbits(32)
    if op == "F2I":
        return f2i_operand(rng), rng.getrandbits(32), rng.getrandbits(32)
    if op == "I2F":
        return i2f_operand(rng), rng.getrandbits(32), rng.getrandbits(32)
    if op in ("HADD2", "HMUL2", "HFMA2"):
        lo = fpo.triple(fpo.F16, rng, True) if op != "HADD2" else fpo.add_pair(fpo.F16, rng) + (0,)
        hi = fpo.triple(fpo.F16, rng, True) if op != "HADD2" else fpo.add_pair(fpo.F16, rng) + (0,)
        return tuple((h << 16) | l for l, h in zip(lo, hi))
    a, b, c = int_operand(rng), int_operand(rng), int_operand(rng)
    if op in ("ISETP", "IMIN", "IMAX") and rng.randrange(4) == 0:
        b = a
    return a, b, c


def modifier(op, rng):
    if op in ("FSETP",):
        return rng.randrange(6)
    if op == "ISETP":
        return rng.randrange(6) | (rng.randrange(2) << 3)
    if op in ("IMIN", "IMAX", "F2I", "I2F", "S2R"):
        return rng.randrange(2)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--requests", type=int, default=320, help="half-warp requests per opcode")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = []
    for op in OPCODES:
        for _ in range(args.requests):
            mod = modifier(op, rng)
            imm = int_operand(rng)
            half = rng.randrange(2)
            mask = rng.getrandbits(LANES) if rng.randrange(4) == 0 else 0xFFFF
            psel = rng.getrandbits(LANES)
            a, b, c, res = [], [], [], []
            pred = 0
            for lane in range(LANES):
                x, y, z = lane_operands(op, rng)
                data, p = reference(op, mod, imm, half * LANES + lane, (psel >> lane) & 1, x, y, z)
                a.append(x)
                b.append(y)
                c.append(z)
                res.append(data)
                pred |= p << lane
            fields = [OPCODES[op], mod, imm, half, mask, psel] + a + b + c + res + [pred]
            lines.append("\n".join(f"{v:x}" for v in fields))
    rng.shuffle(lines)
    with open(args.out, "w") as out:
        out.write(f"{len(lines):x}\n" + "\n".join(lines) + "\n")
    print(f"{len(lines)} requests, {len(lines) * LANES} lane vectors written to {args.out}")


if __name__ == "__main__":
    main()
