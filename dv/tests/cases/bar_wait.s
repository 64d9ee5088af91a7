; warp 0 waits at barrier 1 while warp 1 spins and never arrives
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        MOVI  R2, 1
        ISETP.EQ P0, R0, R1
        @P0 BAR 1, 64
loop:   IADD  R0, R0, R2
        BRA   loop, loop
; 7: every warp waits at a barrier that counts more threads than the CTA has
        BAR   2, 96
        EXIT
