; random instruction mix, seed 103
        S2R   R0, SR_TID
        MOVI  R2, 8
        SHL   R1, R0, R2
        MOVI  R2, 7
        SHL   R3, R0, R2
        LD.G0 R8, [R3+0]
        LD.G0 R9, [R3+4]
        LD.G0 R10, [R3+8]
        LD.G0 R11, [R3+12]
        LD.G0 R12, [R3+16]
        LD.G0 R13, [R3+20]
        LD.G0 R14, [R3+24]
        LD.G0 R15, [R3+28]
        LD.G0 R16, [R3+32]
        LD.G0 R17, [R3+36]
        LD.G0 R18, [R3+40]
        LD.G0 R19, [R3+44]
        LD.G0 R20, [R3+48]
        LD.G0 R21, [R3+52]
        LD.G0 R22, [R3+56]
        LD.G0 R23, [R3+60]
        LD.G0 R24, [R3+64]
        LD.G0 R25, [R3+68]
        LD.G0 R26, [R3+72]
        LD.G0 R27, [R3+76]
        LD.G0 R28, [R3+80]
        LD.G0 R29, [R3+84]
        LD.G0 R30, [R3+88]
        LD.G0 R31, [R3+92]
        LD.G0 R32, [R3+96]
        LD.G0 R33, [R3+100]
        LD.G0 R34, [R3+104]
        LD.G0 R35, [R3+108]
        LD.G0 R36, [R3+112]
        LD.G0 R37, [R3+116]
        LD.G0 R38, [R3+120]
        LD.G0 R39, [R3+124]
        ISETP.LT P0, R8, R12
        ISETP.LT P1, R9, R13
        ISETP.LT P2, R10, R14
        ISETP.LT P3, R11, R15
        ISETP.GE P0, R32, R37
        ISUB R16, R22, R9
        @P0 BRA t1, j1
        LD.S R26, [R1+60]
        DFMA R36, R20, R26, R10
        BRA   j1, j1
t1:
        FFMA R19, R34, R34, R22
        SEL R23, R13, R31, P1
j1:
        @!P2 DMUL R30, R14, R12
        IMIN R14, R32, R26
        @P3 BRA t2, j2
        I2F R9, R38
        BRA   j2, j2
t2:
        HMUL2 R36, R24, R12
        IMAX.U R10, R28, R26
        MOVI R23, 0x90bd87b5
        SHL R22, R32, R17
j2:
        @!P0 HMUL2 R22, R14, R37
        SRA R10, R39, R30
        FSETP.LE P1, R34, R35
        SEL R28, R34, R24, P2
        FFMA R34, R17, R16, R37
        I2F.U R8, R15
        @!P1 HFMA2 R32, R15, R24, R8
        I2F.U R15, R11
        @!P0 ISETP.GT P2, R35, R13
        FFMA R27, R20, R34, R37
        ST.S [R1+12], R26
        HMUL2 R11, R25, R39
        @P1 BRA t3, j3
        ISUB R28, R37, R25
        SRA R28, R25, R14
        BRA   j3, j3
t3:
        FFMA R26, R30, R32, R29
j3:
        FMIN R18, R38, R29
        SEL R25, R10, R17, P3
        LD.S R35, [R1+44]
        ISETP.GE P0, R37, R20
        @!P2 FSETP.LT P1, R20, R37
        SHR R21, R37, R28
        SHL R29, R19, R36
        MOVI R27, 0x9a69fc18
        F2I R25, R22
        HFMA2 R38, R28, R13, R21
        @P0 BRA t4, j4
        HMUL2 R36, R8, R16
        IMAX R32, R20, R23
        BRA   j4, j4
t4:
        FMUL R33, R17, R29
j4:
        HADD2 R38, R16, R9
        @!P0 HMUL2 R31, R16, R39
        IMAX R8, R27, R17
        @P1 ST.S [R1+0], R39
        HADD2 R34, R32, R27
        @P2 BRA t5, j5
        MOVI R15, 0xbb4f56ab
        F2I R37, R35
        MOVI R33, 0xae486676
        BRA   j5, j5
t5:
        AND R39, R19, R19
        IMAX R33, R16, R22
        FMAX R10, R37, R11
j5:
        IMIN R39, R28, R9
        DADD R28, R8, R36
        FMUL R15, R14, R33
        HADD2 R30, R14, R32
        HMUL2 R30, R19, R19
        LD.S R10, [R1+56]
        IMAD R12, R9, R11, R35
        F2I R24, R15
        IMAD R16, R8, R21, R29
        @P0 MOVI R13, 0x467e04a5
        @P2 ISETP.LE.U P2, R37, R34
        @P3 BRA t6, j6
        HFMA2 R17, R36, R31, R12
        ISETP.NE P3, R39, R22
        LD.S R31, [R1+36]
        I2F.U R33, R27
        BRA   j6, j6
t6:
        ST.S [R1+20], R17
        MOVI R38, 0xcc41f94c
        OR R33, R14, R21
        XOR R31, R34, R28
