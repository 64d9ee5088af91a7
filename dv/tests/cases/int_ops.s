; INT32 straight-line mix; x, y, z from G0, 32 results per thread in G1
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 7
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0]
        LD.G0 R5, [R2+0x100]
        LD.G0 R6, [R2+0x200]
        IADD  R7, R4, R5
        ISUB  R8, R4, R5
        IMUL  R9, R4, R5
        IMAD  R10, R4, R5, R6
        SHL   R11, R4, R5
        SHR   R12, R4, R5
        SRA   R13, R4, R5
        AND   R14, R4, R5
        OR    R15, R4, R5
        XOR   R16, R4, R5
        IMIN  R17, R4, R5
        IMIN.U R18, R4, R5
        IMAX  R19, R4, R5
        IMAX.U R20, R4, R5
        ST.G1 [R3+0x00], R7
        ST.G1 [R3+0x04], R8
        ST.G1 [R3+0x08], R9
        ST.G1 [R3+0x0c], R10
        ST.G1 [R3+0x10], R11
        ST.G1 [R3+0x14], R12
        ST.G1 [R3+0x18], R13
        ST.G1 [R3+0x1c], R14
        ST.G1 [R3+0x20], R15
        ST.G1 [R3+0x24], R16
        ST.G1 [R3+0x28], R17
        ST.G1 [R3+0x2c], R18
        ST.G1 [R3+0x30], R19
        ST.G1 [R3+0x34], R20

; odd threads compare x with itself
        MOVI  R21, 1
        AND   R21, R0, R21
        MOVI  R22, 0
        ISETP.NE P3, R21, R22
        SEL   R5, R4, R5, P3
        MOVI  R23, 1
        ISETP.EQ P0, R4, R5
        SEL   R24, R23, R22, P0
        ST.G1 [R3+0x38], R24
        ISETP.NE P0, R4, R5
        SEL   R24, R23, R22, P0
        ST.G1 [R3+0x3c], R24
        ISETP.LT P0, R4, R5
        SEL   R24, R23, R22, P0
        ST.G1 [R3+0x40], R24
        ISETP.LE P1, R4, R5
        SEL   R24, R23, R22, P1
        ST.G1 [R3+0x44], R24
        ISETP.GT P2, R4, R5
        SEL   R24, R23, R22, P2
        ST.G1 [R3+0x48], R24
        ISETP.GE P0, R4, R5
        SEL   R24, R23, R22, P0
        ST.G1 [R3+0x4c], R24
        ISETP.LT.U P0, R4, R5
        SEL   R24, R23, R22, P0
        ST.G1 [R3+0x50], R24
        ISETP.LE.U P1, R4, R5
        SEL   R24, R23, R22, P1
        ST.G1 [R3+0x54], R24
        ISETP.GT.U P2, R4, R5
        SEL   R24, R23, R22, P2
        ST.G1 [R3+0x58], R24
        ISETP.GE.U P0, R4, R5
        SEL   R24, R23, R22, P0
        ST.G1 [R3+0x5c], R24

; special registers, moves and guarded writes
        S2R   R25, SR_LANEID
        S2R   R26, SR_WARPID
        S2R   R27, SR_CTAID_X
        S2R   R28, SR_CTAID_Y
        S2R   R29, SR_CTAID_Z
        S2R   R30, SR_NTID
        MOV   R31, R6
        MOVI  R32, -12345
        @P3 MOVI R32, 0x7fffffff
        @!P3 IADD R31, R31, R6
        ST.G1 [R3+0x60], R25
        ST.G1 [R3+0x64], R26
        ST.G1 [R3+0x68], R27
        ST.G1 [R3+0x6c], R28
        ST.G1 [R3+0x70], R29
        ST.G1 [R3+0x74], R30
        ST.G1 [R3+0x78], R31
        ST.G1 [R3+0x7c], R32
        EXIT
