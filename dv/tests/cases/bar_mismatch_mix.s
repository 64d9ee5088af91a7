; 0: warp 0 waits for a load before its BAR 1, 64, so warp 1's BAR 1, 32 can
; fill its own phase first and leave warp 0 waiting
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        ISETP.EQ P0, R0, R1
        @P0 LD.G0 R2, [R1]
        @P0 IADD R2, R2, R2
        @P0 BAR 1, 64
        @!P0 BAR 1, 32
        EXIT
; 8: warp 1 waits for the load instead, so its BAR 1, 32 meets warp 0's count
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        ISETP.EQ P0, R0, R1
        @!P0 LD.G0 R2, [R1]
        @!P0 IADD R2, R2, R2
        @P0 BAR 1, 64
        @!P0 BAR 1, 32
        EXIT
; 16: equal counts, warp 0 arrives late with lanes 0-15, so warp 1 fills
; BAR 2, 32 alone and warp 0 waits in the next phase
        S2R   R0, SR_WARPID
        S2R   R3, SR_LANEID
        MOVI  R1, 0
        MOVI  R4, 16
        ISETP.EQ P0, R0, R1
        @!P0 MOVI R4, 32
        @P0 LD.G0 R2, [R1]
        @P0 IADD R2, R2, R2
        ISETP.LT P1, R3, R4
        @P1 BAR 2, 32
        EXIT