j6:
        IMAX.U R29, R16, R38
        SRA R18, R25, R34
        IMAX.U R33, R21, R14
        SHL R14, R26, R12
        LD.S R19, [R1+56]
        FMAX R11, R23, R25
        SRA R25, R23, R14
        HADD2 R11, R9, R13
        @!P2 FFMA R21, R35, R37, R21
        F2I R32, R24
        ISETP.LT.U P3, R18, R25
        @!P0 IMIN.U R34, R29, R13
        DMUL R18, R26, R14
        FMAX R16, R11, R9
        FFMA R8, R10, R22, R23
        DFMA R36, R20, R20, R22
        ISETP.GE.U P2, R24, R22
        @P0 BRA t7, j7
        SRA R8, R17, R13
        IMAD R8, R22, R19, R18
        ST.S [R1+12], R39
        BRA   j7, j7
t7:
        FSETP.GE P0, R25, R13
        ISUB R24, R39, R9
        IMAX.U R29, R33, R12
        FADD R26, R16, R26
j7:
        @!P1 I2F.U R17, R31
        OR R25, R21, R21
        SHR R34, R30, R23
        FFMA R25, R29, R15, R39
        @P3 SEL R15, R38, R16, P1
        @P0 SEL R17, R10, R12, P2
        @!P0 HFMA2 R29, R24, R25, R22
        @P0 IMUL R39, R10, R16
        @!P0 ISETP.LT P3, R28, R37
        @!P2 IMUL R28, R8, R17
        IADD R26, R16, R28
        FADD R33, R36, R11
        LD.S R25, [R1+56]
        @P1 MOV R16, R30
        HADD2 R16, R23, R12
        @!P0 ISETP.GE P3, R33, R31
        @P0 ISETP.GE.U P0, R28, R38
        @P2 DMUL R18, R12, R16
        FMUL R38, R31, R15
        ISUB R25, R35, R39
        ISETP.EQ P1, R27, R31
        @P1 DADD R24, R24, R16
        FSETP.EQ P2, R8, R25
        IMUL R16, R32, R12
        FMUL R29, R34, R34
        LD.S R39, [R1+0]
        I2F R22, R14
        AND R32, R27, R27
        @P2 BRA t8, j8
        IMUL R9, R38, R26
        SRA R14, R30, R37
        ST.S [R1+32], R16
        BRA   j8, j8
t8:
        FMUL R33, R34, R30
        I2F.U R26, R27
        F2I R21, R32
j8:
        IMAX.U R39, R39, R17
        MOVI R25, 0x24d3de45
        @P0 FMUL R16, R21, R39
        @!P3 F2I R21, R25
        FMUL R34, R37, R29
        MOVI R20, 0x2698d720
        ST.S [R1+0], R35
        SHR R21, R19, R31
        @!P2 HFMA2 R25, R34, R17, R34
        HADD2 R22, R26, R23
        @!P0 HFMA2 R12, R11, R26, R12
        @!P0 IMAD R27, R26, R32, R17
        AND R9, R26, R35
        @P3 IMIN R24, R33, R35
        HFMA2 R38, R30, R11, R14
        FSETP.GE P1, R22, R38
        @!P2 OR R22, R20, R21
        F2I.U R27, R23
        I2F.U R28, R31
        FMUL R17, R32, R35
        I2F.U R30, R24
        SEL R11, R21, R31, P0
        I2F.U R39, R25
        @P0 IMAD R32, R29, R26, R16
        SEL R10, R15, R27, P2
        ISETP.LT P0, R33, R24
        @!P3 I2F R10, R16
        @P1 LD.S R13, [R1+32]
        @!P3 OR R22, R11, R23
        DMUL R12, R38, R26
        @P1 I2F.U R15, R12
        IMAD R9, R13, R37, R8
        HADD2 R8, R26, R39
        MOVI R22, 0xf311b6ce
        MOVI R9, 0x822d206e
        @P1 LD.S R15, [R1+8]
        SEL R21, R20, R33, P0
        SEL R19, R23, R30, P0
        SEL R19, R34, R18, P1
        ISETP.LT.U P0, R35, R23
        SHR R32, R25, R25
        HADD2 R35, R29, R21
        SEL R10, R33, R8, P0
        IMUL R30, R8, R22
        @P1 DADD R12, R28, R22
        SHL R37, R37, R15
        @!P0 SHL R18, R24, R29
        @!P1 MOVI R27, 0x3da28a0d
        ISUB R18, R13, R8
        I2F R39, R20
        FMIN R25, R38, R14
        LD.S R13, [R1+52]
        FMIN R31, R39, R17
        SRA R22, R35, R15
        SEL R22, R8, R31, P2
        FMUL R12, R38, R16
        SEL R35, R11, R10, P1
        @P3 FMUL R33, R20, R12
        LD.S R31, [R1+12]
        @!P1 HFMA2 R34, R22, R19, R38
        IMUL R26, R11, R14
        FADD R21, R18, R34
        HADD2 R8, R20, R23
        HFMA2 R18, R39, R17, R34
        SEL R27, R14, R29, P2
        IMAD R13, R24, R37, R36
        IMAX R8, R32, R34
        @P1 BRA t9, j9
        IMUL R16, R16, R34
        SEL R25, R36, R24, P3
        OR R11, R28, R36
        BRA   j9, j9
