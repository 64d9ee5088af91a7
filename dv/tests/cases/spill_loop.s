; spill_loop, written by spill_gen.py
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 1
        MOVI  R3, 0
        MOVI  R4, 0
        MOVI  R7, 0
        MOVI  R9, 0
        MOVI  R10, 0
        MOVI  R12, 0x01000193
round:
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
        MOVI  R6, 3
        AND   R8, R1, R6
        IADD  R8, R8, R2
spin:
        IMAD  R3, R3, R12, R1
        ISUB  R8, R8, R2
        ISETP.GT P2, R8, R10
        @P2 BRA spin, spun
spun:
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
        IADD  R9, R9, R2
        MOVI  R6, 3
        ISETP.LT P3, R9, R6
        @P3 BRA round, done
done:
        MOVI  R6, 4
        SHL   R11, R0, R6
        ST.G0 [R11], R3
        ST.G0 [R11+4], R4
        ST.G0 [R11+8], R7
        ST.G0 [R11+12], R9
        EXIT
