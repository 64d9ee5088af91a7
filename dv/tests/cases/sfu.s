; special functions: positive operands for rcp, rsq, sqrt, lg2; angles for the
; rest; then every function on special inputs
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 6
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0]
        LD.G0 R5, [R2+0x100]
        LD.G0 R13, [R2+0x200]
        MUFU.RCP  R6, R4
        MUFU.RSQ  R7, R4
        MUFU.SQRT R8, R4
        MUFU.LG2  R9, R4
        MUFU.EX2  R10, R5
        MUFU.SIN  R11, R5
        MUFU.COS  R12, R5
        ST.G1 [R3+0x00], R6
        ST.G1 [R3+0x04], R7
        ST.G1 [R3+0x08], R8
        ST.G1 [R3+0x0c], R9
        ST.G1 [R3+0x10], R10
        ST.G1 [R3+0x14], R11
        ST.G1 [R3+0x18], R12
        MUFU.RCP  R6, R13
        MUFU.RSQ  R7, R13
        MUFU.SQRT R8, R13
        MUFU.LG2  R9, R13
        MUFU.EX2  R10, R13
        MUFU.SIN  R11, R13
        MUFU.COS  R12, R13
        ST.G1 [R3+0x20], R6
        ST.G1 [R3+0x24], R7
        ST.G1 [R3+0x28], R8
        ST.G1 [R3+0x2c], R9
        ST.G1 [R3+0x30], R10
        ST.G1 [R3+0x34], R11
        ST.G1 [R3+0x38], R12
        EXIT
