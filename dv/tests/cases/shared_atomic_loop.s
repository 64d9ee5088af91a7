; every lane adds 1 to shared word 0, 16 rounds, then thread 0 stores the sum
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 0
        MOVI  R7, 16
loop:   ATOM.S.ADD R8, [R4], R5
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA loop, done
done:   BAR   0, 0
        S2R   R0, SR_TID
        ISETP.EQ P1, R0, R4
        @!P1 EXIT
        LD.S  R9, [R4]
        ST.G1 [R4], R9
        EXIT
