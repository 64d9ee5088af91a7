; 0: warp 0 counts 0 and warp 1's lanes 0-15 count 64, which differ as encoded
        S2R   R0, SR_WARPID
        S2R   R1, SR_LANEID
        MOVI  R2, 0
        MOVI  R3, 16
        ISETP.EQ P0, R0, R2
        @P0 BRA count0, count0
        ISETP.LT P1, R1, R3
        @P1 BAR 3, 64
        EXIT
count0: BAR   3, 0
        EXIT
; 11: a guarded barrier with no executing lane in warp 1 does not arrive
        S2R   R0, SR_WARPID
        S2R   R1, SR_TID
        MOVI  R2, 0
        ISETP.EQ P1, R0, R2
        @P1 BAR 2, 32
        BAR   2, 64
        MOVI  R3, 2
        SHL   R4, R1, R3
        ST.G0 [R4], R1
        EXIT
; 21: warp 0 and lanes 0-7 of the other warps exit, so a count-0 barrier never
; fills
        S2R   R0, SR_WARPID
        S2R   R1, SR_LANEID
        MOVI  R2, 0
        MOVI  R3, 8
        ISETP.EQ P0, R0, R2
        @P0 EXIT
        ISETP.LT P2, R1, R3
        @P2 EXIT
        BAR   5, 0
        EXIT
