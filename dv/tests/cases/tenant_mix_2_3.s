; random instruction mix, seed 203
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
        IMAD R9, R24, R23, R9
        IMUL R15, R14, R30
        FMAX R14, R27, R12
        IMAD R9, R32, R16, R38
        I2F R26, R35
        SHL R19, R10, R16
        SHL R24, R24, R26
        IMUL R34, R10, R38
        SRA R16, R30, R31
        FFMA R32, R26, R17, R36
        @P0 F2I R37, R12
        @P0 IMAD R15, R17, R32, R12
        IMAD R24, R22, R26, R19
        IMIN.U R25, R35, R15
        ISUB R35, R31, R28
        @P2 SHL R19, R15, R27
        I2F.U R23, R8
        @!P2 FMAX R15, R14, R11
        @!P3 HMUL2 R26, R38, R35
        ISETP.NE.U P0, R11, R30
        DFMA R26, R16, R36, R30
        DADD R36, R8, R32
        FFMA R38, R11, R35, R39
        ISETP.EQ.U P2, R32, R19
        @P3 BRA t1, j1
        IMAD R25, R39, R19, R21
        IMIN R17, R10, R38
        BRA   j1, j1
t1:
        ISETP.LE.U P1, R14, R25
        FMIN R27, R12, R25
        DADD R16, R18, R20
        HMUL2 R22, R30, R11
j1:
        ST.S [R1+0], R14
        @P1 BRA t2, j2
        DFMA R8, R22, R8, R22
        HMUL2 R27, R19, R37
        SEL R34, R34, R19, P2
        BRA   j2, j2
t2:
        HFMA2 R36, R34, R29, R23
        IADD R36, R21, R22
        MOVI R12, 0x67e4a792
j2:
        XOR R13, R15, R13
        FSETP.LE P0, R28, R31
        HMUL2 R34, R13, R14
        @P3 BRA t3, j3
        XOR R22, R29, R37
        DADD R28, R18, R22
        IADD R12, R24, R11
        BRA   j3, j3
t3:
        SEL R9, R39, R19, P1
        ST.S [R1+20], R15
        I2F.U R10, R30
        MOVI R11, 0xdd93b448
j3:
        AND R13, R35, R33
        I2F R18, R35
        SEL R10, R25, R11, P2
        IMIN R14, R33, R39
        MOV R19, R27
        @!P2 FFMA R21, R25, R20, R30
        @!P3 IMAD R15, R35, R39, R25
        DMUL R12, R24, R20
        LD.S R16, [R1+48]
        @!P2 FMAX R15, R30, R28
        IMUL R22, R9, R30
        @P3 ST.S [R1+60], R27
        MOVI R14, 0x80be08f3
        @P0 BRA t4, j4
        LD.S R32, [R1+44]
        HFMA2 R10, R35, R16, R19
        HFMA2 R8, R21, R28, R39
        BRA   j4, j4
t4:
        SEL R21, R27, R16, P3
        FMAX R20, R23, R21
j4:
        DADD R36, R12, R8
        FFMA R16, R20, R13, R29
        @P0 BRA t5, j5
        DADD R16, R24, R26
        LD.S R39, [R1+40]
        BRA   j5, j5
t5:
        F2I R21, R29
        HMUL2 R28, R35, R24
j5:
        IADD R13, R15, R18
        OR R20, R8, R13
        SHL R12, R39, R19
        ISETP.LT P0, R12, R14
        IMIN R30, R13, R39
        IMIN.U R26, R14, R19
        SEL R9, R8, R9, P3
        @P3 BRA t6, j6
        IMAD R39, R8, R12, R18
        ISETP.GT.U P1, R25, R30
        BRA   j6, j6
t6:
        OR R18, R38, R20
        SEL R9, R33, R22, P0
