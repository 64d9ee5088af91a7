; kept_credit_wait.s: a load that hits, then an illegal word
        S2R   R1, SR_TID
        MOVI  R2, 4
        IMUL  R1, R1, R2
        LD.G0 R3, [R1]
        .raw  0x0E00000000000000
        ST.G1 [R1], R3
        EXIT
