; ALU results into registers of one bank, 100 iterations of twelve
        MOVI  R0, 0
        MOVI  R1, 1
        MOVI  R2, 3
        MOVI  R3, 100
loop:
        IADD  R8, R1, R2
        IADD  R12, R1, R2
        IADD  R16, R1, R2
        IADD  R20, R1, R2
        IADD  R24, R1, R2
        IADD  R28, R1, R2
        IADD  R32, R1, R2
        IADD  R36, R1, R2
        IADD  R40, R1, R2
        IADD  R44, R1, R2
        IADD  R48, R1, R2
        IADD  R52, R1, R2
        IADD  R0, R0, R1
        ISETP.LT P0, R0, R3
        @P0 BRA loop, done
done:   S2R   R5, SR_TID
        MOVI  R6, 2
        SHL   R7, R5, R6
        IADD  R9, R0, R52
        ST.G0 [R7], R9
        EXIT
