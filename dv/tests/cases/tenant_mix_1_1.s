; random instruction mix, seed 101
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
        @P2 HMUL2 R21, R22, R26
        FMAX R12, R24, R20
        IMAD R38, R28, R23, R33
        @!P1 IMIN R29, R25, R33
        @!P3 OR R21, R14, R30
        FMIN R17, R10, R35
        @!P2 DFMA R38, R18, R38, R26
        @P0 ST.S [R1+8], R30
        FADD R37, R16, R19
        @P3 ST.S [R1+16], R17
        XOR R30, R37, R11
        FMIN R17, R24, R37
        @P2 SHR R19, R8, R8
        HADD2 R10, R29, R23
        IMIN R28, R29, R9
        I2F R33, R11
        IMIN.U R15, R17, R29
        @P1 F2I.U R21, R16
        FMIN R24, R23, R35
        ISETP.EQ.U P3, R36, R11
        LD.S R11, [R1+56]
        @P3 BRA t1, j1
        SHL R14, R22, R20
        BRA   j1, j1
t1:
        FSETP.GE P0, R10, R25
        IMAD R13, R36, R29, R12
        IMAX R34, R14, R24
j1:
        @P1 FADD R20, R22, R14
        HADD2 R16, R38, R16
        HADD2 R13, R25, R33
        IMIN.U R11, R14, R27
        @P3 IMAX R29, R10, R23
        FMUL R34, R17, R18
        SHR R9, R20, R29
        @P0 FSETP.LT P2, R37, R24
        @P0 IADD R31, R38, R10
        FMUL R8, R32, R16
        IMAX R19, R34, R36
        ISETP.GT.U P1, R18, R39
        @P0 ISUB R8, R39, R26
        SRA R38, R23, R16
        HADD2 R38, R14, R11
        SEL R32, R18, R12, P1
        ISETP.LE.U P1, R11, R31
        SHR R18, R16, R26
        F2I R13, R20
        SEL R15, R17, R38, P3
        @!P3 FADD R18, R30, R12
        @!P2 SHR R22, R18, R34
        HADD2 R29, R30, R32
        SHR R35, R18, R17
        @!P3 SEL R19, R24, R21, P3
        ISUB R34, R33, R8
        HFMA2 R33, R11, R30, R13
        @P2 SEL R19, R11, R32, P2
        SEL R38, R17, R22, P2
        ISETP.GE.U P3, R28, R12
        ISETP.GE.U P3, R10, R12
        ST.S [R1+4], R37
        @P1 MOVI R20, 0xe7a69cba
        IMAX.U R14, R17, R30
        @!P3 I2F.U R26, R31
        HADD2 R22, R35, R11
        @P2 BRA t2, j2
        FSETP.EQ P0, R26, R33
        BRA   j2, j2
t2:
        SRA R18, R12, R27
        XOR R25, R17, R30
j2:
        AND R32, R29, R34
        @!P3 ISETP.EQ P0, R22, R39
        @P2 AND R37, R12, R18
        ST.S [R1+20], R20
        FSETP.GE P1, R30, R11
        HADD2 R10, R21, R16
        @!P3 XOR R29, R13, R14
        FFMA R18, R24, R37, R15
        SHL R22, R11, R8
        @!P0 IMIN.U R21, R23, R39
        LD.S R23, [R1+44]
        @P3 MOVI R25, 0x99bd0972
        @!P0 IMUL R33, R26, R11
        DADD R14, R38, R34
        OR R29, R17, R29
        ISETP.NE P1, R36, R35
        IMIN.U R22, R20, R10
        HFMA2 R26, R15, R37, R25
        SRA R21, R29, R9
        @!P3 FSETP.GT P3, R19, R29
        IMAX R31, R21, R35
        @P1 HMUL2 R25, R16, R33
        SEL R12, R14, R26, P1
        OR R13, R23, R9
        SEL R39, R12, R22, P3
        FMUL R25, R34, R29
        FMAX R15, R23, R31
        SEL R14, R9, R25, P3
        HADD2 R39, R19, R28
        IMAD R27, R17, R34, R38
        IMAD R10, R38, R11, R22
        MOVI R37, 0x4150080f
        HMUL2 R37, R11, R31
        ST.S [R1+52], R18
        FMAX R33, R13, R15
        @P0 BRA t3, j3
        DMUL R12, R30, R10
        XOR R10, R39, R17
        SEL R12, R34, R38, P3
        BRA   j3, j3
