; spins until the CTA is killed
        S2R   R0, SR_TID
        MOVI  R1, 1
loop:   IADD  R0, R0, R1
        BRA   loop, loop
