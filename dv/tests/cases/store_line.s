; each thread stores its own byte offset to its word of G0, one line per warp
        S2R   R1, SR_TID
        MOVI  R2, 4
        IMUL  R1, R1, R2
        ST.G0 [R1], R1
        EXIT
