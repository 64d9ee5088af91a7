; every lane adds 1 to its own word of its warp's line once and stores the
; old value to its word of G1
        S2R   R0, SR_TID
        MOVI  R2, 2
        SHL   R3, R0, R2
        MOVI  R4, 1
        ATOM.G0.ADD R7, [R3+0], R4
        ST.G1 [R3], R7
        EXIT
