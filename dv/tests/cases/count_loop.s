; every thread counts to 300 and stores its count and thread index
        S2R   R0, SR_TID
        MOVI  R1, 1
        MOVI  R2, 300
        MOVI  R3, 0
loop:   IADD  R3, R3, R1
        ISETP.LT P0, R3, R2
        @P0 BRA loop, done
done:   MOVI  R4, 2
        SHL   R5, R0, R4
        IADD  R6, R3, R0
        ST.G0 [R5], R6
        EXIT
