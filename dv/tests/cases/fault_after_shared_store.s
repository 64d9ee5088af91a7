; after ctaid.x rounds of delay, a shared store of one word per lane, then an
; illegal word
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
delay:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA delay, shared
shared: ST.S  [R2], R5
        .raw  0x0500000000000000
        EXIT
