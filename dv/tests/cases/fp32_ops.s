; FP32 arithmetic, compares and conversions on random and special operands
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 6
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0]
        LD.G0 R5, [R2+0x100]
        LD.G0 R6, [R2+0x200]
        FADD  R7, R4, R5
        FMUL  R8, R4, R5
        FFMA  R9, R4, R5, R6
        FMIN  R10, R4, R5
        FMAX  R11, R4, R5
        F2I   R12, R4
        F2I.U R13, R4
        I2F   R14, R5
        I2F.U R15, R5
        MOVI  R16, 0
        MOVI  R17, 1
        FSETP.EQ P0, R4, R5
        SEL   R18, R17, R16, P0
        FSETP.NE P1, R4, R6
        SEL   R19, R17, R16, P1
        FSETP.LT P2, R4, R5
        SEL   R20, R17, R16, P2
        FSETP.LE P3, R5, R6
        SEL   R21, R17, R16, P3
        FSETP.GT P0, R4, R6
        SEL   R22, R17, R16, P0
        FSETP.GE P1, R4, R4
        SEL   R23, R17, R16, P1
        FFMA  R24, R9, R4, R7
        FADD  R25, R24, R8
        ST.G1 [R3+0x00], R7
        ST.G1 [R3+0x04], R8
        ST.G1 [R3+0x08], R9
        ST.G1 [R3+0x0c], R10
        ST.G1 [R3+0x10], R11
        ST.G1 [R3+0x14], R12
        ST.G1 [R3+0x18], R13
        ST.G1 [R3+0x1c], R14
        ST.G1 [R3+0x20], R15
        ST.G1 [R3+0x24], R18
        ST.G1 [R3+0x28], R19
        ST.G1 [R3+0x2c], R20
        ST.G1 [R3+0x30], R21
        ST.G1 [R3+0x34], R22
        ST.G1 [R3+0x38], R23
        ST.G1 [R3+0x3c], R25
        EXIT
