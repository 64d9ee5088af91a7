; warps 1 to 3 load four lines a round, 32 rounds, from their own 512 bytes;
; warp 0 exits
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        ISETP.EQ P0, R0, R1
        @P0 EXIT
        S2R   R3, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R3, R1
        MOVI  R4, 9
        SHL   R4, R0, R4
        IADD  R2, R2, R4
        MOVI  R5, 1
        MOVI  R6, 0
        MOVI  R7, 32
        MOVI  R12, 0
loop:   LD.G0 R8, [R2]
        LD.G0 R9, [R2+128]
        LD.G0 R10, [R2+256]
        LD.G0 R11, [R2+384]
        IADD  R12, R12, R8
        IADD  R12, R12, R9
        IADD  R12, R12, R10
        IADD  R12, R12, R11
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA loop, done
done:   S2R   R3, SR_TID
        MOVI  R1, 2
        SHL   R3, R3, R1
        ST.G1 [R3], R12
        EXIT
