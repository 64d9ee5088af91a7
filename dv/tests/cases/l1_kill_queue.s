; three live warps and one faulting warp load the same 64 lines, one word a lane
        S2R   R0, SR_LANEID
        MOVI  R2, 7
        SHL   R1, R0, R2
        LD.G0 R4, [R1]
        LD.G0 R5, [R1+0x1000]
        IADD  R6, R4, R5
        S2R   R0, SR_TID
        MOVI  R2, 2
        SHL   R3, R0, R2
        ST.G1 [R3], R6
        EXIT
; entry 11: the same loads, then an access past the window while they wait
        S2R   R0, SR_LANEID
        MOVI  R2, 7
        SHL   R1, R0, R2
        LD.G0 R4, [R1]
        LD.G0 R5, [R1+0x1000]
        MOVI  R7, 0x4000
        LD.G0 R6, [R7]
        EXIT
