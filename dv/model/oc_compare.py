#!/usr/bin/env python3
# ============================================================================
# oc_compare.py : checks testbench results against the model's expectations
# ============================================================================

import argparse
import math
import struct
import sys
from collections import defaultdict

# Special-function bounds: ulp for rcp, rsq, sqrt, lg2, ex2, absolute for sin, cos.
# Results below 2^-126 are flushed, so the ulp is counted on the flushed number line.
SFU_ULPS = {0: 1, 1: 1, 2: 1, 3: 2, 4: 2}
SFU_ABS = {5: 2.0 ** -21, 6: 2.0 ** -21}


def as_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def flushed_key(bits):
    """Ordinal on the flushed number line: both zeros, then one step per normal value"""
    mag = bits & 0x7FFFFFFF
    step = 0 if mag < 0x00800000 else mag - 0x007FFFFF
    return -step if bits >> 31 else step


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def is_subnormal(bits):
    return 0 < (bits & 0x7FFFFFFF) < 0x00800000


def sfu_ok(fn, got, expected):
    # NaN and infinity come only from the special-input table, so they are exact
    if is_nan(expected) or is_inf(expected) or is_nan(got) or is_inf(got):
        return got == expected
    if is_subnormal(got):
        return False
    if fn in SFU_ABS:
        return abs(as_float(got) - as_float(expected)) <= SFU_ABS[fn]
    if (got ^ expected) >> 31:
        return False
    return abs(flushed_key(got) - flushed_key(expected)) <= SFU_ULPS[fn]


# A "-" or "*" field of an expected record accepts any value
def field(text, base):
    return None if text in ("-", "*") else int(text, base)


def record_matches(got, option):
    return all(want is None or want == value for value, want in zip(got, option))


def read_expect(path):
    dones, errs, mems = {}, defaultdict(list), []
    with open(path) as src:
        for line in src:
            f = line.split()
            if not f:
                continue
            if f[0] == "DONE":
                dones[int(f[1], 16)] = (int(f[2]), int(f[3]))
            elif f[0] == "ERR":
                errs[int(f[1], 16)].append((field(f[2], 10), int(f[3]), field(f[4], 16), field(f[5], 16)))
            elif f[0] == "MEM":
                mems.append((int(f[1], 16), int(f[2], 16), f[3]))
    return dones, errs, mems


def read_result(path):
    dones, errs, mems, stats = defaultdict(list), defaultdict(list), {}, {}
    with open(path) as src:
        for line in src:
            f = line.split()
            if not f:
                continue
            if f[0] == "DONE":
                dones[int(f[1], 16)].append((int(f[2]), int(f[3])))
            elif f[0] == "ERR":
                errs[int(f[1], 16)].append((int(f[2]), int(f[3]), int(f[4], 16), int(f[5], 16)))
            elif f[0] == "MEM":
                mems[int(f[1], 16)] = int(f[2], 16)
            elif f[0] == "STAT":
                stats[f[1]] = int(f[2])
    return dones, errs, mems, stats


def compare(expect_path, result_path):
    exp_dones, exp_errs, exp_mems = read_expect(expect_path)
    dones, errs, mems, stats = read_result(result_path)
    problems = []

    # completions
    for tag, (status, cause) in exp_dones.items():
        got = dones.get(tag, [])
        if len(got) != 1:
            problems.append("CTA %08x: %d completions, expected 1" % (tag, len(got)))
            continue
        got_status, got_cause = got[0]
        if got_status != status:
            problems.append("CTA %08x: status %d, expected %d" % (tag, got_status, status))
        elif cause >= 0 and got_cause != cause:
            problems.append("CTA %08x: cause %d, expected %d" % (tag, got_cause, cause))
        elif cause < 0 and errs.get(tag) and got_cause != errs[tag][0][1]:
            problems.append("CTA %08x: completion cause %d differs from its record" % (tag, got_cause))
    for tag in dones:
        if tag not in exp_dones:
            problems.append("CTA %08x: unexpected completion" % tag)

    # error records: exactly one per faulting CTA, matching one warp's first fault
    for tag, options in exp_errs.items():
        got = errs.get(tag, [])
        if len(got) != 1:
            problems.append("CTA %08x: %d error records, expected 1" % (tag, len(got)))
        elif not any(record_matches(got[0], option) for option in options):
            problems.append("CTA %08x: record warp %d cause %d pc %08x lanes %08x matches no warp's first fault %s"
                            % ((tag,) + got[0] + (options,)))
    for tag in errs:
        if tag not in exp_errs:
            problems.append("CTA %08x: unexpected error record %s" % (tag, errs[tag]))

    # memory image
    checked = 0
    for addr, expected, kind in exp_mems:
        if kind == "x":
            continue
        if addr not in mems:
            problems.append("MEM %012x: not dumped" % addr)
            continue
        got = mems[addr]
        ok = got == expected if kind == "e" else sfu_ok(int(kind[1:]), got, expected)
        checked += 1
        if not ok:
            problems.append("MEM %012x: %08x, expected %08x (%s)" % (addr, got, expected, kind))

    for name in ("tb_errors", "axi_protocol_errors"):
        if stats.get(name, 0):
            problems.append("%s = %d" % (name, stats[name]))
    return problems, checked


def main():
    parser = argparse.ArgumentParser(description="compare testbench output with the model")
    parser.add_argument("expect", help="expect.txt from the model")
    parser.add_argument("result", help="testbench output")
    args = parser.parse_args()
    problems, checked = compare(args.expect, args.result)
    for problem in problems[:50]:
        print("MISMATCH " + problem)
    if len(problems) > 50:
        print("... %d more" % (len(problems) - 50))
    print("%d words compared, %d mismatches" % (checked, len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
