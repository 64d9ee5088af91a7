; the round count stored to one shared word per lane, 4,000 rounds
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R5, 0
        MOVI  R6, 1
        MOVI  R7, 4000
loop:   ST.S  [R2], R5
        IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA loop, done
done:   EXIT
