; random instruction mix, seed 102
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
        IMAX R19, R32, R26
        XOR R19, R32, R36
        @P1 FFMA R22, R17, R39, R34
        ISUB R29, R32, R20
        FMAX R16, R18, R31
        I2F R16, R36
        SRA R38, R36, R21
        HFMA2 R18, R31, R11, R33
        MOVI R27, 0x128a17c3
        DFMA R24, R34, R18, R20
        @!P3 IMIN R38, R22, R8
        ISUB R17, R8, R34
        HMUL2 R23, R35, R20
        MOV R37, R20
        FMUL R22, R24, R13
        ISETP.GE P0, R24, R25
        @!P1 ISETP.GE.U P0, R18, R25
        @!P0 F2I R16, R36
        ISETP.EQ P3, R37, R23
        SHR R17, R38, R20
        FSETP.LT P3, R18, R38
        @P1 LD.S R14, [R1+8]
        F2I R12, R19
        I2F R16, R29
        OR R23, R21, R38
        IMIN.U R29, R30, R39
        HFMA2 R37, R21, R9, R36
        @P0 BRA t1, j1
        MOV R24, R26
        ISETP.NE P1, R22, R23
        F2I.U R8, R21
        BRA   j1, j1
t1:
        IMAD R11, R38, R33, R11
        FMAX R32, R22, R24
        FMIN R20, R15, R20
j1:
        DFMA R22, R18, R32, R38
        @P3 DFMA R12, R22, R28, R34
        MOV R35, R13
        @P0 DFMA R14, R26, R8, R28
        MOV R19, R20
        @!P1 IMAD R26, R10, R39, R32
        MOVI R9, 0xbdd4d116
        ST.S [R1+44], R14
        @!P1 ISETP.LE.U P2, R19, R23
        DMUL R30, R32, R36
        @P2 SEL R31, R19, R10, P0
        IMAD R23, R8, R34, R37
        IMIN R17, R39, R31
        IMAD R21, R18, R34, R20
        SRA R31, R13, R29
        @!P0 SRA R32, R27, R14
        IMAD R29, R27, R22, R37
        SHR R13, R33, R33
        I2F.U R25, R39
        MOV R32, R14
        @P3 BRA t2, j2
        SHR R34, R15, R21
        BRA   j2, j2
t2:
        FADD R15, R21, R22
        LD.S R18, [R1+20]
        FADD R38, R37, R36
j2:
        FMAX R12, R26, R38
        @!P3 AND R14, R38, R23
        IMAX.U R33, R19, R23
        @!P3 IMIN.U R16, R9, R22
        F2I.U R19, R35
        OR R26, R13, R23
        @P3 IMIN R9, R14, R33
        @!P1 IMAX R22, R11, R24
        SHL R33, R18, R22
        FSETP.EQ P2, R28, R16
        HMUL2 R24, R31, R30
        @!P3 HMUL2 R35, R9, R32
        MOVI R15, 0x3e155fdf
        @!P3 HFMA2 R22, R20, R27, R37
        HADD2 R36, R22, R31
        @P2 MOV R25, R32
        ISUB R28, R27, R26
        HADD2 R37, R37, R32
        @P0 BRA t3, j3
        ST.S [R1+48], R14
        FFMA R32, R36, R14, R30
        BRA   j3, j3
t3:
        HFMA2 R35, R22, R39, R26
j3:
        AND R38, R24, R29
        @!P1 MOVI R20, 0x5d2648ed
        FMUL R35, R16, R22
        IMIN R24, R13, R30
        SRA R32, R8, R8
        ISETP.LT P0, R31, R19
        XOR R23, R36, R25
        FADD R16, R30, R10
        MOVI R8, 0x28b58202
        @!P3 AND R8, R14, R17
        MOVI R34, 0xcb2174f7
        FADD R27, R26, R27
        HFMA2 R24, R18, R20, R17
        FMIN R22, R26, R32
        HFMA2 R38, R35, R26, R29
        IMAD R10, R38, R11, R24
        ISETP.GT.U P2, R10, R10
        DFMA R10, R32, R36, R22
        @P0 BRA t4, j4
        FMUL R14, R12, R19
        BRA   j4, j4
