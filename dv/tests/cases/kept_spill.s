; after ctaid.x rounds of delay, four nested branches that each send lane k
; the other way, so the fourth spills its stack, then an illegal word
        S2R   R0, SR_LANEID
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
delay:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA delay, nest
nest:   MOVI  R1, 0
        ISETP.GT P0, R0, R1
        @P0 BRA level1, join1
        EXIT
level1: MOVI  R1, 1
        ISETP.GT P0, R0, R1
        @P0 BRA level2, join2
        EXIT
level2: MOVI  R1, 2
        ISETP.GT P0, R0, R1
        @P0 BRA level3, join3
        EXIT
level3: MOVI  R1, 3
        ISETP.GT P0, R0, R1
        @P0 BRA level4, join4
        EXIT
level4: .raw  0x0500000000000000
        EXIT
join4:  EXIT
join3:  EXIT
join2:  EXIT
join1:  EXIT
