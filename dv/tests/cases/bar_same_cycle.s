; bar_same_cycle.s: full warps leave one barrier together and reach the next
; with equal straight-line code, so their arrivals share a cycle
        S2R   R0, SR_TID
        MOVI  R1, 1
        MOVI  R2, 2
        MOVI  R3, 0
        BAR   0, 0

; one warp's lanes close each phase of barrier 1
        IADD  R3, R3, R1
        IMUL  R3, R3, R2
        IADD  R3, R3, R1
        BAR   1, 32
        BAR   1, 32
        IADD  R3, R3, R1
        BAR   1, 32
        BAR   0, 0

; two warps close each phase of barrier 2
        IMUL  R3, R3, R2
        IADD  R3, R3, R1
        BAR   2, 64
        BAR   2, 64
        IADD  R3, R3, R1

; result per thread
        SHL   R4, R0, R2
        IADD  R3, R3, R0
        ST.G0 [R4], R3
        EXIT
