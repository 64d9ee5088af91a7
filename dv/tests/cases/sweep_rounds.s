; in each of 16 rounds every warp loads word 0 of lines 32r to 32r + 31 of
; window G0, one line per lane, and waits for it; each thread's sum goes to
; window G1
        S2R   R0, SR_LANEID
        MOVI  R1, 7
        SHL   R2, R0, R1
        S2R   R8, SR_TID
        MOVI  R1, 2
        SHL   R21, R8, R1
        MOVI  R4, 0
        MOVI  R5, 0
        MOVI  R6, 1
        MOVI  R7, 16
        MOVI  R9, 4096

round:  LD.G0 R3, [R2]
        IADD  R4, R4, R3
        IADD  R2, R2, R9
        IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA round, done

done:   ST.G1 [R21], R4
        EXIT
