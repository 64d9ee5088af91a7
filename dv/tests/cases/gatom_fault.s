; gatom_fault.s: faulting global atomics, selected by entry point
; 0: a word per lane
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        ATOM.G0.ADD R3, [R2], R0
        EXIT
; 5: lanes 3 and 5 misaligned
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R4, 3
        MOVI  R5, 5
        MOVI  R6, 1
        ISETP.EQ P0, R0, R4
        @P0 IADD R2, R2, R6
        ISETP.EQ P1, R0, R5
        @P1 IADD R2, R2, R6
        ATOM.G0.ADD R3, [R2], R0
        EXIT
; 17: lanes 0-15 on line 0, lanes 16-31 on line 1
        S2R   R0, SR_LANEID
        MOVI  R1, 3
        SHL   R2, R0, R1
        ATOM.G0.ADD R3, [R2], R0
        EXIT
