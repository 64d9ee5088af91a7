; random instruction mix, seed 300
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
        SRA R35, R18, R18
        HFMA2 R23, R14, R11, R12
        HFMA2 R25, R30, R9, R12
        @!P3 FADD R19, R11, R38
        SHL R33, R23, R34
        SEL R28, R37, R35, P1
        F2I R13, R9
        IADD R24, R31, R15
        @!P0 SHL R30, R18, R31
        I2F R39, R32
        @P2 BRA t1, j1
        FFMA R33, R29, R32, R26
        F2I R21, R37
        FMIN R27, R16, R21
        BRA   j1, j1
t1:
        IADD R13, R20, R17
        IADD R39, R37, R27
j1:
        IADD R20, R19, R30
        @P2 FFMA R24, R20, R30, R23
        HADD2 R25, R24, R34
        SEL R20, R20, R13, P0
        @P1 BRA t2, j2
        FADD R29, R11, R14
        FMIN R37, R29, R15
        FSETP.LT P0, R20, R17
        BRA   j2, j2
t2:
        FADD R14, R21, R25
j2:
        @P1 I2F R39, R19
        @P2 BRA t3, j3
        IMIN.U R11, R10, R13
        BRA   j3, j3
t3:
        DADD R14, R38, R16
        IMIN R14, R24, R13
        ISETP.LT.U P3, R37, R23
        SRA R20, R28, R38
j3:
        IADD R13, R34, R39
        HADD2 R18, R33, R14
        @P3 IMAD R28, R33, R17, R20
        LD.S R25, [R1+20]
        IMAX.U R10, R9, R35
        IMAD R35, R16, R35, R29
        XOR R29, R18, R37
        I2F.U R38, R33
        HMUL2 R21, R17, R11
        SHR R34, R34, R17
        @P3 XOR R33, R18, R24
        @P3 BRA t4, j4
        ISETP.EQ.U P0, R16, R10
        BRA   j4, j4
t4:
        HADD2 R31, R39, R22
        ST.S [R1+40], R11
        XOR R29, R10, R20
        ISETP.GT.U P3, R28, R10
j4:
        FFMA R12, R19, R12, R32
        FMIN R28, R26, R15
        LD.S R19, [R1+8]
        IMIN.U R22, R24, R33
        HMUL2 R24, R8, R28
        XOR R20, R10, R14
        @P1 IMAX R14, R8, R29
        AND R11, R34, R30
        DMUL R10, R30, R32
        FMUL R34, R38, R25
        @P3 FMAX R25, R15, R21
        SRA R18, R22, R8
        @!P3 FSETP.LT P0, R28, R25
        AND R36, R18, R21
        @P3 BRA t5, j5
        SEL R25, R32, R15, P1
        SHR R24, R37, R19
        IMIN.U R38, R12, R28
        BRA   j5, j5
t5:
        IMAX R39, R20, R36
        ST.S [R1+44], R33
        IMAX R28, R33, R36
j5:
        MOVI R12, 0x67b9a0f4
        IMAD R21, R9, R14, R21
        XOR R24, R28, R37
        SEL R33, R27, R34, P1
        IMUL R37, R30, R28
        HMUL2 R30, R11, R18
        ISETP.GE.U P1, R28, R18
        @P1 MOVI R11, 0x8abd4896
        ISUB R12, R10, R12
        SHL R34, R14, R24
        FMAX R18, R20, R38
        OR R13, R37, R10
        SHR R37, R35, R24
        IMAD R15, R18, R39, R11
        @P1 IMAX.U R14, R36, R8
        FADD R31, R30, R33
        @P3 MOV R22, R37
        IMAX R30, R34, R17
        LD.S R24, [R1+0]
        FMIN R32, R26, R12
        OR R22, R11, R10
        FSETP.LT P2, R33, R24
        IMIN.U R32, R39, R30
        SEL R33, R13, R16, P0
        @!P0 IMAX.U R22, R25, R19
        @P0 HFMA2 R19, R16, R15, R27
        ISUB R19, R17, R16
        IMAX R10, R12, R19
        LD.S R18, [R1+48]
        IMAD R37, R15, R31, R37
        SHR R33, R15, R8
        ST.S [R1+36], R19
        @P3 BRA t6, j6
        IMAX.U R33, R39, R29
        BRA   j6, j6
