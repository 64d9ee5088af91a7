; after ctaid.x rounds of delay, one coalesced load of the window's first line
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
delay:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA delay, load
load:   LD.G0 R3, [R2]
        EXIT