j6:
        ISETP.EQ P0, R23, R38
        IMIN.U R27, R36, R26
        @P1 LD.S R21, [R1+36]
        FMAX R29, R19, R33
        HMUL2 R29, R17, R37
        ST.S [R1+40], R9
        @P2 ISETP.EQ P2, R24, R37
        IMIN R34, R8, R18
        IMAX R31, R14, R29
        @!P1 IMAD R13, R17, R9, R10
        FMUL R25, R28, R28
        OR R39, R8, R25
        OR R9, R9, R32
        I2F R38, R15
        I2F.U R23, R25
        IMIN.U R36, R13, R15
        ISETP.EQ P1, R16, R34
        @P1 BRA t7, j7
        XOR R30, R8, R8
        FFMA R31, R31, R30, R18
        FSETP.LE P3, R21, R37
        BRA   j7, j7
t7:
        HADD2 R23, R18, R34
j7:
        IMAD R8, R32, R15, R19
        I2F.U R38, R31
        FMUL R36, R12, R10
        @P2 FADD R32, R20, R34
        @P0 LD.S R34, [R1+8]
        SHR R23, R26, R14
        @!P2 IMUL R17, R12, R14
        I2F R39, R31
        ISETP.EQ.U P0, R36, R37
        ISETP.EQ P3, R16, R26
        HADD2 R31, R18, R12
        SEL R14, R32, R14, P2
        IMIN R38, R33, R30
        @P3 BRA t8, j8
        ISETP.LT P2, R30, R37
        FMAX R22, R33, R39
        DADD R36, R26, R12
        IMIN R22, R33, R10
        BRA   j8, j8
t8:
        DADD R10, R30, R14
        AND R23, R29, R17
j8:
        MOV R17, R16
        @!P0 ISUB R24, R8, R12
        F2I.U R32, R18
        IMUL R19, R9, R25
        @P3 FADD R38, R18, R38
        HMUL2 R32, R17, R22
        HMUL2 R35, R23, R28
        @P1 BRA t9, j9
        FMAX R14, R26, R15
        IMIN R18, R17, R19
        FFMA R35, R30, R19, R36
        IMAX R12, R36, R17
        BRA   j9, j9
t9:
        HFMA2 R31, R39, R37, R29
        FFMA R19, R31, R8, R37
        IMUL R19, R33, R19
        HFMA2 R26, R15, R27, R9
j9:
        LD.S R30, [R1+48]
        @P0 SRA R31, R20, R9
        MOV R20, R36
        AND R34, R36, R20
        @P2 BRA t10, j10
        FADD R34, R10, R15
        F2I.U R9, R28
        BRA   j10, j10
t10:
        XOR R22, R30, R38
        FFMA R26, R20, R12, R29
        IMAX.U R14, R28, R11
j10:
        HFMA2 R9, R25, R23, R23
        @P2 FMAX R13, R9, R24
        SEL R29, R18, R17, P0
        FMUL R31, R39, R37
        ISETP.NE.U P3, R32, R13
        ST.S [R1+32], R19
        SRA R29, R37, R35
        ST.S [R1+44], R32
        MOV R18, R29
        @!P1 FFMA R39, R25, R14, R23
        ISETP.LT P0, R22, R37
        IMUL R9, R12, R11
        LD.S R25, [R1+8]
        @!P2 IMAX R12, R12, R35
        @P3 BRA t11, j11
        FSETP.LT P2, R30, R34
        IMAD R31, R37, R18, R23
        BRA   j11, j11
t11:
        DMUL R20, R18, R36
        HADD2 R16, R14, R21
j11:
        ISUB R35, R16, R30
        IMAX R12, R15, R8
        SEL R19, R8, R33, P0
        FADD R11, R29, R26
        AND R36, R28, R12
        IMAD R10, R33, R33, R10
        IMAX.U R26, R39, R29
        FMAX R26, R11, R35
        @P2 FMIN R38, R17, R16
        F2I R20, R15
        @P1 BRA t12, j12
        FMAX R21, R28, R21
        BRA   j12, j12
t12:
        SHR R14, R13, R22
        DMUL R38, R12, R30