t9:
        ISETP.NE.U P2, R26, R31
        ISUB R18, R39, R27
j9:
        FMAX R30, R20, R36
        FMAX R28, R23, R24
        @P0 IMAX R13, R12, R25
        @P1 IMIN.U R39, R12, R32
        SEL R29, R28, R23, P0
        IMIN R20, R26, R8
        @P3 HFMA2 R32, R20, R10, R34
        XOR R10, R17, R18
        OR R39, R29, R38
        LD.S R30, [R1+52]
        IMIN R38, R26, R14
        XOR R9, R20, R9
        AND R26, R26, R10
        FFMA R30, R14, R14, R33
        IMIN R10, R37, R12
        @!P2 FFMA R15, R15, R29, R9
        FFMA R9, R28, R33, R14
        @P0 MOVI R17, 0xdf79f772
        HFMA2 R24, R35, R23, R34
        @!P2 HFMA2 R16, R24, R9, R23
        SRA R16, R14, R26
        @P3 BRA t10, j10
        HADD2 R8, R32, R34
        DFMA R18, R30, R16, R34
        SRA R21, R14, R26
        BRA   j10, j10
t10:
        SRA R18, R36, R28
        ISETP.GE.U P2, R24, R15
        SHL R34, R8, R34
j10:
        MOVI R22, 0xdcaaa42e
        IMAX R17, R20, R11
        F2I R21, R12
        @P3 IMUL R35, R27, R9
        MOVI R35, 0x5c91e8f7
        @!P0 FMAX R13, R31, R32
        OR R36, R34, R35
        FSETP.NE P2, R17, R14
        FSETP.LE P3, R37, R31
        FMAX R23, R22, R33
        @!P1 FFMA R26, R27, R31, R16
        SHR R29, R13, R8
        ST.S [R1+28], R24
        MOVI R20, 0x20fe41b7
        DMUL R20, R32, R8
        LD.S R14, [R1+44]
        HMUL2 R26, R35, R17
        IMAX.U R34, R24, R15
        SHL R23, R35, R37
        @P3 IADD R24, R10, R10
        SEL R22, R17, R27, P1
        @P1 OR R31, R18, R32
        MOVI R24, 0xacd02c5a
        HMUL2 R17, R25, R35
        @!P3 I2F.U R19, R29
        FSETP.LE P1, R15, R22
        ISETP.NE P2, R32, R21
        SRA R32, R29, R14
        IMAX R12, R22, R18
        @P3 IADD R14, R17, R16
        SEL R15, R25, R23, P1
        ISUB R11, R19, R35
        ST.S [R1+60], R15
        DFMA R26, R38, R26, R20
        FMUL R25, R19, R27
        @!P2 OR R17, R8, R29
        IMIN.U R14, R26, R32
        @!P3 MOV R18, R22
        @!P0 IMAD R21, R28, R8, R20
        HFMA2 R35, R25, R19, R14
        @!P1 SHL R24, R15, R30
        LD.S R39, [R1+12]
        HADD2 R14, R36, R23
        MOVI R25, 0x99316739
        SEL R25, R15, R8, P1
        HMUL2 R21, R11, R18
        FMAX R29, R30, R20
        @P1 IMAX R8, R35, R15
        @P2 MOVI R27, 0xc599e0ba
        OR R13, R28, R16
        FSETP.EQ P1, R34, R17
        MOVI R38, 0xe80d1c20
        ST.G1 [R3+0], R8
        ST.G1 [R3+4], R9
        ST.G1 [R3+8], R10
        ST.G1 [R3+12], R11
        ST.G1 [R3+16], R12
        ST.G1 [R3+20], R13
        ST.G1 [R3+24], R14
        ST.G1 [R3+28], R15
        ST.G1 [R3+32], R16
        ST.G1 [R3+36], R17
        ST.G1 [R3+40], R18
        ST.G1 [R3+44], R19
        ST.G1 [R3+48], R20
        ST.G1 [R3+52], R21
        ST.G1 [R3+56], R22
        ST.G1 [R3+60], R23
        ST.G1 [R3+64], R24
        ST.G1 [R3+68], R25
        ST.G1 [R3+72], R26
        ST.G1 [R3+76], R27
        ST.G1 [R3+80], R28
        ST.G1 [R3+84], R29
        ST.G1 [R3+88], R30
        ST.G1 [R3+92], R31
        ST.G1 [R3+96], R32
        ST.G1 [R3+100], R33
        ST.G1 [R3+104], R34
        ST.G1 [R3+108], R35
        ST.G1 [R3+112], R36
        ST.G1 [R3+116], R37
        ST.G1 [R3+120], R38
        ST.G1 [R3+124], R39
        EXIT