t4:
        FSETP.NE P0, R36, R11
        LD.S R32, [R1+32]
        ST.S [R1+48], R26
j4:
        IMAD R39, R9, R36, R16
        XOR R29, R38, R14
        FMAX R11, R19, R29
        FMIN R21, R12, R34
        FSETP.EQ P1, R11, R16
        FADD R22, R29, R25
        ISETP.LE.U P3, R25, R10
        FMAX R14, R39, R35
        IMAD R19, R28, R31, R27
        @P3 BRA t5, j5
        XOR R30, R38, R36
        MOV R35, R19
        ST.S [R1+44], R27
        BRA   j5, j5
t5:
        I2F R24, R31
j5:
        @!P0 F2I R9, R10
        @!P1 DADD R26, R36, R8
        SHL R17, R26, R10
        @P1 IADD R25, R32, R23
        HMUL2 R19, R29, R12
        LD.S R10, [R1+12]
        HMUL2 R30, R26, R9
        HMUL2 R15, R20, R23
        IMAD R20, R15, R27, R13
        SRA R34, R39, R27
        @P3 MOV R24, R28
        AND R10, R25, R36
        SEL R36, R20, R24, P0
        SEL R12, R14, R37, P1
        @!P3 HADD2 R37, R9, R11
        FADD R37, R15, R24
        @P0 BRA t6, j6
        IMIN R8, R9, R31
        FMAX R16, R14, R8
        BRA   j6, j6
t6:
        AND R33, R35, R14
        XOR R31, R14, R37
j6:
        DADD R14, R28, R32
        IADD R15, R35, R25
        F2I R34, R13
        @!P2 ST.S [R1+20], R37
        I2F.U R22, R8
        MOVI R25, 0xd97ae27b
        IMAX R19, R8, R13
        @P2 SEL R9, R23, R39, P0
        IMAD R22, R32, R21, R13
        AND R8, R16, R29
        XOR R16, R31, R29
        HFMA2 R27, R39, R9, R29
        @P2 OR R29, R22, R11
        @P1 FMAX R12, R24, R34
        FFMA R10, R34, R37, R14
        DFMA R8, R12, R32, R20
        FFMA R34, R32, R29, R14
        IMAD R18, R12, R34, R39
        IMAD R8, R24, R16, R35
        @P0 I2F.U R17, R16
        ISUB R32, R25, R18
        IMAD R26, R22, R18, R38
        IMAX.U R25, R15, R9
        IADD R11, R20, R12
        XOR R38, R16, R11
        FMUL R30, R16, R32
        FMIN R24, R31, R33
        FMIN R8, R27, R10
        LD.S R28, [R1+16]
        HMUL2 R17, R37, R24
        @P2 LD.S R22, [R1+24]
        I2F.U R14, R33
        HMUL2 R10, R29, R32
        SEL R26, R13, R11, P2
        IMAD R34, R27, R14, R18
        @!P0 FADD R31, R28, R36
        @P2 DADD R20, R30, R22
        FMIN R10, R22, R15
        @P1 BRA t7, j7
        I2F R20, R21
        SRA R24, R17, R33
        BRA   j7, j7
t7:
        FADD R19, R28, R19
        DFMA R28, R32, R8, R10
j7:
        @P0 BRA t8, j8
        HMUL2 R36, R19, R12
        BRA   j8, j8
t8:
        F2I.U R38, R24
        ISETP.LT.U P0, R21, R37
j8:
        OR R33, R19, R29
        @P1 BRA t9, j9
        HADD2 R35, R30, R35
        IMIN R16, R27, R18
        BRA   j9, j9
t9:
        IMAX.U R30, R39, R24
