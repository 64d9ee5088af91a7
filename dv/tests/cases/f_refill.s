; the first line runs, the fetch of the second line is answered with a bus error
        S2R   R0, SR_TID
        MOVI  R1, 1
        IADD  R2, R0, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
        IADD  R2, R2, R1
; second line
        IADD  R2, R2, R1
        EXIT
