; spill_exit, written by spill_gen.py
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 1
        MOVI  R3, 0
        MOVI  R4, 0
        MOVI  R7, 0
        MOVI  R9, 0
        MOVI  R10, 0
        MOVI  R12, 0x01000193
        MOVI  R5, 0
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path0, join0
        IADD  R4, R4, R2
        MOVI  R5, 1
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path1, join1
        IADD  R4, R4, R2
        MOVI  R5, 2
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path2, join2
        IADD  R4, R4, R2
        MOVI  R5, 3
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path3, join3
        IADD  R4, R4, R2
        MOVI  R5, 4
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path4, join4
        IADD  R4, R4, R2
        MOVI  R5, 5
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path5, join5
        IADD  R4, R4, R2
        MOVI  R5, 6
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path6, join6
        IADD  R4, R4, R2
        MOVI  R5, 7
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path7, join7
        IADD  R4, R4, R2
        MOVI  R5, 8
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path8, join8
        IADD  R4, R4, R2
        MOVI  R5, 9
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path9, join9
        IADD  R4, R4, R2
        MOVI  R5, 10
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path10, join10
        IADD  R4, R4, R2
        MOVI  R5, 11
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path11, join11
        IADD  R4, R4, R2
        MOVI  R5, 12
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path12, join12
        IADD  R4, R4, R2
        MOVI  R5, 13
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path13, join13
        IADD  R4, R4, R2
        MOVI  R5, 14
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path14, join14
        IADD  R4, R4, R2
        MOVI  R5, 15
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path15, join15
        IADD  R4, R4, R2
        MOVI  R5, 16
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path16, join16
        IADD  R4, R4, R2
        MOVI  R5, 17
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path17, join17
        IADD  R4, R4, R2
        MOVI  R5, 18
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path18, join18
        IADD  R4, R4, R2
        MOVI  R5, 19
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path19, join19
        IADD  R4, R4, R2
        MOVI  R5, 20
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path20, join20
        IADD  R4, R4, R2
        AND   R6, R1, R2
        ISETP.NE P1, R6, R10
        @P1 EXIT
        MOVI  R5, 21
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path21, join21
        IADD  R4, R4, R2
        MOVI  R5, 22
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path22, join22
        IADD  R4, R4, R2
        MOVI  R5, 23
        IADD  R5, R5, R9
        ISETP.EQ P0, R1, R5
        @P0 BRA path23, join23
        IADD  R4, R4, R2
        BRA   join23, join23
path23:
        MOVI  R6, 0xd5336958
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join23:
        IADD  R7, R7, R2
        BRA   join22, join22
path22:
        MOVI  R6, 0x36fbef9f
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join22:
        IADD  R7, R7, R2
        BRA   join21, join21
path21:
        MOVI  R6, 0x98c475e6
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join21:
        IADD  R7, R7, R2
        BRA   join20, join20
path20:
        MOVI  R6, 0xfa8cfc2d
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join20:
        IADD  R7, R7, R2
        BRA   join19, join19
path19:
        MOVI  R6, 0x5c558274
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join19:
        IADD  R7, R7, R2
        BRA   join18, join18
path18:
        MOVI  R6, 0xbe1e08bb
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join18:
        IADD  R7, R7, R2
        BRA   join17, join17
path17:
        MOVI  R6, 0x1fe68f02
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join17:
        IADD  R7, R7, R2
        BRA   join16, join16
path16:
        MOVI  R6, 0x81af1549
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join16:
        IADD  R7, R7, R2
        BRA   join15, join15
path15:
        MOVI  R6, 0xe3779b90
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join15:
        IADD  R7, R7, R2
        BRA   join14, join14
path14:
        MOVI  R6, 0x454021d7
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join14:
        IADD  R7, R7, R2
        BRA   join13, join13
path13:
        MOVI  R6, 0xa708a81e
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join13:
        IADD  R7, R7, R2
        BRA   join12, join12
path12:
        MOVI  R6, 0x08d12e65
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join12:
        IADD  R7, R7, R2
        BRA   join11, join11
path11:
        MOVI  R6, 0x6a99b4ac
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join11:
        IADD  R7, R7, R2
        BRA   join10, join10
path10:
        MOVI  R6, 0xcc623af3
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join10:
        IADD  R7, R7, R2
        BRA   join9, join9
path9:
        MOVI  R6, 0x2e2ac13a
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join9:
        IADD  R7, R7, R2
        BRA   join8, join8
path8:
        MOVI  R6, 0x8ff34781
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join8:
        IADD  R7, R7, R2
        BRA   join7, join7
path7:
        MOVI  R6, 0xf1bbcdc8
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join7:
        IADD  R7, R7, R2
        BRA   join6, join6
path6:
        MOVI  R6, 0x5384540f
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join6:
        IADD  R7, R7, R2
        BRA   join5, join5
path5:
        MOVI  R6, 0xb54cda56
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join5:
        IADD  R7, R7, R2
        BRA   join4, join4
path4:
        MOVI  R6, 0x1715609d
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join4:
        IADD  R7, R7, R2
        BRA   join3, join3
path3:
        MOVI  R6, 0x78dde6e4
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join3:
        IADD  R7, R7, R2
        BRA   join2, join2
path2:
        MOVI  R6, 0xdaa66d2b
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join2:
        IADD  R7, R7, R2
        BRA   join1, join1
path1:
        MOVI  R6, 0x3c6ef372
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join1:
        IADD  R7, R7, R2
        BRA   join0, join0
path0:
        MOVI  R6, 0x9e3779b9
        XOR   R3, R3, R6
        IMAD  R3, R3, R12, R6
join0:
        IADD  R7, R7, R2
        MOVI  R6, 4
        SHL   R11, R0, R6
        ST.G0 [R11], R3
        ST.G0 [R11+4], R4
        ST.G0 [R11+8], R7
        ST.G0 [R11+12], R9
        EXIT
