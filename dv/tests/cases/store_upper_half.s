; each thread stores its own byte offset to word 16 + tid of G0, the upper
; half of the window's first line
        S2R   R1, SR_TID
        MOVI  R2, 4
        IMUL  R1, R1, R2
        MOVI  R2, 64
        IADD  R1, R1, R2
        ST.G0 [R1], R1
        EXIT
