; random instruction mix, seed 200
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
        @P1 BRA t1, j1
        ISETP.LT.U P1, R20, R15
        HMUL2 R32, R30, R14
        BRA   j1, j1
t1:
        IMAX.U R25, R8, R36
j1:
        @P2 MOV R16, R16
        @!P3 SEL R15, R22, R28, P0
        IMAX R10, R30, R18
        ST.S [R1+36], R21
        DFMA R30, R12, R24, R30
        SHL R27, R12, R9
        FADD R24, R31, R25
        @P3 OR R22, R10, R20
        IMIN.U R26, R33, R10
        @P2 BRA t2, j2
        AND R24, R22, R37
        HFMA2 R21, R16, R9, R14
        FADD R14, R9, R13
        IMIN.U R14, R34, R39
        BRA   j2, j2
t2:
        IMAX.U R16, R36, R8
j2:
        @P0 BRA t3, j3
        HADD2 R9, R10, R10
        LD.S R10, [R1+56]
        BRA   j3, j3
t3:
        LD.S R19, [R1+28]
        FMAX R23, R30, R34
j3:
        @!P0 IMUL R32, R32, R9
        @!P3 OR R17, R35, R15
        @P3 BRA t4, j4
        HADD2 R30, R18, R29
        FMUL R18, R32, R33
        IMIN R16, R14, R14
        SHR R25, R30, R13
        BRA   j4, j4
t4:
        DFMA R32, R18, R10, R32
        ISETP.LT.U P3, R23, R36
j4:
        @P3 SHL R31, R8, R22
        FMUL R31, R29, R25
        @P2 SEL R35, R39, R18, P2
        @P0 ISETP.GE P1, R16, R23
        @P3 ISETP.LT P0, R14, R22
        FMAX R16, R36, R9
        FSETP.LE P3, R13, R15
        OR R20, R32, R29
        @!P1 FSETP.NE P0, R33, R37
        @P1 ST.S [R1+40], R39
        FMUL R21, R27, R15
        ISETP.GT.U P1, R21, R20
        @P3 OR R38, R21, R9
        MOVI R10, 0x70c7f9b3
        AND R28, R13, R19
        @!P1 IMIN R12, R36, R8
        DFMA R24, R8, R22, R16
        MOVI R34, 0x62cf78ee
        F2I R31, R26
        DMUL R34, R34, R20
        DFMA R28, R24, R22, R32
        SHR R29, R12, R18
        FSETP.GE P1, R14, R33
        FADD R12, R34, R20
        FADD R14, R10, R15
        MOVI R25, 0x21b4ee6e
        @P3 FMUL R38, R15, R28
        SEL R12, R33, R20, P3
        HFMA2 R30, R25, R18, R38
        @!P3 IMIN.U R31, R13, R30
        IMAX R35, R25, R31
        HMUL2 R33, R37, R11
        XOR R26, R36, R24
        @P0 FFMA R25, R11, R32, R25
        SHR R27, R19, R28
        XOR R8, R17, R34
        XOR R11, R22, R31
        SHR R33, R33, R17
        AND R37, R13, R30
        @!P0 DADD R36, R26, R36
        @P3 SHL R38, R20, R14
        HMUL2 R31, R30, R33
        @P2 HADD2 R34, R27, R31
        ISETP.GE.U P3, R37, R39
        @!P1 HFMA2 R17, R19, R10, R33
        XOR R25, R28, R31
        SHL R11, R9, R20
        FMUL R11, R23, R17
        @P1 HFMA2 R14, R28, R33, R13
        IMAX.U R28, R30, R22
        @P1 ISETP.LT.U P3, R22, R31
        @!P1 IMAX.U R9, R25, R25
        FSETP.LE P1, R30, R29
        LD.S R9, [R1+0]
        @!P2 OR R39, R32, R20
        F2I R21, R8
        FSETP.LT P0, R32, R12
        @P0 IMIN.U R23, R30, R36
        SEL R36, R38, R37, P2
        SEL R14, R18, R9, P1
        FFMA R20, R20, R12, R39
        ISETP.GT.U P3, R19, R21
        ST.S [R1+40], R28
        @!P1 SEL R10, R10, R24, P3
        DADD R36, R16, R10
        DFMA R26, R16, R10, R26
        @P2 FSETP.GT P2, R31, R8
        IMAX R23, R33, R10
        HMUL2 R14, R11, R25
        IMIN R16, R10, R20
        FFMA R38, R11, R33, R23
        @!P2 ISUB R21, R12, R18
        SHR R17, R29, R9
        FSETP.GE P2, R25, R15
        @P2 BRA t5, j5
        FMAX R18, R15, R25
        ST.S [R1+8], R33
        SHL R35, R22, R17
        BRA   j5, j5
