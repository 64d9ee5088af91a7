; lines_after_delay.s: a delayed load of one line per lane, then an
; illegal word
        S2R   R0, SR_LANEID
        MOVI  R1, 7
        SHL   R2, R0, R1
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
delay:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA delay, lines
lines:  LD.G0 R3, [R2]
        .raw  0x0500000000000000
        EXIT