t6:
        IMAD R22, R18, R11, R12
        MOV R22, R10
        FMUL R14, R16, R20
j6:
        SEL R20, R29, R28, P1
        ISUB R24, R28, R39
        HADD2 R35, R15, R9
        FADD R33, R26, R9
        @!P3 HFMA2 R36, R38, R20, R17
        FMUL R28, R28, R8
        @!P3 DFMA R18, R30, R32, R16
        @P2 BRA t7, j7
        IMAD R10, R25, R8, R13
        SRA R10, R27, R10
        DFMA R30, R28, R18, R16
        FMIN R25, R19, R29
        BRA   j7, j7
t7:
        FADD R38, R15, R21
        IADD R18, R19, R13
        SRA R11, R21, R26
        IMAD R36, R12, R12, R30
j7:
        SRA R31, R38, R39
        @P3 BRA t8, j8
        I2F.U R20, R18
        IMAX R11, R12, R22
        BRA   j8, j8
t8:
        DFMA R28, R38, R12, R8
        IADD R26, R19, R26
        F2I R27, R13
j8:
        MOVI R27, 0x8cd9e01b
        DMUL R30, R22, R10
        I2F.U R31, R27
        IMAX R10, R28, R33
        IMAD R14, R11, R27, R18
        LD.S R27, [R1+16]
        @P1 BRA t9, j9
        I2F.U R14, R29
        HFMA2 R27, R9, R18, R39
        MOVI R29, 0x0251073d
        BRA   j9, j9
t9:
        SEL R11, R11, R30, P3
        ISETP.NE P2, R8, R33
j9:
        LD.S R14, [R1+16]
        AND R16, R29, R9
        IMUL R8, R11, R20
        ISETP.GT.U P2, R39, R30
        XOR R37, R34, R21
        IADD R23, R10, R22
        DADD R14, R10, R8
        @P1 BRA t10, j10
        IMAX R34, R18, R32
        DFMA R32, R32, R38, R18
        SHR R29, R16, R35
        FFMA R32, R20, R27, R32
        BRA   j10, j10
t10:
        IMAX R26, R34, R11
        FMAX R12, R8, R23
j10:
        SHL R18, R26, R20
        MOVI R32, 0x675f0652
        ISETP.GE.U P0, R15, R30
        OR R32, R33, R23
        @!P2 ISETP.GT P2, R35, R36
        FADD R31, R17, R15
        @P2 FSETP.NE P3, R12, R32
        SEL R9, R33, R18, P1
        ST.S [R1+32], R33
        @!P1 ST.S [R1+40], R18
        FADD R29, R31, R32
        @P0 BRA t11, j11
        IMAD R30, R12, R28, R11
        OR R33, R27, R34
        BRA   j11, j11
t11:
        SEL R14, R23, R39, P2
        DFMA R38, R24, R32, R14
        ST.S [R1+48], R18