t5:
        MOVI R17, 0x819d6509
        ISETP.LE P1, R26, R8
j5:
        FMUL R35, R28, R8
        @!P0 OR R8, R34, R23
        LD.S R37, [R1+16]
        IMAX.U R10, R19, R18
        @P2 BRA t6, j6
        SRA R33, R10, R27
        MOVI R15, 0xdcda0e00
        MOVI R30, 0x46d5345e
        SEL R9, R19, R26, P2
        BRA   j6, j6
t6:
        FMIN R8, R32, R12
        HFMA2 R12, R36, R34, R11
        FFMA R33, R39, R13, R29
j6:
        ST.S [R1+48], R26
        IMAD R32, R26, R37, R12
        @P3 HADD2 R21, R27, R17
        MOVI R39, 0x6c10463b
        IMAX R23, R9, R11
        @!P0 HMUL2 R37, R14, R11
        ISUB R22, R26, R17
        FMAX R27, R23, R30
        @!P2 IMAX.U R18, R30, R13
        @!P1 AND R37, R10, R35
        DADD R28, R26, R20
        @P1 MOVI R37, 0x2ce213dc
        IADD R38, R18, R20
        MOVI R9, 0xdf901753
        IMAD R11, R9, R12, R13
        ST.S [R1+8], R17
        @P0 FADD R33, R34, R24
        AND R22, R28, R15
        IMUL R34, R17, R26
        @P0 LD.S R25, [R1+52]
        @P0 IMIN R37, R35, R16
        FMUL R31, R26, R8
        @!P3 F2I R9, R28
        FFMA R30, R8, R30, R15
        @P0 FFMA R22, R11, R13, R33
        FFMA R28, R12, R19, R25
        FMIN R17, R30, R17
        SEL R24, R21, R31, P0
        FFMA R15, R36, R25, R26
        @!P2 FADD R15, R16, R28
        FADD R12, R17, R37
        @P2 BRA t7, j7
        DADD R38, R32, R26
        FSETP.LE P1, R28, R36
        IADD R25, R11, R37
        HFMA2 R29, R28, R18, R22
        BRA   j7, j7
t7:
        SHL R35, R18, R22
        OR R23, R28, R13
        ST.S [R1+0], R29
j7:
        HFMA2 R9, R32, R10, R19
        @P2 BRA t8, j8
        MOVI R29, 0x6d32d7bc
        FADD R10, R30, R35
        BRA   j8, j8
t8:
        IMAX.U R28, R35, R14
        IMIN.U R38, R9, R21
        HFMA2 R17, R10, R17, R34
        I2F R16, R18
j8:
        HADD2 R12, R28, R8
        ISUB R10, R19, R17
        IADD R31, R25, R20
        FMIN R21, R9, R12
        @P1 BRA t9, j9
        FMUL R23, R31, R22
        MOV R11, R35
        I2F.U R13, R19
        HADD2 R20, R26, R30
        BRA   j9, j9
t9:
        SEL R35, R13, R17, P3
