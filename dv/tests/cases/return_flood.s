; four warps alone on one sub-core load a word of 32 lines four times a
; round into one register bank and write 64 ALU results a round into the
; same bank, 20 rounds. Warp k is taken to sit in warp slot k, so its
; registers are shifted by 4 - k to land in the same bank as warp 0's.
        S2R   R0, SR_WARPID
        S2R   R3, SR_LANEID
        MOVI  R1, 7
        SHL   R2, R3, R1
        MOV   R4, R0
        MOVI  R5, 12
        SHL   R5, R4, R5
        IADD  R2, R2, R5
        MOVI  R5, 1
        MOVI  R6, 0
        MOVI  R7, 20
        MOVI  R3, 1
        ISETP.EQ P1, R4, R3
        @P1 BRA slot1, slot1
        MOVI  R3, 2
        ISETP.EQ P1, R4, R3
        @P1 BRA slot2, slot2
        MOVI  R3, 3
        ISETP.EQ P1, R4, R3
        @P1 BRA slot3, slot3
        MOVI  R56, 0
round0: LD.G0 R40, [R2]
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        LD.G0 R44, [R2+4]
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        LD.G0 R48, [R2+8]
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        LD.G0 R52, [R2+12]
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        IADD  R8, R5, R5
        IADD  R12, R5, R5
        IADD  R16, R5, R5
        IADD  R20, R5, R5
        IADD  R24, R5, R5
        IADD  R28, R5, R5
        IADD  R32, R5, R5
        IADD  R36, R5, R5
        IADD  R56, R56, R40
        IADD  R56, R56, R44
        IADD  R56, R56, R48
        IADD  R56, R56, R52
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA round0, store0
store0: IADD  R4, R56, R8
        BRA   done, done
slot1:  MOVI  R59, 0
round1: LD.G0 R43, [R2]
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        LD.G0 R47, [R2+4]
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        LD.G0 R51, [R2+8]
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        LD.G0 R55, [R2+12]
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        IADD  R11, R5, R5
        IADD  R15, R5, R5
        IADD  R19, R5, R5
        IADD  R23, R5, R5
        IADD  R27, R5, R5
        IADD  R31, R5, R5
        IADD  R35, R5, R5
        IADD  R39, R5, R5
        IADD  R59, R59, R43
        IADD  R59, R59, R47
        IADD  R59, R59, R51
        IADD  R59, R59, R55
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA round1, store1
store1: IADD  R4, R59, R11
        BRA   done, done
slot2:  MOVI  R58, 0
round2: LD.G0 R42, [R2]
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        LD.G0 R46, [R2+4]
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        LD.G0 R50, [R2+8]
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        LD.G0 R54, [R2+12]
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        IADD  R10, R5, R5
        IADD  R14, R5, R5
        IADD  R18, R5, R5
        IADD  R22, R5, R5
        IADD  R26, R5, R5
        IADD  R30, R5, R5
        IADD  R34, R5, R5
        IADD  R38, R5, R5
        IADD  R58, R58, R42
        IADD  R58, R58, R46
        IADD  R58, R58, R50
        IADD  R58, R58, R54
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA round2, store2
store2: IADD  R4, R58, R10
        BRA   done, done
slot3:  MOVI  R57, 0
round3: LD.G0 R41, [R2]
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        LD.G0 R45, [R2+4]
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        LD.G0 R49, [R2+8]
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        LD.G0 R53, [R2+12]
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        IADD  R9, R5, R5
        IADD  R13, R5, R5
        IADD  R17, R5, R5
        IADD  R21, R5, R5
        IADD  R25, R5, R5
        IADD  R29, R5, R5
        IADD  R33, R5, R5
        IADD  R37, R5, R5
        IADD  R57, R57, R41
        IADD  R57, R57, R45
        IADD  R57, R57, R49
        IADD  R57, R57, R53
        IADD  R6, R6, R5
        ISETP.LT P0, R6, R7
        @P0 BRA round3, store3
store3: IADD  R4, R57, R9
        BRA   done, done
done:   S2R   R3, SR_TID
        MOVI  R1, 2
        SHL   R3, R3, R1
        ST.G1 [R3], R4
        EXIT
