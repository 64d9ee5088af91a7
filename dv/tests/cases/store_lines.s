; warp w stores word r of lines 32w to 32w + 31 in round r, 8 rounds
        S2R   R0, SR_LANEID
        S2R   R1, SR_WARPID
        MOVI  R2, 5
        SHL   R1, R1, R2
        IADD  R1, R1, R0
        MOVI  R2, 7
        SHL   R2, R1, R2
        S2R   R3, SR_TID
        MOVI  R4, 4
        MOVI  R5, 1
        MOVI  R6, 0
        MOVI  R7, 8
        MOVI  R8, 0x10000
store:  ST.G1 [R2], R3
        IADD  R3, R3, R8
        IADD  R2, R2, R4
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA store, done
done:   EXIT
