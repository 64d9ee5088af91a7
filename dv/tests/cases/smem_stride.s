; shared memory: conflict-free pass (word = tid) and stride-2 pass (word = 2 tid)
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R1, 3
        SHL   R3, R0, R1
        MOVI  R4, 0x1000
        IADD  R5, R0, R4
        ST.S  [R2+0], R5
        LD.S  R6, [R2+0]
        MOVI  R4, 0x2000
        IADD  R7, R0, R4
        ST.S  [R3+0x400], R7
        LD.S  R8, [R3+0x400]
        LD.S  R9, [R3+0x404]
        ST.G0 [R3+0], R6
        ST.G0 [R3+4], R8
        BAR   0, 0
        LD.S  R10, [R2+0x400]
        ST.G0 [R2+0x200], R10
        ST.G0 [R2+0x300], R9
        EXIT
