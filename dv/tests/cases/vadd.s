; out[i] = a[i] + b[i]; a and b in G0, out in G1
        S2R   R0, SR_TID
        MOVI  R2, 2
        SHL   R1, R0, R2
        S2R   R3, SR_NTID
        SHL   R3, R3, R2
        LD.G0 R4, [R1]
        IADD  R5, R1, R3
        LD.G0 R6, [R5]
        IADD  R7, R4, R6
        ST.G1 [R1], R7
        EXIT