t3:
        FMIN R20, R11, R8
        FSETP.NE P2, R39, R24
j3:
        MOV R21, R18
        @P1 SEL R26, R34, R22, P1
        @!P1 FMIN R28, R27, R18
        SHR R39, R24, R20
        IADD R34, R12, R36
        SEL R36, R29, R33, P1
        @!P2 IMAX.U R39, R22, R12
        FMUL R18, R19, R16
        @P0 BRA t4, j4
        LD.S R35, [R1+48]
        FMAX R36, R14, R14
        FFMA R31, R10, R19, R28
        BRA   j4, j4
t4:
        FADD R14, R17, R31
        F2I R22, R19
        FADD R15, R38, R9
j4:
        SEL R14, R10, R9, P0
        MOVI R33, 0xee4d7d1e
        @P0 FMUL R34, R14, R14
        FMAX R19, R13, R23
        @P0 IMAD R35, R8, R23, R26
        LD.S R22, [R1+12]
        FMIN R24, R23, R16
        HADD2 R32, R15, R24
        ST.S [R1+8], R30
        HMUL2 R26, R30, R38
        IMAX.U R17, R23, R8
        FFMA R20, R32, R15, R28
        IMIN.U R35, R22, R28
        I2F R16, R15
        IMIN R27, R17, R37
        @P3 BRA t5, j5
        FMUL R31, R9, R19
        BRA   j5, j5
t5:
        MOVI R12, 0x043ba991
j5:
        IMIN.U R33, R20, R36
        F2I.U R29, R23
        @!P2 FFMA R34, R12, R11, R16
        FADD R37, R18, R34
        LD.S R36, [R1+32]
        @P1 ST.S [R1+12], R26
        HFMA2 R35, R30, R30, R25
        SEL R23, R31, R23, P3
        IMUL R28, R35, R15
        @P1 SHR R33, R11, R13
        @!P1 IMIN.U R39, R12, R29
        @P3 BRA t6, j6
        SEL R34, R29, R8, P3
        BRA   j6, j6
t6:
        FSETP.LE P0, R39, R25
        F2I.U R18, R19
        FSETP.EQ P3, R19, R20
        IMAD R21, R37, R37, R25
j6:
        ISUB R34, R31, R28
        @P3 FFMA R29, R38, R30, R8
        @!P0 HADD2 R27, R17, R22
        MOV R29, R10
        HMUL2 R38, R18, R26
        @!P0 FADD R17, R34, R14
        FFMA R38, R16, R23, R25
        HADD2 R10, R24, R20
        HFMA2 R10, R29, R21, R25
        LD.S R11, [R1+44]
        I2F R37, R32
        IMAX.U R23, R14, R27
        @!P2 FMAX R33, R30, R10
        @P3 ISETP.EQ P3, R28, R22
        ISUB R8, R32, R28
        IMAX.U R23, R15, R23
        @!P3 IMUL R34, R28, R26
        HADD2 R31, R14, R19
        IMIN R28, R8, R33
        DADD R18, R10, R38
        ISUB R13, R35, R19
        @P1 SHR R30, R15, R39
        @P3 BRA t7, j7
        F2I.U R26, R15
        FMUL R33, R39, R17
        IMAD R36, R20, R24, R26
        FFMA R10, R33, R23, R14
        BRA   j7, j7
t7:
        FMAX R38, R20, R31
