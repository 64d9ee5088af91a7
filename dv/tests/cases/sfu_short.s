; sixteen special functions from the first instruction on, on R0, then
; the results
        MUFU.RCP R1, R0
        MUFU.EX2 R2, R0
        MUFU.COS R3, R0
        MUFU.SQRT R4, R0
        MUFU.RCP R1, R0
        MUFU.EX2 R2, R0
        MUFU.COS R3, R0
        MUFU.SQRT R4, R0
        MUFU.RCP R1, R0
        MUFU.EX2 R2, R0
        MUFU.COS R3, R0
        MUFU.SQRT R4, R0
        MUFU.RCP R1, R0
        MUFU.EX2 R2, R0
        MUFU.COS R3, R0
        MUFU.SQRT R4, R0
        S2R   R5, SR_LANEID
        MOVI  R6, 2
        SHL   R5, R5, R6
        ST.G1 [R5], R1
        ST.G1 [R5+128], R2
        ST.G1 [R5+256], R3
        ST.G1 [R5+384], R4
        EXIT
