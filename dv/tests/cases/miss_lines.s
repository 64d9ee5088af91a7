; miss_lines.s: each thread loads word 0 of its own line of G0 and stores it
; to its own word of G1
        S2R   R0, SR_TID
        MOVI  R1, 7
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        MOVI  R1, 2
        SHL   R4, R0, R1
        ST.G1 [R4], R3
        EXIT