j7:
        LD.S R32, [R1+28]
        @!P3 IMUL R25, R39, R36
        SEL R36, R37, R9, P2
        HADD2 R21, R16, R19
        @!P0 IMIN.U R27, R35, R33
        MOV R24, R16
        IADD R33, R29, R23
        @!P3 FADD R11, R22, R39
        SRA R10, R31, R17
        SRA R13, R38, R9
        @P2 SEL R20, R26, R35, P2
        IMAX.U R21, R36, R9
        AND R17, R33, R36
        FMAX R24, R22, R20
        @!P1 SEL R36, R37, R25, P0
        HADD2 R38, R38, R26
        IMAD R12, R20, R10, R9
        @!P3 FMUL R27, R37, R23
        I2F R33, R36
        I2F R28, R20
        FMAX R32, R30, R35
        @!P1 IMAD R34, R30, R13, R15
        FMAX R30, R17, R15
        @!P3 FSETP.EQ P3, R24, R11
        HADD2 R34, R29, R27
        @P3 HMUL2 R39, R35, R33
        IMAD R25, R13, R29, R18
        DMUL R20, R24, R8
        FFMA R15, R32, R32, R23
        HMUL2 R12, R26, R17
        @P1 IMIN R14, R9, R23
        @!P3 SHL R32, R35, R19
        FMUL R13, R37, R10
        @!P1 DADD R12, R34, R28
        SHR R8, R23, R21
        SEL R13, R21, R39, P0
        HMUL2 R23, R16, R23
        @P0 BRA t8, j8
        ST.S [R1+16], R10
        IMAD R33, R34, R29, R26
        FMIN R11, R9, R35
        FADD R10, R26, R17
        BRA   j8, j8
t8:
        MOV R28, R39
        FSETP.EQ P2, R9, R33
j8:
        @!P1 FFMA R11, R31, R39, R16
        @!P3 FMIN R36, R26, R9
        LD.S R36, [R1+20]
        HFMA2 R10, R26, R22, R32
        DFMA R22, R16, R18, R28
        @P2 FFMA R25, R16, R32, R17
        MOVI R38, 0xbc0b129e
        FMAX R36, R24, R10
        LD.S R20, [R1+0]
        SHR R11, R12, R19
        @P3 HADD2 R33, R27, R35
        @!P1 FSETP.GT P3, R25, R11
        @P1 FMAX R32, R36, R24
        SRA R10, R30, R29
        HFMA2 R38, R27, R22, R39
        FSETP.LE P2, R13, R11
        HMUL2 R34, R37, R21
        ISETP.NE P0, R14, R33
        HMUL2 R25, R21, R8
        ST.S [R1+52], R34
        I2F R34, R17
        @P3 LD.S R32, [R1+60]
        FFMA R17, R20, R17, R10
        ISETP.NE.U P0, R16, R28
        @P0 SHL R9, R20, R18
        FADD R8, R30, R32
        DFMA R26, R24, R26, R24
        MOVI R26, 0x30485488
        IMAX.U R13, R21, R39
        F2I.U R34, R19
        @P0 ISUB R26, R13, R12
        @P0 BRA t9, j9
        FMAX R14, R27, R32
        BRA   j9, j9
t9:
        XOR R14, R29, R32
        SEL R23, R28, R34, P0
        IMIN R27, R9, R36
        ISETP.EQ.U P1, R31, R13
j9:
        @P0 DADD R22, R38, R14
        SEL R15, R30, R38, P0
        LD.S R25, [R1+28]
        @!P0 IMIN.U R32, R10, R17
        @!P1 FSETP.LT P2, R25, R16
        HADD2 R35, R29, R24
        SRA R35, R23, R31
        FMUL R23, R35, R9
        @P1 BRA t10, j10
        IMAX R14, R14, R15
        IMAD R10, R22, R34, R28
        HFMA2 R12, R24, R17, R27
        BRA   j10, j10
t10:
        IMIN R18, R13, R29
        I2F.U R9, R36
j10:
        ISETP.NE.U P3, R29, R36
        DADD R38, R10, R20
        ST.S [R1+28], R24
        SHL R34, R39, R14
        @!P3 I2F.U R19, R19
        IADD R11, R25, R32
        IMIN R16, R29, R34
        XOR R22, R23, R25
        ISUB R31, R39, R10
        FFMA R33, R17, R13, R10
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
