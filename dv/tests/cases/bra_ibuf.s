; one warp: taken, not-taken, backward and divergent branches with an empty I-buffer
        MOVI  R1, 1
        MOVI  R2, 0
        MOVI  R3, 5
        MOVI  R10, 0
        BRA   fwd, fwd
        MOVI  R10, 0xbad
fwd:    ISETP.EQ P0, R1, R2
        @P0 BRA bad, nt
nt:     IADD  R10, R10, R1
back:   IADD  R2, R2, R1
        ISETP.LT P1, R2, R3
        @P1 BRA back, out
out:    S2R   R4, SR_LANEID
        MOVI  R5, 1
        AND   R6, R4, R5
        ISETP.EQ P2, R6, R5
        @P2 BRA odd, join
        IADD  R10, R10, R3
        BRA   join, join
odd:    IADD  R10, R10, R1
join:   MOVI  R7, 2
        SHL   R8, R4, R7
        ST.G0 [R8], R10
        ST.G0 [R8+0x80], R2
        EXIT
bad:    MOVI  R10, 0xdead
        BRA   join, join
