; load a line into the L1, then store to it; the store is answered SLVERR
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        MOVI  R4, 0x1000
        IADD  R5, R3, R4
        ST.G0 [R2], R5
        EXIT
