; dependent FFMA chain, 32 iterations of sixteen, one result per thread
        S2R   R0, SR_TID
        I2F   R1, R0
        MOVI  R2, 0x3f7ff000
        MOVI  R3, 0x3c000000
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 32
loop:   FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        FFMA  R1, R1, R2, R3
        IADD  R4, R4, R5
        ISETP.LT P0, R4, R6
        @P0 BRA loop, done
done:   MOVI  R7, 2
        SHL   R8, R0, R7
        ST.G0 [R8], R1
        EXIT
