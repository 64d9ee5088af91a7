; gatom_retry.s: global atomics on a word per lane, on one word and on two
; lines, every returned value stored per thread
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 2
        SHL   R3, R1, R2
        MOVI  R4, 1
        IADD  R5, R1, R4
        MOVI  R6, 4
        SHL   R7, R0, R6
        MOVI  R9, 0
        SHL   R11, R3, R4

; a word per lane on line 0
        ATOM.G0.ADD R8, [R3+0], R5
; every lane on one word of line 1
        ATOM.G0.ADD R10, [R9+128], R5
; lanes 0-15 on line 2, lanes 16-31 on line 3
        ATOM.G0.EXCH R12, [R11+256], R0

        ST.G1 [R7+0], R8
        ST.G1 [R7+4], R10
        ST.G1 [R7+8], R12
        EXIT
