; out[i] = in[i] + 1, the kernel before the host rewrites it
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        MOVI  R4, 1
        IADD  R5, R3, R4
        ST.G1 [R2], R5
        EXIT
