; random instruction mix, seed 403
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
        SEL R25, R38, R17, P3
        HMUL2 R15, R24, R17
        @!P3 FMAX R35, R22, R8
        @P2 SRA R31, R15, R29
        HADD2 R35, R38, R19
        ISETP.EQ.U P0, R23, R13
        HFMA2 R39, R32, R28, R37
        @P1 FMIN R16, R38, R16
        SHL R30, R19, R31
        @P0 F2I.U R20, R24
        FMAX R23, R16, R19
        IMAD R36, R22, R21, R10
        @P2 BRA t1, j1
        I2F R21, R14
        BRA   j1, j1
t1:
        MOV R30, R20
        HMUL2 R32, R20, R32
        IADD R31, R22, R38
        HFMA2 R27, R12, R38, R33
j1:
        @!P3 LD.S R19, [R1+52]
        FFMA R15, R27, R23, R32
        @P1 HFMA2 R22, R12, R22, R8
        @P1 SEL R19, R27, R16, P2
        I2F R37, R31
        @!P2 HFMA2 R11, R36, R39, R16
        LD.S R33, [R1+32]
        I2F R21, R39
        IMIN.U R19, R10, R12
        IMAX.U R38, R14, R22
        @P2 FSETP.EQ P3, R38, R36
        HFMA2 R36, R38, R19, R35
        AND R35, R34, R13
        @!P0 ISETP.GE.U P0, R37, R9
        FSETP.EQ P3, R12, R11
        MOVI R8, 0xedc67b0b
        MOVI R10, 0xcb652d82
        @P0 HFMA2 R27, R27, R29, R13
        @!P1 F2I R13, R37
        LD.S R22, [R1+32]
        SEL R16, R31, R21, P2
        @P0 BRA t2, j2
        FMAX R20, R31, R13
        IMUL R29, R31, R33
        SHL R22, R37, R17
        AND R23, R26, R39
        BRA   j2, j2
t2:
        SEL R12, R12, R23, P1
j2:
        FMAX R11, R34, R34
        @P2 BRA t3, j3
        MOVI R31, 0x8d9a9521
        HMUL2 R36, R19, R14
        BRA   j3, j3
t3:
        FFMA R17, R22, R11, R36
j3:
        FFMA R32, R13, R10, R16
        FMUL R32, R9, R20
        HADD2 R14, R26, R21
        OR R11, R8, R32
        IMAX R28, R16, R8
        MOV R18, R36
        XOR R12, R26, R20
        ISETP.EQ P0, R27, R39
        @P2 ST.S [R1+16], R33
        @!P0 I2F.U R20, R13
        ST.S [R1+0], R30
        IMAX.U R30, R35, R31
        SEL R20, R32, R26, P3
        IMIN.U R12, R12, R15
        LD.S R20, [R1+52]
        @P0 DMUL R38, R24, R28
        @P3 HFMA2 R21, R8, R32, R8
        @P1 BRA t4, j4
        I2F.U R30, R16
        MOV R38, R37
        BRA   j4, j4
t4:
        SEL R22, R10, R16, P3
        IMIN.U R33, R20, R19
j4:
        FMAX R38, R24, R23
        HFMA2 R10, R8, R10, R14
        FFMA R24, R29, R37, R12
        IMUL R35, R36, R30
        SHL R37, R8, R33
        @P2 FADD R33, R36, R26
        FADD R21, R32, R12
        @P3 BRA t5, j5
        AND R8, R27, R18
        BRA   j5, j5
t5:
        HADD2 R26, R20, R23
        HFMA2 R10, R22, R26, R22
        FMIN R15, R9, R16
        MOV R28, R28
j5:
        I2F.U R27, R21
        IMAD R12, R24, R29, R15
        ST.S [R1+16], R38
        @P1 XOR R36, R18, R25
        I2F.U R18, R13
        @P2 I2F R27, R14
        @P1 IMIN.U R26, R26, R21
        @!P2 HADD2 R32, R29, R23
        @P3 DADD R38, R22, R26
        @P0 BRA t6, j6
        HMUL2 R35, R10, R21
        FFMA R28, R13, R24, R16
        LD.S R20, [R1+36]
        BRA   j6, j6
