; lanes 0-15 of each warp reach the barrier, then read the next warp's words
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 2
        SHL   R3, R0, R2
        MOVI  R4, 16
        ISETP.LT P0, R1, R4
        @!P0 BRA skip, skip
        ST.S  [R3], R0
        BAR   5, 64
        S2R   R5, SR_NTID
        MOVI  R6, 32
        IADD  R7, R0, R6
        ISETP.GE P1, R7, R5
        @P1 ISUB R7, R7, R5
        SHL   R8, R7, R2
        LD.S  R9, [R8]
        ST.G0 [R3], R9
skip:   EXIT