j9:
        AND R27, R30, R10
        @P2 FMAX R17, R11, R24
        ISETP.EQ.U P1, R27, R16
        @!P2 HFMA2 R10, R20, R30, R16
        FFMA R27, R10, R28, R30
        F2I.U R33, R21
        SRA R17, R24, R26
        @P0 BRA t10, j10
        DADD R30, R34, R30
        F2I.U R12, R9
        DFMA R36, R38, R36, R14
        BRA   j10, j10
t10:
        F2I R13, R35
        IADD R22, R35, R13
        FSETP.LE P2, R30, R8
        IMAX R22, R13, R34
j10:
        @P2 IMIN R29, R11, R25
        HMUL2 R23, R19, R10
        @P1 F2I.U R25, R29
        HMUL2 R39, R26, R36
        LD.S R26, [R1+56]
        IMAD R30, R23, R12, R20
        FMUL R33, R32, R30
        SHR R24, R17, R23
        MOVI R17, 0xbc0358b6
        SHR R11, R38, R11
        LD.S R39, [R1+44]
        DFMA R8, R18, R26, R38
        IADD R15, R14, R27
        I2F R32, R38
        SRA R14, R14, R14
        FFMA R20, R23, R9, R37
        FMUL R31, R38, R10
        IADD R23, R28, R15
        @P2 FSETP.LT P1, R23, R31
        MOVI R23, 0xa40c3bd9
        HFMA2 R14, R39, R19, R11
        SRA R11, R24, R9
        HFMA2 R17, R11, R10, R14
        HMUL2 R35, R26, R31
        OR R34, R8, R15
        @P3 BRA t11, j11
        XOR R13, R8, R11
        SEL R13, R8, R15, P1
        BRA   j11, j11
t11:
        IADD R14, R30, R9
        IMUL R39, R8, R17
        IMAD R11, R34, R9, R11
        XOR R35, R15, R15
j11:
        @P2 FFMA R24, R39, R28, R21
        @!P0 SEL R22, R21, R29, P1
        MOVI R22, 0xf27b7f2a
        IMAX.U R15, R13, R27
        FMAX R8, R22, R12
        IMAD R20, R25, R39, R18
        @P2 FADD R39, R24, R24
        FMAX R27, R22, R27
        SEL R34, R38, R27, P0
        FFMA R21, R22, R13, R20
        @P1 MOV R39, R33
        SEL R16, R18, R32, P2
        DFMA R16, R14, R36, R24
        F2I.U R20, R27
        I2F.U R22, R29
        @!P3 ISETP.LT P1, R23, R17
        @!P3 FADD R30, R21, R36
        SRA R10, R11, R23
        HFMA2 R31, R32, R25, R15
        SEL R27, R21, R17, P3
        I2F.U R33, R26
        IMIN R9, R18, R26
        XOR R18, R17, R35
        @P0 FMIN R31, R8, R20
        ST.S [R1+44], R38
        IMUL R12, R19, R25
        @P3 BRA t12, j12
        SHR R33, R38, R10
        SEL R22, R30, R39, P3
        IMUL R24, R19, R20
        ST.S [R1+48], R27
        BRA   j12, j12
t12:
        FADD R10, R18, R9
        I2F R12, R12
        F2I.U R19, R24
        ISETP.GT P0, R32, R29
j12:
        FFMA R23, R13, R38, R22
        SEL R10, R31, R24, P0
        HFMA2 R29, R26, R28, R30
        SRA R38, R21, R32
        IMAD R29, R21, R14, R34
        @P1 OR R8, R36, R34
        HFMA2 R37, R37, R18, R12
        FMIN R29, R29, R25
        HADD2 R25, R14, R37
        @!P3 IADD R17, R24, R18
        SEL R39, R24, R32, P3
        FADD R25, R9, R27
        @!P2 SHL R12, R26, R17
        IMAX.U R25, R8, R38
        LD.S R16, [R1+0]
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
