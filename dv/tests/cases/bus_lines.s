; 0: a load over three lines at a 12-byte stride, then a store of its data
        S2R   R0, SR_LANEID
        MOVI  R1, 12
        IMUL  R2, R0, R1
        LD.G0 R3, [R2]
        MOVI  R1, 2
        SHL   R4, R0, R1
        ST.G1 [R4], R3
        EXIT
; 8: a store over four lines at a 16-byte stride
        S2R   R0, SR_LANEID
        MOVI  R1, 4
        SHL   R2, R0, R1
        MOVI  R3, 0x5A000000
        IADD  R3, R3, R0
        ST.G1 [R2], R3
        EXIT
