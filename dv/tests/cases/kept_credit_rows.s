; kept_credit_rows.s: four coalesced line loads per warp, summed and stored
        S2R   R0, SR_WARPID
        MOVI  R2, 512
        IMUL  R0, R0, R2
        S2R   R1, SR_LANEID
        MOVI  R2, 4
        IMUL  R1, R1, R2
        IADD  R1, R0, R1
        LD.G0 R3, [R1]
        LD.G0 R4, [R1+128]
        LD.G0 R5, [R1+256]
        LD.G0 R6, [R1+384]
        IADD  R7, R3, R4
        IADD  R7, R7, R5
        IADD  R7, R7, R6
        ST.G1 [R1], R7
        EXIT
