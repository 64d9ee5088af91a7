; a warp stores then loads the same word, global and shared
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R3, 0x7000
        IADD  R4, R0, R3
        ST.G0 [R2+0], R4
        LD.G0 R5, [R2+0]
        ST.S  [R2+0], R4
        LD.S  R6, [R2+0]
        IADD  R4, R4, R4
        ST.G0 [R2+0], R4
        ST.S  [R2+0], R4
        LD.G0 R7, [R2+0]
        LD.S  R8, [R2+0]
        MOVI  R1, 4
        SHL   R10, R0, R1
        ST.G1 [R10+0], R5
        ST.G1 [R10+4], R6
        ST.G1 [R10+8], R7
        ST.G1 [R10+12], R8
        EXIT
