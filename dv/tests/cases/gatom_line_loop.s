; every lane adds 1 to its own word of its warp's line, 16 rounds, then
; stores the value that the last round returned
        S2R   R0, SR_TID
        MOVI  R2, 2
        SHL   R3, R0, R2
        MOVI  R4, 1
        MOVI  R5, 0
        MOVI  R6, 16
loop:   ATOM.G0.ADD R7, [R3+0], R4
        IADD  R5, R5, R4
        ISETP.LT P0, R5, R6
        @P0 BRA loop, done
done:   ST.G1 [R3], R7
        EXIT
