; a load of word 0 of 32 lines, one line per lane, then an illegal word
        S2R   R0, SR_LANEID
        MOVI  R1, 7
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        .raw  0x0500000000000000
        EXIT
