; warps of sub-core 0 load a word of 32 lines four times a round into one
; register bank and write twelve ALU results into the other three banks, 20
; rounds; the other warps exit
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
        MOVI  R57, 0
loop:   LD.G0 R40, [R2]
        IADD  R9, R5, R5
        IADD  R10, R5, R5
        IADD  R11, R5, R5
        LD.G0 R44, [R2+4]
        IADD  R13, R5, R5
        IADD  R14, R5, R5
        IADD  R15, R5, R5
        LD.G0 R48, [R2+8]
        IADD  R17, R5, R5
        IADD  R18, R5, R5
        IADD  R19, R5, R5
        LD.G0 R52, [R2+12]
        IADD  R21, R5, R5
        IADD  R22, R5, R5
        IADD  R23, R5, R5
        IADD  R57, R57, R40
        IADD  R57, R57, R44
        IADD  R57, R57, R48
        IADD  R57, R57, R52
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA loop, done
done:   S2R   R3, SR_TID
        MOVI  R1, 2
        SHL   R3, R3, R1
        IADD  R4, R57, R9
        ST.G1 [R3], R4
        EXIT
