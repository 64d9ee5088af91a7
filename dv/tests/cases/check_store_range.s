; a store, a load past the end of G1, then two younger stores
        S2R   R1, SR_TID
        MOVI  R7, 4
        IMUL  R1, R1, R7
        MOVI  R3, 0xB0000000
        IADD  R3, R3, R1
        ST.G0 [R1], R3
        MOVI  R4, 4096
        IADD  R4, R1, R4
        LD.G1 R5, [R4]
        ST.G0 [R1+128], R3
        ST.G0 [R1+256], R3
        EXIT
