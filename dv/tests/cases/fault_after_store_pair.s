; after ctaid.x rounds of delay, a store of two lines, one word per lane at a
; stride of 8 bytes, then an illegal word
        S2R   R0, SR_LANEID
        MOVI  R1, 3
        SHL   R2, R0, R1
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
delay:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA delay, store
store:  MOVI  R3, 0x5c000000
        IADD  R3, R3, R0
        ST.G1 [R2], R3
        .raw  0x0500000000000000
        EXIT
