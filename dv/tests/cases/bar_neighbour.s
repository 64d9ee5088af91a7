; every warp stores, meets at a barrier, then reads the next warp's words
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R3, 0x3c000
        IADD  R4, R0, R3
        ST.G0 [R2+0], R4
        ST.S  [R2+0], R4
        BAR   3, 0
        MOVI  R5, 32
        IADD  R6, R0, R5
        S2R   R7, SR_NTID
        ISETP.GE P0, R6, R7
        @P0 ISUB R6, R6, R7
        SHL   R8, R6, R1
        LD.G0 R9, [R8+0]
        LD.S  R10, [R8+0]
        MOVI  R1, 3
        SHL   R11, R0, R1
        ST.G1 [R11+0], R9
        ST.G1 [R11+4], R10
        EXIT
