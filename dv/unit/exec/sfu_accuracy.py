#!/usr/bin/env python3
# ============================================================================
# sfu_accuracy.py : measured SFU error against NumPy
# ============================================================================
"""Reads the testbench dump (fn, x, result per line, hexadecimal words) and
prints the worst error of every function: in ulp of the binary32 reference for
RCP, RSQ, SQRT, LG2 and EX2, absolute for SIN and COS on [-pi, pi]. Specials,
flushed results and out-of-range arguments are left to the testbench's own
interval check. Exits non-zero when a bound is exceeded.
"""

import math
import sys

import numpy as np

import gen_sfu_vectors as gen

NAMES = {v: k for k, v in gen.FUNCTIONS.items()}


def main():
    worst = {name: 0.0 for name in gen.FUNCTIONS}
    count = {name: 0 for name in gen.FUNCTIONS}
    with open(sys.argv[1]) as dump:
        for line in dump:
            fn, x_hex, y_hex = line.split()
            name = NAMES[int(fn)]
            x_bits, y_bits = int(x_hex, 16), int(y_hex, 16)
            if (x_bits >> 23) & 0xFF in (0, 0xFF):
                continue
            x = gen.from_bits(x_bits)
            y = gen.from_bits(y_bits)
            r = float(gen.reference(name, x))
            if not math.isfinite(r) or not math.isfinite(y):
                continue
            if name in ("SIN", "COS"):
                if abs(x) > math.pi:
                    continue
                err = abs(y - r)
            else:
                with np.errstate(all="ignore"):
                    r32 = np.float32(r)
                if not math.isfinite(r32) or abs(r) < gen.MIN_NORMAL:
                    continue
                err = abs(y - r) / float(np.spacing(np.abs(r32)))
            worst[name] = max(worst[name], err)
            count[name] += 1
    failed = False
    for name in gen.FUNCTIONS:
        if name in gen.ULP_BOUND:
            bound = gen.ULP_BOUND[name] + 0.5
            text = f"{worst[name]:.3f} ulp (bound {gen.ULP_BOUND[name]} ulp of the rounded reference)"
        else:
            bound = gen.ABS_BOUND
            text = f"2^{math.log2(worst[name]) if worst[name] else -math.inf:.2f} absolute (bound 2^-21)"
        ok = worst[name] <= bound and count[name] > 0
        failed |= not ok
        print(f"{name:5s} {count[name]:6d} results  worst {text}  {'ok' if ok else 'FAIL'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
