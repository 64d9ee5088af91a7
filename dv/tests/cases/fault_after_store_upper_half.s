; after ctaid.x rounds of delay, a store of word 16 + lane of G0 for lanes 0
; to 15, the upper half of the window's first line, then an illegal word
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 64
        IADD  R2, R2, R1
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
delay:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA delay, store
store:  MOVI  R3, 0x5d000000
        IADD  R3, R3, R0
        ST.G0 [R2], R3
        .raw  0x0500000000000000
        EXIT
