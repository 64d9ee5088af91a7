#!/usr/bin/env python3
# ============================================================================
# gen_var_vectors.py : variant-unit vectors, FP64 FMA or INT8 dot product
# ============================================================================
"""Writes a $readmemh image: the chunk count, then per chunk request

opcode modifier chunk last mask a[16] b[16] c[16] result[16]

one hexadecimal word a line. FP64 expected values come from softfloatpy and
the dot products from Python integers.
"""

import argparse
import random

import softfloatpy as sf

import fp_operands as fpo

SLOTS = 16
MASK32 = 0xFFFFFFFF
OPCODES = {"DADD": 0x40, "DMUL": 0x41, "DFMA": 0x42, "IDP4A": 0x48}


def f64(bits):
    return sf.Float64.from_bytes(bits.to_bytes(8, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def ref_fp64(op, a, b, c):
    if op == "DADD":
        return bits_of(sf.f64_add(f64(a), f64(b)))
    if op == "DMUL":
        return bits_of(sf.f64_mul(f64(a), f64(b)))
    return bits_of(sf.f64_mul_add(f64(a), f64(b), f64(c)))


def ref_dp4a(mod, a, b, c):
    total = c
    for i in range(4):
        x = (a >> (8 * i)) & 0xFF
        y = (b >> (8 * i)) & 0xFF
        if not mod & 1 and x & 0x80:
            x -= 256
        if not mod & 2 and y & 0x80:
            y -= 256
        total += x * y
    return total & MASK32


def dp4a_word(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return 0
    if kind == 1:
        return sum(rng.choice([0x00, 0x01, 0x7F, 0x80, 0x81, 0xFF]) << (8 * i) for i in range(4))
    return rng.getrandbits(32)


def fp64_chunk(op, rng):
    a, b, c, res = [0] * SLOTS, [0] * SLOTS, [0] * SLOTS, [0] * SLOTS
    mask = 0
    lane_mask = rng.getrandbits(4) if rng.randrange(4) == 0 else 0xF
    for lane in range(4):
        if op == "DADD":
            x, y = fpo.add_pair(fpo.F64, rng)
            z = rng.getrandbits(64)
        else:
            x, y, z = fpo.triple(fpo.F64, rng, op == "DFMA")
        r = ref_fp64(op, x, y, z)
        for slot, value in ((2 * lane, 0), (2 * lane + 1, 32)):
            a[slot] = (x >> value) & MASK32
            b[slot] = (y >> value) & MASK32
            c[slot] = (z >> value) & MASK32
            res[slot] = (r >> value) & MASK32
        if (lane_mask >> lane) & 1:
            mask |= 3 << (2 * lane)
    return 0, mask, a, b, c, res


def dp4a_chunk(rng):
    mod = rng.randrange(4)
    a = [dp4a_word(rng) for _ in range(SLOTS)]
    b = [dp4a_word(rng) for _ in range(SLOTS)]
    c = [dp4a_word(rng) if rng.randrange(2) else rng.getrandbits(32) for _ in range(SLOTS)]
    res = [ref_dp4a(mod, x, y, z) for x, y, z in zip(a, b, c)]
    mask = rng.getrandbits(SLOTS) if rng.randrange(4) == 0 else 0xFFFF
    return mod, mask, a, b, c, res


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--variant", choices=["compute", "inference"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--instructions", type=int, default=400, help="warp instructions per opcode")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    ops = ["DADD", "DMUL", "DFMA"] if args.variant == "compute" else ["IDP4A"]
    chunks_per_warp = 8 if args.variant == "compute" else 2
    instructions = [op for op in ops for _ in range(args.instructions)]
    rng.shuffle(instructions)

    words = []
    for op in instructions:
        for chunk in range(chunks_per_warp):
            if op == "IDP4A":
                mod, mask, a, b, c, res = dp4a_chunk(rng)
            else:
                mod, mask, a, b, c, res = fp64_chunk(op, rng)
            last = int(chunk == chunks_per_warp - 1)
            words.append([OPCODES[op], mod, chunk, last, mask] + a + b + c + res)
    with open(args.out, "w") as out:
        out.write(f"{len(words):x}\n")
        for fields in words:
            out.write("\n".join(f"{v:x}" for v in fields) + "\n")
    print(f"{len(words)} chunk requests written to {args.out}")


if __name__ == "__main__":
    main()
