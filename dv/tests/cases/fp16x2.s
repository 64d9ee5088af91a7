; packed half precision
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 4
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0]
        LD.G0 R5, [R2+0x100]
        LD.G0 R6, [R2+0x200]
        HADD2 R7, R4, R5
        HMUL2 R8, R4, R5
        HFMA2 R9, R4, R5, R6
        HFMA2 R10, R9, R8, R7
        ST.G1 [R3+0x0], R7
        ST.G1 [R3+0x4], R8
        ST.G1 [R3+0x8], R9
        ST.G1 [R3+0xc], R10
        EXIT
