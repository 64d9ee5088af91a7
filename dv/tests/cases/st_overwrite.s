; a store's data register is overwritten by the next instruction
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R3, 0x11110000
        IADD  R4, R0, R3
        ST.G0 [R2+0], R4
        IADD  R4, R4, R3
        ST.G0 [R2+0x100], R4
        ST.S  [R2+0], R4
        MOVI  R4, 0
        LD.S  R5, [R2+0]
        ST.G0 [R2+0x200], R5
        EXIT
