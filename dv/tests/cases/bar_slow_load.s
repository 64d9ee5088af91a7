; warps 1 and up wait at a barrier while warp 0 loads line 1, stores, then
; loads lines 0 and 1 and waits for both before it arrives
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        ISETP.NE P0, R0, R1
        @P0 BRA wait, wait
        S2R   R2, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R2, R1
        LD.G0 R3, [R2+128]
        IADD  R4, R3, R3
        ST.G1 [R2], R4
        LD.G0 R5, [R2]
        LD.G0 R6, [R2+128]
        IADD  R7, R5, R6
wait:   BAR   1, 128
        EXIT
