; out[i] = in[i]; in from G0, out to G1
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        ST.G1 [R2], R3
        EXIT
