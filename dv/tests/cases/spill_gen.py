#!/usr/bin/env python3
# ============================================================================
# spill_gen.py : deep-divergence kernels for the SIMT stack spill cases
# ============================================================================

import os

HERE = os.path.dirname(os.path.abspath(__file__))

# ---- lane ladder ----
# Level k sends lane k (shifted by R9) down its own path and keeps the other
# lanes on the fall-through side, which stays on the stack until the end, so
# level k peaks at k + 3 entries.


def ladder(levels, exit_level=None, inner_loop=False, prefix=""):
    lines = []
    for k in range(levels):
        lines += ["        MOVI  R5, %d" % k,
                  "        IADD  R5, R5, R9",
                  "        ISETP.EQ P0, R1, R5",
                  "        @P0 BRA %spath%d, %sjoin%d" % (prefix, k, prefix, k),
                  "        IADD  R4, R4, R2"]
        if k == exit_level:
            # odd lanes leave here, below every spilled level
            lines += ["        AND   R6, R1, R2",
                      "        ISETP.NE P1, R6, R10",
                      "        @P1 EXIT"]
    if inner_loop:
        lines += ["        MOVI  R6, 3",
                  "        AND   R8, R1, R6",
                  "        IADD  R8, R8, R2",
                  "%sspin:" % prefix,
                  "        IMAD  R3, R3, R12, R1",
                  "        ISUB  R8, R8, R2",
                  "        ISETP.GT P2, R8, R10",
                  "        @P2 BRA %sspin, %sspun" % (prefix, prefix),
                  "%sspun:" % prefix]
    for k in reversed(range(levels)):
        lines += ["        BRA   %sjoin%d, %sjoin%d" % (prefix, k, prefix, k),
                  "%spath%d:" % (prefix, k),
                  "        MOVI  R6, 0x%08x" % ((0x9E3779B9 * (k + 1)) & 0xFFFFFFFF),
                  "        XOR   R3, R3, R6",
                  "        IMAD  R3, R3, R12, R6",
                  "%sjoin%d:" % (prefix, k),
                  "        IADD  R7, R7, R2"]
    return lines


def prologue():
    return ["        S2R   R0, SR_TID",
            "        S2R   R1, SR_LANEID",
            "        MOVI  R2, 1",
            "        MOVI  R3, 0",
            "        MOVI  R4, 0",
            "        MOVI  R7, 0",
            "        MOVI  R9, 0",
            "        MOVI  R10, 0",
            "        MOVI  R12, 0x01000193"]


def epilogue():
    return ["        MOVI  R6, 4",
            "        SHL   R11, R0, R6",
            "        ST.G0 [R11], R3",
            "        ST.G0 [R11+4], R4",
            "        ST.G0 [R11+8], R7",
            "        ST.G0 [R11+12], R9",
            "        EXIT"]


def paths():
    """31 levels: every lane of the warp on its own path, 33 entries deep"""
    return prologue() + ladder(31) + epilogue()


def looped():
    """Three rounds of a 12-level ladder with a divergent loop at the bottom"""
    lines = prologue()
    lines += ["round:"]
    lines += ladder(12, inner_loop=True)
    lines += ["        IADD  R9, R9, R2",
              "        MOVI  R6, 3",
              "        ISETP.LT P3, R9, R6",
              "        @P3 BRA round, done",
              "done:"]
    return lines + epilogue()


def exits():
    """Odd lanes exit 20 levels down, then the spilled entries are filled"""
    return prologue() + ladder(24, exit_level=20) + epilogue()


def main():
    banner = "; %s, written by spill_gen.py\n"
    for name, body in (("spill_paths", paths()), ("spill_loop", looped()), ("spill_exit", exits())):
        with open(os.path.join(HERE, name + ".s"), "w") as out:
            out.write(banner % name)
            out.write("\n".join(body) + "\n")


if __name__ == "__main__":
    main()
