; writes every register, predicate and shared word of the CTA
        MOVI  R0, -1
        MOVI  R1, 0x5a5a0001
        MOVI  R2, 0x5a5a0002
        MOVI  R3, 0x5a5a0003
        MOVI  R4, 0x5a5a0004
        MOVI  R5, 0x5a5a0005
        MOVI  R6, 0x5a5a0006
        MOVI  R7, 0x5a5a0007
        MOVI  R8, 0x5a5a0008
        MOVI  R9, 0x5a5a0009
        MOVI  R10, 0x5a5a000a
        MOVI  R11, 0x5a5a000b
        MOVI  R12, 0x5a5a000c
        MOVI  R13, 0x5a5a000d
        MOVI  R14, 0x5a5a000e
        MOVI  R15, 0x5a5a000f
        MOVI  R16, 0x5a5a0010
        MOVI  R17, 0x5a5a0011
        MOVI  R18, 0x5a5a0012
        MOVI  R19, 0x5a5a0013
        MOVI  R20, 0x5a5a0014
        MOVI  R21, 0x5a5a0015
        MOVI  R22, 0x5a5a0016
        MOVI  R23, 0x5a5a0017
        MOVI  R24, 0x5a5a0018
        MOVI  R25, 0x5a5a0019
        MOVI  R26, 0x5a5a001a
        MOVI  R27, 0x5a5a001b
        MOVI  R28, 0x5a5a001c
        MOVI  R29, 0x5a5a001d
        MOVI  R30, 0x5a5a001e
        MOVI  R31, 0x5a5a001f
        MOVI  R32, 0x5a5a0020
        MOVI  R33, 0x5a5a0021
        MOVI  R34, 0x5a5a0022
        MOVI  R35, 0x5a5a0023
        MOVI  R36, 0x5a5a0024
        MOVI  R37, 0x5a5a0025
        MOVI  R38, 0x5a5a0026
        MOVI  R39, 0x5a5a0027
        MOVI  R40, 0x5a5a0028
        MOVI  R41, 0x5a5a0029
        MOVI  R42, 0x5a5a002a
        MOVI  R43, 0x5a5a002b
        MOVI  R44, 0x5a5a002c
        MOVI  R45, 0x5a5a002d
        MOVI  R46, 0x5a5a002e
        MOVI  R47, 0x5a5a002f
        MOVI  R48, 0x5a5a0030
        MOVI  R49, 0x5a5a0031
        MOVI  R50, 0x5a5a0032
        MOVI  R51, 0x5a5a0033
        MOVI  R52, 0x5a5a0034
        MOVI  R53, 0x5a5a0035
        MOVI  R54, 0x5a5a0036
        MOVI  R55, 0x5a5a0037
        MOVI  R56, 0x5a5a0038
        MOVI  R57, 0x5a5a0039
        MOVI  R58, 0x5a5a003a
        MOVI  R59, 0x5a5a003b
        MOVI  R60, 0x5a5a003c
        MOVI  R61, 0x5a5a003d
        MOVI  R62, 0x5a5a003e
        MOVI  R63, 0x5a5a003f
        ISETP.EQ P0, R0, R0
        ISETP.EQ P1, R0, R0
        ISETP.EQ P2, R0, R0
        ISETP.EQ P3, R0, R0
        S2R   R1, SR_TID
        MOVI  R2, 4
        SHL   R3, R1, R2
        ST.S  [R3+0], R0
        ST.S  [R3+4], R0
        ST.S  [R3+8], R0
        ST.S  [R3+12], R0
        EXIT
