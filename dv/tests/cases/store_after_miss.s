; in each of 8 rounds warp w loads line 8w + r of window G0 and at once
; stores its lanes' thread ids plus r to the same words, so the store waits
; for the load's fill; the loaded words are summed into window G1
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R21, R0, R1
        S2R   R1, SR_WARPID
        MOVI  R2, 10
        SHL   R1, R1, R2
        S2R   R2, SR_LANEID
        MOVI  R3, 2
        SHL   R2, R2, R3
        IADD  R2, R2, R1
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 8
        MOVI  R7, 128
        MOVI  R20, 0

round:  LD.G0 R8, [R2]
        IADD  R9, R0, R4
        ST.G0 [R2], R9
        IADD  R20, R20, R8
        IADD  R2, R2, R7
        IADD  R4, R4, R5
        ISETP.LT P0, R4, R6
        @P0 BRA round, done

done:   ST.G1 [R21], R20
        EXIT
