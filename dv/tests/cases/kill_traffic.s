; loads, stores and a shared atomic in a loop until the CTA is killed
        S2R   R0, SR_TID
        MOVI  R1, 7
        SHL   R3, R0, R1
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 0
; prologue over six lines
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
loop:   LD.G0 R7, [R3]
        IADD  R7, R7, R0
        ST.G1 [R3], R7
        ATOM.S.ADD R8, [R4], R5
        IADD  R6, R6, R8
; body over two more lines
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        IADD  R6, R6, R5
        BRA   loop, loop
