; gatom_loop.s: a global atomic add per lane on the warp's own line, 400
; rounds, each waiting for the last
        S2R   R0, SR_TID
        MOVI  R2, 2
        SHL   R3, R0, R2
        MOVI  R4, 1
        MOVI  R5, 0
        MOVI  R6, 400

loop:   ATOM.G0.ADD R7, [R3+0], R4
        IADD  R5, R5, R4
        ISETP.LT P0, R5, R6
        @P0 BRA loop, done

done:   ST.G1 [R3], R7
        EXIT
