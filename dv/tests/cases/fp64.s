; FP64 register pairs: three operands per thread, 24 bytes apart
        S2R   R0, SR_TID
        MOVI  R1, 3
        SHL   R2, R0, R1
        MOVI  R1, 5
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0]
        LD.G0 R5, [R2+4]
        LD.G0 R6, [R2+0x200]
        LD.G0 R7, [R2+0x204]
        LD.G0 R8, [R2+0x400]
        LD.G0 R9, [R2+0x404]
        DADD  R10, R4, R6
        DMUL  R12, R4, R6
        DFMA  R14, R4, R6, R8
        DFMA  R16, R14, R12, R10
        ST.G1 [R3+0x00], R10
        ST.G1 [R3+0x04], R11
        ST.G1 [R3+0x08], R12
        ST.G1 [R3+0x0c], R13
        ST.G1 [R3+0x10], R14
        ST.G1 [R3+0x14], R15
        ST.G1 [R3+0x18], R16
        ST.G1 [R3+0x1c], R17
        EXIT
