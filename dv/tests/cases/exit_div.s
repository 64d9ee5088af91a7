; odd lanes store and exit inside a divergent path, even lanes go on
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R3, 1
        AND   R4, R0, R3
        MOVI  R5, 0
        ISETP.NE P0, R4, R5
        @P0 BRA odd, join
        MOVI  R6, 0xe0
        BRA   join, join
odd:    MOVI  R6, 0xd0
        ST.G0 [R2], R6
        EXIT
join:   IADD  R6, R6, R3
        ST.G0 [R2], R6
        BAR   0, 32
        ST.G0 [R2+0x100], R6
        EXIT
