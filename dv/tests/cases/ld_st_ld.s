; load miss, store, load to one line
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        MOVI  R4, 0x55000000
        IADD  R5, R3, R4
        ST.G0 [R2], R5
        LD.G0 R6, [R2]
        MOVI  R1, 3
        SHL   R7, R0, R1
        ST.G1 [R7+0], R3
        ST.G1 [R7+4], R6
        EXIT
