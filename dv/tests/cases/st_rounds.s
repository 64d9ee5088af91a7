; eight rounds of stores per thread, one 4 KB block per round
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R3, 4096
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 8
loop:   IADD  R7, R0, R4
        ST.G0 [R2], R7
        IADD  R2, R2, R3
        IADD  R4, R4, R5
        ISETP.LT P0, R4, R6
        @P0 BRA loop, done
done:   EXIT