j12:
        @!P3 IMUL R17, R30, R29
        FMIN R21, R12, R32
        IMAD R27, R36, R20, R12
        LD.S R24, [R1+0]
        MOVI R21, 0x1ff31ba6
        @!P1 F2I R19, R9
        IADD R10, R34, R21
        @!P2 ISETP.GE.U P2, R30, R26
        I2F R38, R15
        SHL R31, R33, R39
        ISUB R25, R14, R28
        ST.S [R1+32], R20
        FMAX R37, R24, R23
        I2F.U R15, R9
        HADD2 R11, R22, R27
        @P3 BRA t13, j13
        IMIN.U R8, R34, R39
        IMAX.U R8, R14, R35
        I2F.U R35, R26
        FSETP.LE P2, R8, R16
        BRA   j13, j13
t13:
        I2F R25, R17
        IMAX.U R24, R33, R22
        FFMA R35, R17, R28, R37
j13:
        IMIN R24, R18, R13
        FMUL R30, R30, R36
        @P0 F2I R36, R22
        @P2 BRA t14, j14
        IMUL R32, R34, R16
        LD.S R35, [R1+36]
        FMIN R9, R23, R14
        IMIN.U R8, R28, R10
        BRA   j14, j14
t14:
        IMIN.U R37, R37, R12
        IMAD R39, R19, R18, R28
        SEL R14, R38, R9, P0
j14:
        HADD2 R16, R14, R16
        @!P2 FMIN R24, R38, R39
        FFMA R19, R29, R33, R26
        @!P1 MOV R37, R19
        ISETP.LT.U P1, R8, R28
        @P0 FMUL R29, R24, R30
        IMIN.U R23, R30, R22
        IMIN.U R31, R33, R9
        HFMA2 R27, R29, R16, R8
        MOVI R17, 0x53842e04
        IMIN.U R25, R21, R17
        OR R15, R36, R37
        ST.S [R1+40], R27
        HMUL2 R24, R15, R39
        @!P1 IMAX R17, R28, R30
        @P2 ST.S [R1+56], R20
        @!P1 IMIN R31, R16, R19
        AND R20, R9, R39
        @P2 BRA t15, j15
        FMUL R8, R32, R35
        BRA   j15, j15
t15:
        OR R25, R25, R37
        MOVI R38, 0x9f7f62f2
        LD.S R16, [R1+52]
        FFMA R17, R28, R12, R27
j15:
        @P1 BRA t16, j16
        SRA R22, R14, R11
        I2F.U R21, R34
        IMUL R21, R14, R21
        BRA   j16, j16
t16:
        AND R25, R25, R12
j16:
        OR R24, R18, R37
        DFMA R18, R14, R20, R22
        IMAX.U R31, R10, R27
        @!P3 FMAX R36, R8, R10
        MOVI R36, 0x147abdc8
        DFMA R16, R24, R34, R16
        DFMA R16, R34, R18, R30
        @!P0 IMAD R16, R26, R32, R15
        @!P1 XOR R22, R15, R11
        I2F R38, R22
        @!P2 MOVI R26, 0xf50c5446
        @!P3 FSETP.EQ P0, R12, R24
        @P0 BRA t17, j17
        SHL R23, R32, R39
        FMIN R39, R11, R34
        HFMA2 R17, R34, R18, R29
        BRA   j17, j17
t17:
        OR R19, R38, R20
        IMAX R35, R10, R24
        IMUL R31, R27, R39
j17:
        ISUB R11, R38, R23
        FADD R19, R10, R32
        IMAX.U R29, R37, R12
        FADD R8, R15, R37
        MOVI R20, 0x47818eee
        FMIN R32, R37, R14
        @P1 IMAX R29, R11, R34
        HADD2 R14, R9, R15
        DMUL R36, R28, R30
        ISETP.EQ.U P1, R12, R21
        @P1 BRA t18, j18
        IMAD R20, R21, R21, R36
        IADD R20, R38, R26
        FFMA R37, R8, R8, R10
        FADD R13, R13, R11
        BRA   j18, j18
t18:
        ISETP.GT P0, R33, R18
        SHR R17, R27, R37
j18:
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
