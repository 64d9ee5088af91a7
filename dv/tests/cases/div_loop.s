; lane l runs l + 1 iterations, so one lane leaves the loop per iteration
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 0
        MOVI  R3, 0
        MOVI  R4, 1
        MOVI  R7, 3
loop:   IMAD  R3, R3, R7, R2
        IADD  R2, R2, R4
        ISETP.LE P0, R2, R1
        @P0 BRA loop, done
done:   MOVI  R5, 2
        SHL   R6, R0, R5
        ST.G0 [R6], R2
        ST.G0 [R6+0x100], R3
        EXIT
