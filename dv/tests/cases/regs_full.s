; every thread writes R63 and R0-derived values; each CTA fills the whole register file
        S2R   R0, SR_TID
        S2R   R1, SR_CTAID_X
        MOVI  R2, 16
        SHL   R3, R1, R2
        IADD  R63, R0, R3
        MOV   R62, R63
        IADD  R61, R62, R63
        MOVI  R2, 2
        SHL   R4, R0, R2
        ST.G0 [R4], R61
        EXIT
