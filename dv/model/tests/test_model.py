#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-tests of the assembler and the reference model
# ============================================================================

import argparse
import glob
import os
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(ROOT, "dv", "asm"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

import fp_vectors  # noqa: E402
import oc_asm  # noqa: E402
import test_oc_asm  # noqa: E402
import oc_case  # noqa: E402
import oc_compare  # noqa: E402
import softfloatpy as sf  # noqa: E402

MASK = 0xFFFFFFFF


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL %s %s" % (name, detail))


# ---- result files ----
def load_case(model, work, name):
    outdir = os.path.join(work, name)
    oc_case.prepare(os.path.join(CASES, name + ".run"), outdir, model)
    mem = {}
    with open(os.path.join(outdir, "mem.txt")) as src:
        for line in src:
            addr, word = line.split()
            mem[int(addr, 16)] = int(word, 16)
    exp_dones, exp_errs, exp_mems = oc_compare.read_expect(os.path.join(outdir, "expect.txt"))
    out = {addr: (word, kind) for addr, word, kind in exp_mems}
    return mem, exp_dones, exp_errs, out


def signed(x):
    return x - (1 << 32) if x & 0x80000000 else x


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def raw32(value):
    return int.from_bytes(value.to_bytes(), "big")


# ==========================================================================
# Assembler
# ==========================================================================

def test_assembler(c):
    for name, ok, detail in test_oc_asm.checks():
        c.check(name, ok, detail)


# ==========================================================================
# Arithmetic
# ==========================================================================

def test_vectors(c, model):
    failures = fp_vectors.run(model, seed=7, count=4000)
    c.check("fp vectors against softfloatpy", not failures, "; ".join(failures[:5]))


# ==========================================================================
# Kernels with known results
# ==========================================================================

def test_vadd(c, model, work):
    mem, dones, errs, out = load_case(model, work, "vadd")
    bad = 0
    for k in range(8):
        a, o = 0x100000 + k * 0x10000, 0x800000 + k * 0x10000
        for i in range(512):
            expected = (mem.get(a + 4 * i, 0) + mem.get(a + 2048 + 4 * i, 0)) & MASK
            bad += out[o + 4 * i] != (expected, "e")
        c.check("vadd cta %d done" % (k + 1), dones[k + 1] == (0, 0))
    c.check("vadd sums", bad == 0, "%d wrong words" % bad)
    c.check("vadd no records", not errs)


def test_int_ops(c, model, work):
    mem, dones, errs, out = load_case(model, work, "int_ops")
    bad = 0
    for t in range(64):
        x, y, z = (mem.get(0x100000 + 4 * t + off, 0) for off in (0, 0x100, 0x200))
        sx, sy = signed(x), signed(y)
        expect = [x + y, x - y, x * y, x * y + z, x << (y & 31), x >> (y & 31), (sx >> (y & 31)),
                  x & y, x | y, x ^ y, min(sx, sy), min(x, y), max(sx, sy), max(x, y)]
        y2 = x if t & 1 else y
        sy2 = signed(y2)
        expect += [int(v) for v in (sx == sy2, sx != sy2, sx < sy2, sx <= sy2, sx > sy2, sx >= sy2,
                                    x < y2, x <= y2, x > y2, x >= y2)]
        expect += [t % 32, t // 32, 3, 5, 7, 64, z if t & 1 else 2 * z, 0x7FFFFFFF if t & 1 else -12345]
        for k, value in enumerate(expect):
            bad += out[0x200000 + 128 * t + 4 * k][0] != value & MASK
    c.check("int_ops results", bad == 0, "%d wrong words" % bad)


def test_fp32_ops(c, model, work):
    mem, dones, errs, out = load_case(model, work, "fp32_ops")
    bad = 0
    rtz = sf.RoundingMode.MIN_MAG
    for t in range(64):
        x, y, z = (mem.get(0x100000 + 4 * t + off, 0) for off in (0, 0x100, 0x200))
        add = raw32(sf.f32_add(f32(x), f32(y)))
        mul = raw32(sf.f32_mul(f32(x), f32(y)))
        fma = raw32(sf.f32_mul_add(f32(x), f32(y), f32(z)))
        chain = raw32(sf.f32_add(sf.f32_mul_add(f32(fma), f32(x), f32(add)), f32(mul)))
        expect = [add, mul, fma,
                  fp_vectors.ref_minmax(x, y, False), fp_vectors.ref_minmax(x, y, True),
                  sf.f32_to_i32(f32(x), rtz, False).to_int() & MASK,
                  sf.f32_to_ui32(f32(x), rtz, False).to_int() & MASK,
                  raw32(sf.i32_to_f32(sf.Int32.from_int(signed(y)))),
                  raw32(sf.ui32_to_f32(sf.UInt32.from_int(y))),
                  fp_vectors.ref_compare(0, x, y), fp_vectors.ref_compare(1, x, z),
                  fp_vectors.ref_compare(2, x, y), fp_vectors.ref_compare(3, y, z),
                  fp_vectors.ref_compare(4, x, z), fp_vectors.ref_compare(5, x, x), chain]
        for k, value in enumerate(expect):
            bad += out[0x200000 + 64 * t + 4 * k][0] != value
    c.check("fp32_ops results", bad == 0, "%d wrong words" % bad)


def test_branches(c, model, work):
    mem, dones, errs, out = load_case(model, work, "branches")
    bad = 0
    for t in range(64):
        lane = t % 32
        r21 = 0x100 if lane < 16 else 0x200
        if lane >= 16:
            r22 = 0x40
        elif not lane & 8:
            r22 = 0x10
        else:
            r22 = (0x30 if lane & 4 else 0x20) + 1
        r23 = lane * (lane // 8 + 1)
        got = [out[0x200000 + 16 * t + 4 * k][0] for k in range(4)]
        bad += got != [1, r21, r22, r23]
    c.check("branches results", bad == 0, "%d wrong threads" % bad)


def test_exit_div(c, model, work):
    mem, dones, errs, out = load_case(model, work, "exit_div")
    first = [out[0x200000 + 4 * t][0] for t in range(64)]
    second = [out[0x200100 + 4 * t][0] for t in range(64)]
    c.check("exit_div first store", first == [0xD0 if t & 1 else 0xE1 for t in range(64)])
    c.check("exit_div after barrier", second == [0 if t & 1 else 0xE1 for t in range(64)])


def test_atomics(c, model, work):
    mem, dones, errs, out = load_case(model, work, "atomics")
    and_all = MASK
    for lane in range(32):
        and_all &= (lane - 16) & MASK

    # one warp: lane l adds l + 1 and sees the sum of 1..l; lane l's CAS succeeds on l
    returned = [out[0x320000 + 32 * lane][0] for lane in range(32)]
    c.check("atomic add returns in lane order", returned == [lane * (lane + 1) // 2 for lane in range(32)])
    cas = [out[0x320000 + 32 * lane + 24][0] for lane in range(32)]
    c.check("atomic cas chain", cas == list(range(32)), str(cas))
    final = [out[0x300000 + 4 * k][0] for k in range(6)]
    c.check("global atomics, one warp", final == [528, 15, 0, and_all, 32, 32], str(final))
    smem = [out[0x330000 + 4 * k][0] for k in range(6)]
    c.check("shared atomics, one warp", smem == [528, 0xFFFFFFF0, MASK, MASK, MASK, 32], str(smem))

    # two warps: only the final values are fixed
    final = [out[0x200000 + 4 * k][0] for k in range(6)]
    c.check("global atomics, two warps", final == [1056, 15, 0, and_all, 32, 32], str(final))
    smem = [out[0x230000 + 4 * k][0] for k in range(6)]
    c.check("shared atomics, two warps", smem == [1056, 0xFFFFFFF0, MASK, MASK, 0, 32], str(smem))


def test_faults(c, model, work):
    mem, dones, errs, out = load_case(model, work, "faults")
    expect = {
        0x200: [(0, 1, 0x0, MASK), (1, 1, 0x0, 0xFF)],
        0x201: [(0, 1, 0x8, MASK)],
        0x204: [(0, 1, 0x20, MASK)],
        0x206: [(0, 1, 0x30, MASK)],
        0x300: [(0, 2, 0x8, MASK)],
        0x301: [(0, 4, 0x30, 0xFFFF0000)],
        0x302: [(0, 5, 0x90, 0x28)],
        0x303: [(0, 6, 0xB8, MASK)],
        0x304: [(0, 8, 0xE0, MASK)],
        0x305: [(0, 8, 0x118, MASK)],
        0x306: [(0, 7, 0xE0, MASK)],
        0x307: [(0, 7, 0x118, MASK)],
        0x308: [(0, 5, 0x180, MASK), (1, 4, 0x180, MASK)],
        0x30A: [(0, 11, 0x240, 0x01010101)],
        0x30B: [(0, 3, 4000 * 8, MASK)],
        0x30D: [(0, 6, 0x30, MASK)],
        0x30E: [(0, 7, 0x0, MASK)],
    }
    for tag, records in expect.items():
        c.check("fault record %x" % tag, sorted(errs.get(tag, [])) == sorted(records), str(errs.get(tag)))
        c.check("fault done %x" % tag, dones[tag][0] == 1)
    mismatch = sorted(errs.get(0x309, []))
    c.check("barrier mismatch alternatives", [r[1] for r in mismatch] == [9, 9] and
            sorted(r[0] for r in mismatch) == [0, 1], str(mismatch))
    clean = [tag for tag in dones if 0x100 <= tag < 0x200]
    c.check("clean CTAs complete", clean and all(dones[tag] == (0, 0) for tag in clean))
    c.check("write-only store CTA completes", dones[0x30C] == (0, 0))
    bad = 0
    for tag in clean:
        a, o = 0x100000 + tag * 0x1000, 0x400000 + tag * 0x1000
        for i in range(64):
            bad += out[o + 4 * i] != ((mem.get(a + 4 * i, 0) + mem.get(a + 256 + 4 * i, 0)) & MASK, "e")
    c.check("clean CTAs beside faults", bad == 0, "%d wrong words" % bad)


def test_descriptors(c, model, work):
    mem, dones, errs, out = load_case(model, work, "desc_reject")
    expect = {0x701: (0, 0), 0x702: (2, 16), 0x703: (2, 16), 0x704: (2, 17), 0x705: (2, 17),
              0x706: (2, 17), 0x707: (2, 17), 0x708: (2, 17), 0x709: (2, 17), 0x70A: (2, 17),
              0x70B: (2, 17), 0x70C: (2, 17), 0x70D: (2, 17), 0x70E: (2, 17), 0x70F: (2, 18),
              0x710: (0, 0), 0x711: (2, 17)}
    c.check("descriptor outcomes", dones == expect, str(dones))
    c.check("rejection records", all(errs[t] == [(0, dones[t][1], 0, 0)] for t in expect if expect[t][0] == 2))
    mem, dones, errs, out = load_case(model, work, "desc_reject_pnr")
    c.check("pnr capacity", dones == {0x801: (0, 0), 0x802: (2, 18), 0x803: (2, 18), 0x804: (0, 0)}, str(dones))


def test_all_cases(c, model, work):
    for run in sorted(glob.glob(os.path.join(CASES, "*.run"))):
        name = os.path.basename(run)[:-4]
        try:
            oc_case.prepare(run, os.path.join(work, name), model)
            c.check("case %s models" % name, True)
        except (RuntimeError, oc_asm.AsmError) as err:
            c.check("case %s models" % name, False, str(err))
    gen = os.path.join(CASES, "gen_random_mix.py")
    for seed, config in ((1, "full-compute"), (2, "full-inference")):
        outdir = os.path.join(work, "random")
        run = subprocess.run([sys.executable, gen, "--seed", str(seed), "--config", config, "--outdir", outdir],
                             capture_output=True, text=True, check=True).stdout.strip()
        oc_case.prepare(run, os.path.join(outdir, "out%d" % seed), model)
        dones = oc_compare.read_expect(os.path.join(outdir, "out%d" % seed, "expect.txt"))[0]
        c.check("random mix %d runs clean" % seed, all(v == (0, 0) for v in dones.values()))


def test_race_warning(c, model, work):
    outdir = os.path.join(work, "race")
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "race.s"), "w") as src:
        src.write("S2R R0, SR_TID\nMOVI R1, 0\nST.G0 [R1], R0\nLD.G0 R2, [R1]\nEXIT\n")
    run = os.path.join(outdir, "race.run")
    with open(run, "w") as src:
        src.write("kernel race.s 0x10000\ncta tag=1 threads=64 regs=4 code=race g0=0x200000,4,rw\n")
    warnings = oc_case.prepare(run, outdir, model)
    c.check("race between warps is reported", "written by another warp" in warnings, warnings)


# ==========================================================================
# Comparator
# ==========================================================================

def test_compare(c, work):
    outdir = os.path.join(work, "sfu")
    expect = os.path.join(outdir, "expect.txt")
    dones, errs, mems = oc_compare.read_expect(expect)

    def write(path, tweak):
        with open(path, "w") as dst:
            for tag, (status, cause) in dones.items():
                dst.write("DONE %08x %d %d\n" % (tag, status, max(cause, 0)))
            for addr, word, kind in mems:
                dst.write("MEM %012x %08x\n" % (addr, tweak(addr, word, kind)))
            dst.write("STAT tb_errors 0\n")

    same = os.path.join(outdir, "tb_same.txt")
    write(same, lambda a, w, k: w)
    problems, checked = oc_compare.compare(expect, same)
    c.check("compare accepts the model's own image", not problems and checked > 0, str(problems[:3]))

    near = os.path.join(outdir, "tb_near.txt")
    write(near, lambda a, w, k: w + 1 if k in ("s0", "s3") else w)
    problems, _ = oc_compare.compare(expect, near)
    c.check("compare accepts one ulp on rcp and lg2", not problems, str(problems[:3]))

    far = os.path.join(outdir, "tb_far.txt")
    write(far, lambda a, w, k: w + 3 if k == "s3" else w)
    problems, _ = oc_compare.compare(expect, far)
    c.check("compare rejects three ulp on lg2", len(problems) > 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--work", default=None)
    args = parser.parse_args()
    model = os.path.abspath(args.model)
    work = args.work or tempfile.mkdtemp(prefix="oc_model_")
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    c = Checker()
    test_assembler(c)
    test_vectors(c, model)
    test_vadd(c, model, work)
    test_int_ops(c, model, work)
    test_fp32_ops(c, model, work)
    test_branches(c, model, work)
    test_exit_div(c, model, work)
    test_atomics(c, model, work)
    test_faults(c, model, work)
    test_descriptors(c, model, work)
    test_all_cases(c, model, work)
    test_race_warning(c, model, work)
    test_compare(c, work)
    print("%d passed, %d failed" % (c.passed, c.failed))
    return 1 if c.failed else 0


if __name__ == "__main__":
    sys.exit(main())
