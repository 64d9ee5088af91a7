; lane-dependent trip counts around three nested if-else levels, so every lane
; takes its own path and the stack reaches all eight entries
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 0
        MOVI  R3, 0
        MOVI  R4, 1
        MOVI  R7, 3
        MOVI  R8, 0
        MOVI  R9, 0
        MOVI  R11, 2
        MOVI  R12, 4
        MOVI  R13, 5
loop:   IADD  R5, R2, R1
        AND   R6, R5, R4
        ISETP.EQ P0, R6, R4
        @P0 BRA a_taken, a_join
        IADD  R3, R3, R2
        BRA   a_join, a_join
a_taken: AND  R6, R5, R11
        ISETP.EQ P0, R6, R11
        @P0 BRA b_taken, b_join
        XOR   R3, R3, R1
        BRA   b_join, b_join
b_taken: AND  R6, R5, R12
        ISETP.EQ P0, R6, R12
        @P0 BRA c_taken, c_join
        IMUL  R3, R3, R7
        BRA   c_join, c_join
c_taken: IADD R3, R3, R1
        IADD  R3, R3, R13
c_join: IADD  R8, R8, R4
b_join: IADD  R9, R9, R4
a_join: IADD  R2, R2, R4
        ISETP.LE P1, R2, R1
        @P1 BRA loop, done
done:   MOVI  R5, 4
        SHL   R6, R0, R5
        ST.G0 [R6], R2
        ST.G0 [R6+4], R3
        ST.G0 [R6+8], R8
        ST.G0 [R6+12], R9
        EXIT
