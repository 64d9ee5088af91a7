; out[i] = 3 * in[i] + 7, written over the first kernel by the host
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        MOVI  R4, 3
        MOVI  R6, 7
        IMAD  R5, R3, R4, R6
        ST.G1 [R2], R5
        EXIT
