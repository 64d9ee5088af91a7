; each lane stores to its own word of G0, adds 1 to it atomically, then
; meets an illegal word; the store to G1 after it never runs
        S2R   R1, SR_TID
        MOVI  R2, 4
        IMUL  R1, R1, R2
        MOVI  R3, 0x5000
        IADD  R3, R3, R1
        ST.G0 [R1], R3
        MOVI  R6, 1
        ATOM.G0.ADD R5, [R1], R6
        .raw  0x0E00000000000000
        ST.G1 [R1], R5
        EXIT
