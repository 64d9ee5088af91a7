; kept_credit_warm.s: one coalesced load of the window's first line
        S2R   R1, SR_TID
        MOVI  R2, 4
        IMUL  R1, R1, R2
        LD.G0 R3, [R1]
        EXIT
