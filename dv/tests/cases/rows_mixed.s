; warps on sub-cores 1 to 3 load six lines a round as load_rows does, warp 0
; loads one line a round, and warps 4, 8 and 12 exit
        S2R   R0, SR_WARPID
        MOVI  R1, 3
        AND   R1, R0, R1
        MOVI  R2, 0
        ISETP.NE P0, R1, R2
        @P0 BRA rows, rows
        ISETP.NE P1, R0, R2
        @P1 EXIT
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOV   R21, R2
        MOVI  R3, 8192
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 12
        MOVI  R20, 0
single: LD.G0 R8, [R2+0]
        IADD  R20, R20, R8
        IADD  R2, R2, R3
        IADD  R4, R4, R5
        ISETP.LT P0, R4, R6
        @P0 BRA single, store

rows:   S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOV   R21, R2
        MOVI  R3, 12288
        MOVI  R4, 0
        MOVI  R5, 1
        MOVI  R6, 8
        MOVI  R20, 0
loop:   LD.G0 R8, [R2+0]
        LD.G0 R9, [R2+2048]
        LD.G0 R10, [R2+4096]
        LD.G0 R11, [R2+6144]
        LD.G0 R12, [R2+8192]
        LD.G0 R13, [R2+10240]
        IADD  R20, R20, R8
        IADD  R20, R20, R9
        IADD  R20, R20, R10
        IADD  R20, R20, R11
        IADD  R20, R20, R12
        IADD  R20, R20, R13
        IADD  R2, R2, R3
        IADD  R4, R4, R5
        ISETP.LT P0, R4, R6
        @P0 BRA loop, store

store:  ST.G1 [R21], R20
        EXIT
