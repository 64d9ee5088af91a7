; random instruction mix, seed 100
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
        ISETP.LE.U P3, R15, R15
        IMIN.U R21, R29, R22
        IMUL R17, R20, R30
        SEL R33, R37, R25, P3
        IADD R33, R17, R18
        DADD R36, R32, R16
        SHL R26, R29, R29
        LD.S R14, [R1+48]
        IMAX R35, R39, R24
        MOVI R18, 0x0df9564b
        IADD R22, R27, R21
        FFMA R37, R8, R15, R38
        FSETP.LE P0, R33, R17
        HADD2 R10, R36, R18
        @P3 BRA t1, j1
        ISUB R15, R24, R12
        I2F R10, R35
        BRA   j1, j1
t1:
        ST.S [R1+28], R10
j1:
        FMUL R24, R34, R17
        IMIN R25, R33, R24
        @!P0 FMIN R8, R25, R27
        @P0 BRA t2, j2
        F2I.U R17, R18
        BRA   j2, j2
t2:
        IADD R13, R22, R27
        MOV R13, R30
        FMAX R10, R19, R13
j2:
        @P2 IMAD R32, R32, R36, R20
        @P2 OR R16, R35, R15
        @!P1 IMAX.U R37, R35, R30
        @!P3 HADD2 R17, R38, R14
        I2F.U R17, R16
        SRA R32, R14, R39
        @P3 DMUL R22, R30, R22
        @P0 BRA t3, j3
        HFMA2 R14, R19, R10, R22
        BRA   j3, j3
t3:
        HFMA2 R13, R16, R38, R11
        ISETP.LT P3, R11, R24
j3:
        SRA R28, R15, R27
        MOVI R36, 0xef1662d7
        IMIN R17, R20, R35
        SHR R17, R15, R36
        XOR R18, R38, R10
        FADD R39, R11, R35
        @!P1 SHL R26, R33, R33
        @!P1 AND R13, R30, R15
        HMUL2 R23, R33, R9
        IMIN R11, R12, R30
        @P2 BRA t4, j4
        ST.S [R1+40], R10
        FFMA R30, R29, R12, R26
        BRA   j4, j4
t4:
        HFMA2 R26, R33, R31, R28
        IMUL R19, R29, R39
        ISETP.LE.U P0, R21, R19
        ISUB R9, R25, R38
j4:
        FMUL R33, R35, R10
        @P2 BRA t5, j5
        ISETP.GE P3, R27, R19
        IMAX.U R39, R21, R13
        HMUL2 R17, R33, R10
        BRA   j5, j5
t5:
        HFMA2 R14, R25, R35, R38
j5:
        IMIN R35, R23, R13
        AND R8, R36, R26
        HMUL2 R16, R38, R17
        FADD R33, R15, R23
        ISETP.LE.U P2, R26, R32
        FSETP.GT P1, R10, R11
        @P3 BRA t6, j6
        XOR R10, R31, R38
        BRA   j6, j6
t6:
        FADD R15, R12, R22
        F2I.U R27, R18
        DMUL R30, R30, R30
        FADD R35, R22, R32
j6:
        LD.S R30, [R1+60]
        @!P3 DFMA R18, R24, R10, R10
        SEL R36, R30, R9, P2
        IMIN.U R29, R23, R26
        IMIN.U R28, R28, R24
        ST.S [R1+28], R29
        SRA R19, R23, R22
        SEL R39, R27, R25, P2
        @P3 BRA t7, j7
        ISUB R29, R39, R36
        HADD2 R26, R10, R17
        IMAX R37, R13, R28
        BRA   j7, j7
t7:
        FFMA R26, R34, R9, R33
        ISETP.GT.U P2, R35, R15
        HFMA2 R16, R15, R13, R37
        IMUL R11, R38, R37
j7:
        @P0 BRA t8, j8
        SRA R9, R37, R19
        FSETP.EQ P2, R24, R39
        IMAX R37, R38, R24
        BRA   j8, j8