j11:
        FMIN R39, R25, R35
        IMAD R19, R32, R25, R16
        ISUB R25, R8, R23
        IMAX.U R28, R35, R23
        IMAX.U R22, R16, R13
        IMAX R18, R10, R35
        IMIN R39, R11, R14
        @P2 FADD R27, R15, R31
        ISETP.NE P3, R10, R20
        MOV R35, R10
        FMUL R33, R31, R28
        @!P1 DMUL R10, R12, R10
        @!P1 LD.S R11, [R1+20]
        MOV R29, R32
        FADD R30, R29, R39
        FADD R24, R27, R38
        SEL R25, R11, R12, P0
        SEL R30, R14, R36, P1
        @P0 SHR R17, R31, R8
        SHL R39, R28, R17
        MOV R32, R38
        MOVI R19, 0x1441a0fd
        FMIN R16, R27, R33
        SEL R23, R30, R31, P2
        ISUB R14, R33, R18
        HFMA2 R32, R16, R10, R20
        SRA R9, R38, R32
        DFMA R24, R24, R12, R14
        @!P3 IMIN R19, R17, R16
        F2I.U R27, R30
        DMUL R10, R28, R14
        SHL R13, R8, R37
        @P3 BRA t12, j12
        IADD R38, R23, R20
        HFMA2 R27, R9, R34, R39
        BRA   j12, j12
t12:
        IMAD R33, R30, R32, R30
j12:
        SEL R9, R32, R19, P3
        HADD2 R23, R17, R10
        HMUL2 R34, R19, R36
        @P1 FMAX R31, R11, R28
        HFMA2 R12, R39, R27, R25
        SEL R36, R26, R14, P1
        ISETP.LT.U P1, R29, R39
        @!P3 HFMA2 R22, R11, R30, R17
        ISUB R12, R38, R28
        SEL R11, R30, R9, P0
        FFMA R9, R33, R26, R39
        @!P1 IMIN.U R17, R9, R31
        SHR R10, R36, R19
        ISUB R36, R17, R12
        DADD R38, R24, R12
        @P0 BRA t13, j13
        F2I.U R34, R11
        SHL R30, R15, R37
        IMAX.U R35, R22, R11
        BRA   j13, j13
t13:
        IADD R30, R31, R38
j13:
        ISUB R39, R36, R19
        IADD R13, R20, R9
        MOV R21, R8
        FSETP.GE P1, R33, R9
        @P0 IMUL R16, R8, R8
        @P2 BRA t14, j14
        FFMA R19, R31, R25, R20
        DADD R24, R38, R8
        BRA   j14, j14
t14:
        FMIN R36, R20, R38
j14:
        DADD R22, R32, R18
        @P3 FADD R37, R14, R18
        FFMA R24, R8, R9, R19
        FADD R37, R15, R38
        FADD R24, R22, R26
        FSETP.GT P1, R32, R38
        HMUL2 R29, R34, R35
        FFMA R37, R33, R32, R13
        ISETP.LE.U P2, R23, R22
        ISETP.LT.U P2, R34, R33
        FMAX R14, R29, R28
        @P2 FADD R8, R33, R28
        @!P2 FADD R35, R25, R29
        FMUL R36, R16, R23
        FMUL R21, R24, R26
        MOV R32, R9
        @P1 IMAD R17, R38, R25, R28
        @P1 IMAD R9, R39, R13, R38
        MOVI R35, 0x28dcaf98
        IMUL R35, R8, R20
        FSETP.LE P0, R11, R9
        SEL R38, R19, R22, P1
        SEL R29, R26, R26, P1
        ISETP.LE.U P2, R28, R26
        ISETP.EQ P2, R30, R37
        ST.S [R1+20], R26
        IADD R14, R26, R9
        SHL R23, R23, R27
        F2I.U R21, R23
        HMUL2 R31, R11, R10
        FMIN R20, R16, R23
        HMUL2 R8, R10, R26
        IMAD R14, R23, R17, R14
        ST.S [R1+12], R18
        SEL R22, R10, R33, P1
        MOVI R28, 0xac302760
        OR R25, R11, R35
        ST.S [R1+32], R24
        @!P0 AND R29, R22, R16
        @P3 IMAX R36, R12, R24
        @P3 BRA t15, j15
        IMAD R18, R35, R19, R20
        BRA   j15, j15
t15:
        SHL R14, R32, R36
        ISETP.LE P3, R28, R27
        FSETP.GE P0, R32, R12
j15:
        @P2 AND R34, R10, R26
        IADD R17, R39, R24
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
