; one line loaded and at once overwritten with the lane numbers, so the store
; waits for the load's fill; the loaded words go to G1
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R8, [R2]
        ST.G0 [R2], R0
        ST.G1 [R2], R8
        EXIT
