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


# ============================================================================
# Mixed tenants
# ============================================================================

# Faulting CTAs by cause: descriptor fields beside split=3, using the kernels
# and bus-error ranges that mixed_tenants() places
FAULTS = {
    "ILLEGAL":      ["threads=40 code=f_illegal entry=%d"],
    "REG_RANGE":    ["threads=64 code=f_misc entry=0"],
    "PC_RANGE":     ["threads=32 code=f_misc entry=78"],
    "ADDR_RANGE":   ["threads=32 code=f_misc entry=3 g0=0x600000,64,r"],
    "MISALIGNED":   ["threads=32 code=f_misc entry=8 g0=0x600000,64,r"],
    "PERMISSION":   ["threads=32 code=f_misc entry=20 g0=0x600000,128,r"],
    "SLVERR":       ["threads=32 code=f_misc entry=25 g1=0x520000,128,r",
                     "threads=32 code=f_misc entry=32 g1=0x560000,128,w",
                     "threads=40 code=0x18000,136"],
    "DECERR":       ["threads=32 code=f_misc entry=25 g1=0x540000,128,r",
                     "threads=32 code=f_misc entry=32 g1=0x580000,128,w",
                     "threads=40 code=0x19000,136"],
    "BAR_MISMATCH": ["threads=64 code=f_misc entry=50"],
    "BAR_TIMEOUT":  ["threads=64 code=bar_timeout"],
    "KILLED":       ["threads=64 code=spin"],
    "REJ_LENGTH":   ["threads=64 code=spin length=13"],
    "REJ_FIELD":    ["threads=64 code=spin g2=0x100040,64,r"],
    "REJ_CAPACITY": ["threads=64 code=spin smem=98305"],
}
LATER_FAULTS = {
    "STACK_OVF":    ["threads=32 code=f_misc entry=56"],
    "ATOMIC":       ["threads=32 code=f_misc entry=79 g0=0x610000,128,rw"],
}


def mixed_tenants(seed, clean, kernels, length, all_causes, outdir):
    """Clean random-mix CTAs and faulting CTAs of every cause, in random order"""
    rng = random.Random(seed)
    stem = "tenant_mix_%d" % seed
    words = THREADS * (LAST - FIRST + 1)
    faults = dict(FAULTS, **(LATER_FAULTS if all_causes else {}))

    run = ["# Mixed tenants, seed %d: clean random-mix CTAs beside faulting CTAs of every cause," % seed,
           "# back to back, under random AXI timing, a held completion stream and slow record reads",
           "# (generated by gen_random_mix.py --tenants)",
           "config full-compute",
           "set bar_watchdog 5000"]
    if all_causes:
        run.append("set exclusive_monitor 0")
    run += ["kernel vadd.s 0x10000",
            "kernel f_illegal.s 0x11000",
            "kernel f_misc.s 0x12000",
            "kernel bar_timeout.s 0x14000",
            "kernel spin.s 0x15000",
            "kernel f_refill.s 0x18000",
            "kernel f_refill.s 0x19000",
            "axierr R SLVERR 0x18080 0x18100",
            "axierr R DECERR 0x19080 0x19100",
            "axierr R SLVERR 0x520000 0x520080",
            "axierr R DECERR 0x540000 0x540080",
            "axierr W SLVERR 0x560000 0x560080",
            "axierr W DECERR 0x580000 0x580080"]
    for k in range(kernels):
        name = "%s_%d" % (stem, k)
        with open(os.path.join(outdir, name + ".s"), "w") as out:
            out.write(generate(seed * 100 + k, length, "full-compute"))
        run.append("kernel %s.s 0x%x" % (name, 0x40000 + 0x8000 * k))

    ctas = []
    for j in range(clean):
        data, result = 0x1000000 + 0x10000 * j, 0x2000000 + 0x10000 * j
        run.append("fill 0x%x %d f32 %d" % (data, words // 2, seed * 1000 + j))
        run.append("fill 0x%x %d rand %d" % (data + 2 * words, words // 2, seed * 1000 + 500 + j))
        ctas.append(("clean", "threads=%d regs=40 smem=%d code=%s_%d g0=0x%x,%d,r g1=0x%x,%d,w"
                     % (THREADS, THREADS * 256, stem, rng.randrange(kernels), data, 4 * words, result,
                        4 * words), (result, result + 4 * words)))
    for cause in sorted(faults):
        for fields in faults[cause]:
            if "%d" in fields:
                fields = fields % rng.randrange(10)
            ctas.append((cause, fields, None))
    rng.shuffle(ctas)

    kills = []
    for index, (kind, fields, region) in enumerate(ctas):
        tag = 0x10000 * seed + 0x100 + index
        run.append("cta tag=0x%x split=3 %s" % (tag, fields))
        if region:
            run.append("check 0x%x 0x%x owner=0x%x" % (region[0], region[1], tag))
        if kind == "KILLED":
            kills.append("kill 0x%x %d" % (tag, rng.randrange(2000, 12000)))
    run += kills
    run.append("check 0x600000 0x600080")
    run.append("tb +gap_pct=0 +lat_min=4 +lat_max=400 +ready_pct=60 +resp_pct=60 +done_ready_pct=50 "
               "+done_hold_from=%d +done_hold_to=%d +record_gap=1500"
               % (rng.randrange(3000, 6000), rng.randrange(9000, 14000)))
    path = os.path.join(outdir, stem + ".run")
    with open(path, "w") as out:
        out.write("\n".join(run) + "\n")
    return path


def main():
    parser = argparse.ArgumentParser(description="random instruction-mix test case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, default=400)
    parser.add_argument("--config", default="full-compute",
                        choices=["full-compute", "full-inference", "pnr-compute"])
    parser.add_argument("--outdir", required=True)
    parser.add_argument("--tenants", type=int, default=0,
                        help="write a mixed-tenant case with this many clean CTAs")
    parser.add_argument("--kernels", type=int, default=4, help="random kernels of a mixed-tenant case")
    parser.add_argument("--all-causes", action="store_true",
                        help="also stack overflow and global atomics without an exclusive monitor")
    args = parser.parse_args()

    os.makedirs(args.outdir, exist_ok=True)
    if args.tenants:
        print(mixed_tenants(args.seed, args.tenants, args.kernels, args.length, args.all_causes, args.outdir))
        return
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