t8:
        IMAD R13, R30, R35, R14
j8:
        HFMA2 R8, R14, R25, R19
        AND R18, R21, R27
        @P2 SEL R14, R26, R20, P0
        FMIN R11, R30, R33
        @P2 BRA t9, j9
        IMUL R14, R9, R31
        IMAD R27, R39, R20, R11
        HMUL2 R21, R36, R14
        IMIN.U R10, R39, R18
        BRA   j9, j9
t9:
        ISETP.GE P0, R37, R32
        IADD R29, R25, R18
j9:
        I2F R24, R39
        ISUB R21, R12, R9
        @P3 MOV R24, R30
        SRA R19, R38, R8
        I2F R9, R32
        @P1 HFMA2 R36, R23, R8, R14
        SEL R8, R35, R19, P2
        @P2 FADD R19, R26, R30
        DMUL R32, R30, R16
        SRA R35, R39, R14
        @P1 BRA t10, j10
        AND R33, R14, R9
        AND R18, R12, R31
        FMUL R23, R29, R18
        IMAD R28, R27, R18, R28
        BRA   j10, j10
t10:
        MOVI R10, 0x3c98b5f2
        IMIN R33, R38, R26
j10:
        @!P3 OR R12, R30, R21
        LD.S R24, [R1+16]
        I2F.U R13, R16
        @P2 BRA t11, j11
        IMAX.U R12, R22, R34
        BRA   j11, j11
t11:
        DMUL R28, R22, R24
        FFMA R17, R13, R23, R14
        HMUL2 R17, R15, R16
        IMAD R26, R15, R25, R26
j11:
        IMAD R33, R37, R39, R14
        @P0 BRA t12, j12
        ISUB R20, R21, R27
        OR R18, R10, R13
        BRA   j12, j12
t12:
        F2I R9, R30
        SRA R15, R11, R25
        OR R38, R23, R27
j12:
        @P0 XOR R20, R14, R22
        @P0 BRA t13, j13
        IMAD R27, R17, R13, R14
        FFMA R33, R28, R22, R22
        BRA   j13, j13
t13:
        FFMA R21, R38, R11, R16
j13:
        HMUL2 R35, R28, R22
        @P1 BRA t14, j14
        SHL R11, R26, R21
        OR R8, R33, R38
        SHR R24, R29, R10
        BRA   j14, j14
t14:
        IMAD R10, R14, R35, R25
        F2I R19, R12
j14:
        FMIN R25, R31, R10
        HADD2 R37, R8, R19
        IMIN R15, R17, R32
        IMAD R10, R16, R27, R15
        @!P0 LD.S R15, [R1+32]
        FSETP.EQ P0, R24, R25
        ST.S [R1+32], R23
        @P0 BRA t15, j15
        ISETP.LE.U P2, R27, R10
        ISETP.NE.U P0, R30, R26
        BRA   j15, j15
t15:
        ST.S [R1+48], R21
        HFMA2 R11, R11, R20, R27
        I2F.U R38, R26
j15:
        FMUL R39, R19, R19
        MOV R11, R25
        @P0 ISETP.LE P0, R23, R11
        FFMA R12, R13, R22, R38
        IMAX R28, R23, R25
        IMAX.U R30, R36, R11
        SEL R30, R29, R19, P3
        LD.S R27, [R1+24]
        MOV R17, R27
        ISETP.EQ.U P3, R32, R17
        @P0 IMAX R21, R35, R36
        @!P2 FMIN R10, R29, R20
        DADD R26, R34, R16
        SEL R34, R22, R10, P2
        @!P0 AND R19, R26, R21
        IMAD R11, R15, R22, R21
        @P1 BRA t16, j16
        DMUL R32, R24, R14
        FMIN R10, R14, R27
        XOR R14, R17, R27
        BRA   j16, j16
