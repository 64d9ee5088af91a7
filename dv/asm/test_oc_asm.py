#!/usr/bin/env python3
# ============================================================================
# test_oc_asm.py : encodings and errors of the assembler
# ============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import oc_asm  # noqa: E402

ENCODINGS = [
    ("MOVI R1, 0x3f800000", 0x090004003F800000),
    ("MOV R2, R1", 0x0800081000000000),
    ("S2R R0, SR_TID", 0x0A00000000000000),
    ("IADD R3, R1, R2", 0x10000C1008000000),
    ("IMAD R4, R1, R2, R3", 0x1300101008300000),
    ("IMIN.U R1, R2, R3", 0x1B0104200C000000),
    ("ISETP.LT.U P1, R2, R3", 0x1D0A04200C000000),
    ("FSETP.GE P0, R1, R2", 0x2505001008000000),
    ("SEL R1, R2, R3, P1", 0x0B0004210C000000),
    ("F2I.U R1, R2", 0x2601042000000000),
    ("MUFU.RSQ R1, R2", 0x3801042000000000),
    ("DFMA R2, R4, R6, R8", 0x4200084018800000),
    ("IDP4A.US R1, R2, R3, R4", 0x480104200C400000),
    ("LD.G0 R1, [R2+16]", 0x5000042000000010),
    ("LD.S R1, [R2-4]", 0x50000424000FFFFC),
    ("ST.G1 [R2+0], R3", 0x510000210C000000),
    ("ATOM.G0.ADD R1, [R2+0], R3", 0x520004200C000000),
    ("ATOM.S.CAS R1, [R2], R3, R4", 0x520704240C400000),
    ("ATOM.G0.MIN.U R1, [R2], R3", 0x520904200C000000),
    ("@!P2 BAR 1, 64", 0x03E1000000000040),
    ("BAR 0, 0", 0x0300000000000000),
    ("EXIT", 0x0100000000000000),
    ("FENCE", 0x0400000000000000),
    ("NOP", 0x0000000000000000),
    (".raw 0xdeadbeef00000000", 0xDEADBEEF00000000),
]

BAD_SOURCE = ["IADD R1, R2", "FOO R1", "MOVI R64, 1", "LD.G5 R1, [R2]", "ISETP P0, R1, R2",
              "LD.G0 R1, [R2+0x80000]", "BRA nowhere, 0", "BAR 8, 32", "MUFU.TAN R1, R2"]


def checks():
    """Yields (name, passed, detail) for every assembler check."""
    for text, word in ENCODINGS:
        got = oc_asm.assemble(text)
        yield "asm " + text, got == [word], "%016x" % got[0] if got else "nothing"
    source = "top: NOP ; comment\n  @P0 BRA top, end // other\nend: EXIT\n"
    yield "asm labels", oc_asm.assemble(source) == [0, 0x0280000000020000, 0x0100000000000000], ""
    for text in BAD_SOURCE:
        try:
            oc_asm.assemble(text)
            yield "asm rejects " + text, False, ""
        except oc_asm.AsmError:
            yield "asm rejects " + text, True, ""


def main():
    results = list(checks())
    for name, ok, detail in results:
        if not ok:
            print("FAIL %s %s" % (name, detail))
    failed = sum(1 for _, ok, _ in results if not ok)
    print("%d passed, %d failed" % (len(results) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
