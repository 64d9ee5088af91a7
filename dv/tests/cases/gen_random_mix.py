#!/usr/bin/env python3
# ============================================================================
# gen_random_mix.py : seeded random instruction-mix kernel and run file
# ============================================================================

import argparse
import os
import random

INT_OPS = ["IADD", "ISUB", "IMUL", "SHL", "SHR", "SRA", "AND", "OR", "XOR",
           "IMIN", "IMIN.U", "IMAX", "IMAX.U"]
FP_OPS = ["FADD", "FMUL", "FMIN", "FMAX", "HADD2", "HMUL2"]
FMA_OPS = ["IMAD", "FFMA", "HFMA2"]
UNARY_OPS = ["MOV", "F2I", "F2I.U", "I2F", "I2F.U"]
CONDITIONS = ["EQ", "NE", "LT", "LE", "GT", "GE"]

# R0-R7 hold addresses and constants, R8-R39 are the random working set
FIRST, LAST = 8, 39
THREADS = 64


def reg(rng):
    return "R%d" % rng.randint(FIRST, LAST)


def guard(rng):
    if rng.random() < 0.25:
        return "@%sP%d " % ("!" if rng.random() < 0.5 else "", rng.randint(0, 3))
    return ""


def instruction(rng, build):
    pick = rng.random()
    if pick < 0.30:
        return "%s %s, %s, %s" % (rng.choice(INT_OPS), reg(rng), reg(rng), reg(rng))
    if pick < 0.50:
        return "%s %s, %s, %s" % (rng.choice(FP_OPS), reg(rng), reg(rng), reg(rng))
    if pick < 0.62:
        return "%s %s, %s, %s, %s" % (rng.choice(FMA_OPS), reg(rng), reg(rng), reg(rng), reg(rng))
    if pick < 0.70:
        return "%s %s, %s" % (rng.choice(UNARY_OPS), reg(rng), reg(rng))
    if pick < 0.78:
        op = rng.choice(["ISETP.%s" % rng.choice(CONDITIONS), "ISETP.%s.U" % rng.choice(CONDITIONS),
                         "FSETP.%s" % rng.choice(CONDITIONS)])
        return "%s P%d, %s, %s" % (op, rng.randint(0, 3), reg(rng), reg(rng))
    if pick < 0.84:
        return "SEL %s, %s, %s, P%d" % (reg(rng), reg(rng), reg(rng), rng.randint(0, 3))
    if pick < 0.88:
        return "MOVI %s, 0x%08x" % (reg(rng), rng.getrandbits(32))
    if pick < 0.93:
        pair = lambda: "R%d" % (2 * rng.randint(FIRST // 2, (LAST - 1) // 2))
        if build == "full-inference":
            sign = rng.choice(["", ".SU", ".US", ".UU"])
            return "IDP4A%s %s, %s, %s, %s" % (sign, reg(rng), reg(rng), reg(rng), reg(rng))
        op = rng.choice(["DADD", "DMUL", "DFMA"])
        count = 4 if op == "DFMA" else 3
        return "%s %s" % (op, ", ".join(pair() for _ in range(count)))
    # shared-memory round trip inside the CTA's own 256-byte slice per thread
    slot = rng.randint(0, 15) * 4
    if rng.random() < 0.5:
        return "ST.S [R1+%d], %s" % (slot, reg(rng))
    return "LD.S %s, [R1+%d]" % (reg(rng), slot)


def generate(seed, length, build):
    rng = random.Random(seed)
    lines = ["; random instruction mix, seed %d" % seed,
             "        S2R   R0, SR_TID",
             "        MOVI  R2, 8",
             "        SHL   R1, R0, R2",
             "        MOVI  R2, 7",
             "        SHL   R3, R0, R2"]
    # working registers from memory, 32 words per thread
    for r in range(FIRST, LAST + 1):
        lines.append("        LD.G0 R%d, [R3+%d]" % (r, 4 * (r - FIRST)))
    for p in range(4):
        lines.append("        ISETP.LT P%d, R%d, R%d" % (p, FIRST + p, FIRST + p + 4))

    label = 0
    count = 0
    while count < length:
        if rng.random() < 0.06:
            # forward if-else on a random predicate, one level deep
            label += 1
            p = rng.randint(0, 3)
            body_t = [instruction(rng, build) for _ in range(rng.randint(1, 4))]
            body_f = [instruction(rng, build) for _ in range(rng.randint(1, 4))]
            lines.append("        @P%d BRA t%d, j%d" % (p, label, label))
            lines += ["        " + i for i in body_f]
            lines.append("        BRA   j%d, j%d" % (label, label))
            lines.append("t%d:" % label)
            lines += ["        " + i for i in body_t]
            lines.append("j%d:" % label)
            count += len(body_t) + len(body_f) + 2
        else:
            lines.append("        " + guard(rng) + instruction(rng, build))
            count += 1

    for r in range(FIRST, LAST + 1):
        lines.append("        ST.G1 [R3+%d], R%d" % (4 * (r - FIRST), r))
    lines.append("        EXIT")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="random instruction-mix test case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, default=400)
    parser.add_argument("--config", default="full-compute",
                        choices=["full-compute", "full-inference", "pnr-compute"])
    parser.add_argument("--outdir", required=True)
    args = parser.parse_args()

    os.makedirs(args.outdir, exist_ok=True)
    stem = "random_mix_%d" % args.seed
    with open(os.path.join(args.outdir, stem + ".s"), "w") as out:
        out.write(generate(args.seed, args.length, args.config))
    words = THREADS * (LAST - FIRST + 1)
    run = ["# random instruction mix, seed %d" % args.seed,
           "config %s" % args.config,
           "kernel %s.s 0x10000" % stem,
           "fill 0x100000 %d f32 %d" % (words // 2, args.seed),
           "fill 0x%x %d rand %d" % (0x100000 + 2 * words, words // 2, args.seed + 1000),
           "cta tag=0x%x threads=%d regs=40 smem=%d code=%s g0=0x100000,%d,r g1=0x200000,%d,w"
           % (0x900 + args.seed % 0x100, THREADS, THREADS * 256, stem, 4 * words, 4 * words),
           "check 0x200000 0x%x" % (0x200000 + 4 * words)]
    with open(os.path.join(args.outdir, stem + ".run"), "w") as out:
        out.write("\n".join(run) + "\n")
    print(os.path.join(args.outdir, stem + ".run"))


if __name__ == "__main__":
    main()