t16:
        SRA R35, R14, R18
        SEL R19, R16, R25, P1
        LD.S R39, [R1+0]
j16:
        DADD R26, R36, R32
        IADD R19, R34, R34
        @P1 BRA t17, j17
        SEL R33, R9, R10, P1
        FSETP.LT P0, R14, R16
        FADD R38, R16, R27
        IMAX R26, R10, R16
        BRA   j17, j17
t17:
        HMUL2 R22, R36, R36
        SRA R31, R15, R35
j17:
        DMUL R30, R8, R38
        @P2 DADD R8, R24, R20
        IMIN.U R23, R35, R30
        XOR R37, R33, R14
        HADD2 R31, R29, R27
        FFMA R27, R20, R33, R20
        SHL R33, R20, R10
        XOR R12, R16, R19
        FSETP.EQ P3, R23, R14
        @P3 BRA t18, j18
        FADD R33, R14, R28
        F2I R29, R38
        HFMA2 R10, R29, R25, R8
        MOVI R29, 0x0426ae08
        BRA   j18, j18
t18:
        ISETP.GT.U P2, R12, R18
        IMIN R35, R38, R30
        ST.S [R1+12], R33
j18:
        HMUL2 R17, R15, R22
        FFMA R9, R35, R24, R36
        FSETP.NE P0, R10, R29
        FMUL R9, R18, R33
        IADD R30, R28, R14
        HMUL2 R19, R15, R11
        @P1 AND R23, R11, R18
        IMAX R28, R28, R22
        MOVI R32, 0x4dde43ec
        FSETP.LT P0, R26, R26
        F2I.U R13, R39
        HADD2 R32, R34, R13
        IADD R13, R29, R23
        FMIN R37, R11, R12
        AND R32, R28, R11
        IMUL R13, R29, R13
        @!P3 OR R19, R14, R16
        @!P0 SHR R30, R37, R10
        HFMA2 R11, R39, R16, R27
        HADD2 R18, R27, R10
        HFMA2 R23, R18, R10, R8
        I2F R13, R22
        @P2 I2F.U R15, R21
        @P0 FMIN R21, R14, R39
        HADD2 R20, R12, R20
        @!P0 I2F.U R36, R26
        SEL R15, R8, R33, P2
        SEL R27, R18, R37, P3
        @P0 SEL R13, R38, R11, P0
        @P3 FADD R27, R10, R29
        F2I R10, R34
        IMAD R37, R10, R34, R39
        ISUB R15, R23, R9
        IMAD R17, R38, R22, R17
        @P2 IMAD R34, R9, R37, R23
        FFMA R15, R13, R27, R30
        AND R16, R37, R37
        @P1 BRA t19, j19
        HMUL2 R38, R31, R25
        LD.S R29, [R1+32]
        IADD R31, R25, R16
        LD.S R37, [R1+28]
        BRA   j19, j19
t19:
        SEL R26, R24, R37, P1
j19:
        HADD2 R38, R32, R17
        IMUL R21, R11, R16
        FFMA R32, R21, R28, R23
        IMAX R34, R28, R38
        SRA R20, R29, R10
        LD.S R20, [R1+52]
        SEL R32, R23, R25, P2
        FMAX R39, R36, R32
        MOV R25, R21
        SRA R19, R11, R39
        MOVI R33, 0xebb3a03c
        @!P1 LD.S R31, [R1+48]
        SEL R27, R26, R38, P3
        FMAX R18, R39, R20
        SEL R22, R20, R29, P2
        IMAX R25, R26, R22
        @!P2 IMAD R23, R15, R24, R18
        IMIN R22, R22, R31
        ST.S [R1+48], R17
        FMAX R19, R23, R22
        IMAX.U R26, R19, R29
        SHR R31, R36, R38
        SEL R16, R28, R24, P1
        IMIN.U R9, R17, R23
        @!P1 SHR R36, R29, R36
        SEL R10, R14, R10, P0
        HADD2 R11, R11, R10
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
