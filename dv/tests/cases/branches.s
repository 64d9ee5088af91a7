; uniform, divergent, nested and looped branches
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 2
        SHL   R3, R0, R2
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 16
        MOVI  R7, 8
        MOVI  R8, 4
        MOVI  R20, 0
; uniform taken and not taken
        ISETP.GE P0, R1, R4
        @P0 BRA u1, u1
        MOVI  R20, 0x999
u1:     ISETP.LT P0, R1, R4
        @P0 BRA u2, u2
        IADD  R20, R20, R5
u2:
; if-else on lane < 16
        ISETP.LT P1, R1, R6
        @P1 BRA then1, join1
        MOVI  R21, 0x200
        BRA   join1, join1
then1:  MOVI  R21, 0x100
join1:
; nested: lane < 16, then lane & 8, then lane & 4
        @!P1 BRA outer_else, join2
        AND   R9, R1, R7
        ISETP.NE P2, R9, R4
        @P2 BRA in_then, join3
        MOVI  R22, 0x10
        BRA   join3, join3
in_then: AND  R10, R1, R8
        ISETP.NE P3, R10, R4
        @P3 BRA deep_then, join4
        MOVI  R22, 0x20
        BRA   join4, join4
deep_then: MOVI R22, 0x30
join4:  IADD  R22, R22, R5
join3:  BRA   join2, join2
outer_else: MOVI R22, 0x40
join2:
; loop, divergent exit: lane i runs i / 8 + 1 times
        MOVI  R23, 0
        MOVI  R11, 0
        MOVI  R14, 3
        SHR   R15, R1, R14
loop:   IADD  R23, R23, R1
        IADD  R11, R11, R5
        ISETP.LE P0, R11, R15
        @P0 BRA loop, after
after:  MOVI  R12, 4
        SHL   R13, R0, R12
        ST.G0 [R13+0], R20
        ST.G0 [R13+4], R21
        ST.G0 [R13+8], R22
        ST.G0 [R13+12], R23
        EXIT
