; fused multiply-add with a subnormal multiplicand and a subnormal addend
; whose shifted-out bits decide the rounding, in all three formats
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 3
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0x000]
        LD.G0 R5, [R2+0x080]
        LD.G0 R6, [R2+0x100]
        LD.G0 R7, [R2+0x180]
        LD.G0 R8, [R2+0x200]
        LD.G0 R9, [R2+0x280]
        LD.G0 R10, [R3+0x300]
        LD.G0 R11, [R3+0x304]
        LD.G0 R12, [R3+0x400]
        LD.G0 R13, [R3+0x404]
        LD.G0 R14, [R3+0x500]
        LD.G0 R15, [R3+0x504]
        FFMA  R16, R4, R5, R6
        HFMA2 R17, R7, R8, R9
        DFMA  R18, R10, R12, R14
        ST.G1 [R2+0x000], R16
        ST.G1 [R2+0x080], R17
        ST.G1 [R3+0x100], R18
        ST.G1 [R3+0x104], R19
        EXIT