t6:
        FFMA R21, R11, R29, R37
        ISUB R19, R33, R21
        I2F.U R19, R12
        FSETP.GT P3, R14, R14
j6:
        FMIN R8, R32, R13
        IMIN.U R21, R20, R25
        @!P0 SHR R34, R18, R8
        ISETP.EQ.U P1, R36, R33
        DADD R22, R28, R12
        SEL R25, R31, R19, P2
        HADD2 R30, R21, R13
        @P0 BRA t7, j7
        IMAX R22, R33, R32
        SEL R12, R29, R30, P3
        XOR R39, R36, R22
        BRA   j7, j7
t7:
        FMAX R19, R36, R12
        SHR R27, R11, R34
        IMAD R8, R31, R24, R32
j7:
        FMIN R36, R24, R13
        F2I.U R22, R18
        IMAD R19, R13, R33, R13
        IMAX.U R31, R37, R12
        ISETP.GT.U P3, R38, R19
        @P3 ISUB R23, R17, R21
        LD.S R34, [R1+24]
        @!P1 ST.S [R1+40], R15
        @P1 BRA t8, j8
        IMUL R32, R36, R26
        SHL R34, R22, R27
        ISETP.LE P0, R10, R31
        DFMA R38, R16, R30, R8
        BRA   j8, j8
t8:
        F2I.U R37, R12
        IMAD R22, R22, R15, R11
        IMAX.U R39, R18, R29
j8:
        IMAD R22, R16, R19, R11
        IADD R26, R26, R8
        @P3 SEL R38, R28, R37, P0
        SRA R13, R26, R27
        FSETP.LT P2, R29, R20
        AND R12, R16, R31
        IMIN R15, R28, R14
        ISETP.LE P3, R39, R22
        DMUL R16, R10, R38
        @P1 BRA t9, j9
        FADD R32, R11, R15
        BRA   j9, j9
t9:
        HFMA2 R30, R24, R25, R35
        IMIN R30, R33, R31
        F2I.U R12, R23
        F2I.U R19, R22
j9:
        SHR R26, R39, R21
        ISETP.GE.U P3, R35, R16
        @P1 MOVI R13, 0x2c59c9bd
        ISETP.NE.U P2, R10, R20
        HFMA2 R24, R34, R10, R37
        @P2 BRA t10, j10
        FADD R39, R20, R28
        FADD R35, R18, R29
        BRA   j10, j10
t10:
        ST.S [R1+24], R10
        FMUL R26, R22, R37
        ISETP.GE P2, R29, R33
j10:
        ISETP.LE.U P3, R35, R15
        HMUL2 R19, R35, R9
        IMAD R29, R10, R30, R38
        OR R14, R21, R19
        LD.S R35, [R1+12]
        @!P0 IMIN.U R19, R38, R14
        HMUL2 R15, R36, R39
        IMAD R31, R13, R19, R8
        IMAX.U R33, R15, R9
        DFMA R20, R20, R24, R12
        @!P1 IMAX.U R23, R39, R10
        IMIN.U R16, R35, R28
        SEL R21, R11, R17, P0
        ISUB R25, R14, R23
        @!P3 IMUL R29, R39, R27
        @!P1 IADD R34, R20, R28
        FMIN R9, R20, R8
        FADD R8, R20, R23
        @P2 I2F R11, R27
        IADD R29, R16, R20
        IMAX R29, R12, R14
        I2F R27, R34
        SHR R15, R27, R18
        SHL R18, R35, R16
        LD.S R13, [R1+0]
        LD.S R35, [R1+4]
        ISETP.GT.U P0, R33, R19
        FFMA R27, R21, R21, R23
        MOVI R29, 0xe3d196bb
        FSETP.LT P1, R30, R14
        IMAX R39, R15, R15
        I2F R13, R11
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
