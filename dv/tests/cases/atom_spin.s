; one line's words incremented by global atomics, 4,000 rounds, each waiting for the last
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R4, 0
        MOVI  R5, 0
        MOVI  R6, 1
        MOVI  R7, 4000
loop:   ATOM.G0.ADD R3, [R2], R6
        IADD  R4, R4, R3
        IADD  R5, R5, R6
        ISETP.LT P0, R5, R7
        @P0 BRA loop, done
done:   EXIT
