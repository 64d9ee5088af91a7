; 32-line loads, or from entry 13 32-line stores, 2,000 rounds
        S2R   R0, SR_LANEID
        MOVI  R1, 7
        SHL   R2, R0, R1
        MOVI  R4, 0
        MOVI  R5, 0
        MOVI  R6, 1
        MOVI  R7, 2000
loop:   LD.G0 R3, [R2]
        IADD  R4, R4, R3
        IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA loop, done
        EXIT
; entry 13: the value of word 0 of each line, as the run file fills it
        MOVI  R3, 0x5A000000
        IADD  R3, R3, R0
        MOVI  R5, 0
        MOVI  R6, 1
        MOVI  R7, 2000
store:  ST.G1 [R2], R3
        IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA store, done
done:   EXIT