j9:
        I2F.U R25, R14
        FMIN R19, R9, R30
        FMUL R8, R17, R27
        SEL R14, R31, R14, P2
        @!P0 FMIN R22, R14, R22
        @P1 FMAX R39, R34, R17
        F2I.U R13, R39
        FMUL R24, R14, R39
        @!P2 OR R29, R21, R11
        @P0 LD.S R35, [R1+56]
        @P2 BRA t10, j10
        IMAD R36, R19, R12, R28
        DMUL R22, R38, R30
        IMAD R23, R15, R39, R21
        OR R9, R27, R16
        BRA   j10, j10
t10:
        SEL R14, R33, R9, P0
        SEL R23, R19, R36, P1
        FMAX R12, R34, R36
        IMAX.U R28, R11, R17
j10:
        HFMA2 R27, R37, R36, R14
        @!P3 HADD2 R39, R9, R23
        @P3 BRA t11, j11
        XOR R25, R16, R27
        IMIN.U R34, R18, R33
        IMAX R15, R18, R30
        BRA   j11, j11
t11:
        ISETP.EQ P2, R30, R17
        HFMA2 R9, R37, R22, R12
j11:
        XOR R20, R8, R8
        @!P0 FMUL R21, R16, R28
        AND R34, R20, R20
        FADD R35, R9, R25
        @P1 BRA t12, j12
        SRA R14, R32, R35
        SHR R37, R10, R9
        BRA   j12, j12
t12:
        OR R22, R18, R36
        SEL R21, R37, R18, P2
        ISETP.LT.U P3, R25, R31
j12:
        FFMA R17, R23, R14, R20
        FFMA R24, R33, R31, R12
        OR R20, R31, R38
        FADD R23, R21, R12
        @P2 MOVI R13, 0x728122c3
        @!P3 HFMA2 R25, R18, R34, R23
        @P3 SEL R35, R17, R35, P1
        @P3 BRA t13, j13
        ST.S [R1+52], R11
        ISUB R13, R8, R8
        BRA   j13, j13
t13:
        SHL R22, R39, R21
j13:
        @P2 I2F R18, R30
        @!P3 IMAD R29, R27, R23, R20
        DADD R38, R16, R28
        HMUL2 R30, R22, R11
        ISETP.LT P2, R25, R16
        @!P2 IMIN R31, R15, R18
        DADD R16, R22, R20
        HMUL2 R31, R26, R38
        IMIN R9, R19, R24
        @P0 DFMA R14, R32, R14, R8
        HFMA2 R11, R25, R25, R22
        XOR R8, R20, R9
        FSETP.NE P1, R12, R10
        FMIN R16, R8, R37
        @P0 I2F R33, R8
        ISETP.LE.U P0, R18, R18
        @!P2 SEL R25, R25, R28, P0
        OR R12, R25, R10
        IMAX R28, R16, R36
        FMAX R33, R38, R25
        IMUL R30, R35, R34
        @!P2 MOV R31, R30
        SHL R14, R34, R29
        @P3 SRA R14, R23, R18
        FFMA R17, R33, R28, R26
        MOVI R35, 0xedff4c16
        IMAX R33, R12, R20
        @P3 AND R21, R22, R36
        FMIN R26, R25, R23
        SHL R19, R22, R10
        IMAX R15, R28, R29
        ST.S [R1+44], R16
        @!P1 F2I R13, R37
        AND R15, R36, R30
        @P3 MOVI R31, 0x231ca696
        IMAX R31, R38, R15
        @P2 HADD2 R24, R36, R10
        ST.S [R1+40], R16
        @P3 ISUB R10, R8, R34
        @P2 SHR R12, R26, R13
        OR R18, R39, R26
        ISETP.GT P0, R13, R21
        @P0 FMAX R28, R26, R14
        I2F R17, R30
        XOR R38, R32, R25
        IMAD R29, R28, R31, R14
        FADD R36, R18, R22
        FMUL R22, R38, R21
        FFMA R29, R33, R38, R19
        F2I R11, R35
        @P2 BRA t14, j14
        FMUL R36, R32, R35
        BRA   j14, j14
t14:
        ISETP.LT.U P0, R10, R22
        F2I R28, R17
j14:
        IMAD R11, R20, R15, R14
        HFMA2 R29, R30, R18, R9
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
