; park_then_fault.s: a delayed coalesced load, a second delay, an
; illegal word
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R5, 0
        MOVI  R6, 1
        S2R   R7, SR_CTAID_X
        S2R   R8, SR_CTAID_Y
first:  IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA first, load
load:   LD.G0 R3, [R2]
        MOVI  R5, 0
second: IADD  R5, R5, R6
        ISETP.LT P0, R5, R8
        @P0 BRA second, fault
fault:  .raw  0x0500000000000000
        EXIT
