; every warp loads the same line in each of 16 rounds, so the fifth load of
; a round to the missing line waits in the L1 for the fill
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R4, 0
        MOVI  R5, 0
        MOVI  R6, 1
        MOVI  R7, 16
        MOVI  R8, 128
loop:   LD.G0 R3, [R2]
        IADD  R4, R4, R3
        IADD  R2, R2, R8
        IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA loop, done
done:   S2R   R9, SR_TID
        SHL   R9, R9, R1
        ST.G1 [R9], R4
        EXIT
