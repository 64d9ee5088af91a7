; warps of sub-core 0 load a word of 32 lines four times a round into one
; register bank and write twelve ALU results into the same bank, 20 rounds;
; the other warps exit
        S2R   R0, SR_WARPID
        MOVI  R1, 3
        AND   R3, R0, R1
        MOVI  R4, 0
        ISETP.NE P0, R3, R4
        @P0 EXIT
        S2R   R3, SR_LANEID
        MOVI  R1, 7
        SHL   R2, R3, R1
        MOVI  R1, 2
        SHR   R4, R0, R1
        MOVI  R5, 12
        SHL   R4, R4, R5
        IADD  R2, R2, R4
        MOVI  R5, 1
        MOVI  R6, 0
        MOVI  R7, 20
        MOVI  R56, 0
loop:   LD.G0 R40, [R2]
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        LD.G0 R44, [R2+4]
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        LD.G0 R48, [R2+8]
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        IADD  R8, R5, R5
        LD.G0 R52, [R2+12]
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R56, R56, R40
        IADD  R56, R56, R44
        IADD  R56, R56, R48
        IADD  R56, R56, R52
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA loop, done
done:   S2R   R3, SR_TID
        MOVI  R1, 2
        SHL   R3, R3, R1
        IADD  R4, R56, R8
        ST.G1 [R3], R4
        EXIT
