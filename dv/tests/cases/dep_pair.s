; back-to-back dependent pairs through registers and predicates
        S2R   R0, SR_TID
        MOVI  R1, 1
        IADD  R2, R0, R1
        IADD  R2, R2, R2
        IMUL  R2, R2, R2
        IADD  R2, R2, R1
        MOVI  R3, 7
        AND   R4, R0, R3
        MOVI  R5, 3
        ISETP.LT P0, R4, R5
        @P0 IADD R2, R2, R1
        ISETP.GE P1, R4, R5
        @P1 BRA skip, skip
        MOVI  R6, 0xabc
        IADD  R2, R2, R6
skip:   I2F   R7, R2
        FMUL  R7, R7, R7
        FSETP.GT P2, R7, R7
        SEL   R8, R1, R7, P2
        MOVI  R9, 2
        SHL   R10, R0, R9
        ST.G0 [R10+0], R2
        ST.G0 [R10+0x100], R8
        EXIT
