; warp 0 loads a line and exits at once, the other warps exit
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        ISETP.NE P0, R0, R1
        @P0 EXIT
        S2R   R2, SR_LANEID
        MOVI  R3, 2
        SHL   R4, R2, R3
        LD.G0 R5, [R4]
        EXIT
