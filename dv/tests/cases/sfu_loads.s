; eight rounds of a load and three special functions per thread
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R3, 512
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 8
loop:   LD.G0 R7, [R2]
        MUFU.RCP  R8, R7
        MUFU.SQRT R9, R7
        MUFU.LG2  R10, R7
        ST.G1 [R2], R8
        ST.G2 [R2], R9
        ST.G3 [R2], R10
        IADD  R2, R2, R3
        IADD  R4, R4, R5
        ISETP.LT P0, R4, R6
        @P0 BRA loop, done
done:   EXIT
