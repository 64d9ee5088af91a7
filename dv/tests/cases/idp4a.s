; INT8 four-way dot products, every signedness
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 4
        SHL   R3, R0, R1
        LD.G0 R4, [R2+0]
        LD.G0 R5, [R2+0x100]
        LD.G0 R6, [R2+0x200]
        IDP4A    R7, R4, R5, R6
        IDP4A.SU R8, R4, R5, R6
        IDP4A.US R9, R4, R5, R6
        IDP4A.UU R10, R4, R5, R6
        ST.G1 [R3+0x0], R7
        ST.G1 [R3+0x4], R8
        ST.G1 [R3+0x8], R9
        ST.G1 [R3+0xc], R10
        EXIT
