; random instruction mix, seed 301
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
        FMAX R23, R24, R15
        @P0 SEL R27, R10, R19, P2
        LD.S R37, [R1+28]
        @P0 SEL R26, R20, R29, P1
        HFMA2 R28, R10, R12, R30
        @!P2 ISETP.LE P0, R26, R35
        FFMA R34, R27, R17, R17
        FMUL R12, R37, R14
        SHR R24, R26, R9
        FFMA R17, R28, R26, R18
        @!P3 IMAX R23, R32, R14
        @P0 HFMA2 R23, R25, R35, R31
        I2F R30, R33
        @!P0 ST.S [R1+48], R14
        @!P2 OR R34, R33, R29
        @!P1 FSETP.LT P1, R10, R27
        @P2 BRA t1, j1
        FMUL R14, R22, R26
        MOVI R22, 0xfd184997
        HMUL2 R9, R31, R17
        BRA   j1, j1
t1:
        HMUL2 R19, R11, R21
        FMAX R11, R36, R18
j1:
        @P3 BRA t2, j2
        OR R11, R11, R19
        FFMA R18, R21, R21, R31
        HFMA2 R19, R15, R14, R32
        FMUL R27, R14, R31
        BRA   j2, j2
t2:
        IMAX.U R39, R27, R28
        ISUB R19, R19, R28
        LD.S R28, [R1+40]
j2:
        LD.S R20, [R1+40]
        IMAX.U R18, R10, R39
        I2F R11, R16
        SEL R28, R33, R26, P1
        XOR R11, R27, R16
        @P3 HMUL2 R21, R23, R38
        HADD2 R12, R17, R26
        @!P3 FSETP.GE P3, R29, R9
        @!P0 SEL R13, R9, R23, P2
        HFMA2 R17, R8, R37, R16
        @!P3 DADD R20, R8, R38
        @P3 BRA t3, j3
        IMUL R18, R39, R26
        HADD2 R21, R16, R17
        IMAD R22, R38, R17, R24
        BRA   j3, j3
t3:
        SEL R21, R39, R16, P0
        SHL R34, R20, R26
j3:
        FFMA R10, R23, R30, R9
        @P3 BRA t4, j4
        HMUL2 R29, R29, R13
        FMAX R21, R20, R34
        FFMA R35, R18, R19, R12
        ST.S [R1+0], R11
        BRA   j4, j4
t4:
        DADD R30, R24, R26
        FFMA R10, R35, R37, R34
        F2I R36, R19
j4:
        HFMA2 R27, R13, R22, R24
        @P3 ST.S [R1+56], R36
        @!P2 HADD2 R9, R19, R20
        SHL R16, R8, R17
        FMUL R37, R16, R21
        LD.S R11, [R1+20]
        IMAD R18, R18, R37, R16
        MOVI R12, 0x9c42e8f6
        HADD2 R18, R36, R8
        DADD R22, R30, R30
        FSETP.EQ P0, R35, R14
        @P1 IMAD R23, R16, R35, R27
        MOV R20, R29
        @P0 I2F R23, R13
        @!P2 SEL R35, R20, R21, P0
        IMAX R19, R37, R22
        SEL R9, R21, R13, P0
        LD.S R35, [R1+44]
        HADD2 R30, R8, R18
        FADD R36, R30, R14
        F2I.U R38, R28
        MOVI R16, 0xe39e9725
        LD.S R13, [R1+56]
        HMUL2 R14, R32, R10
        FMIN R22, R25, R27
        ISUB R26, R16, R32
        F2I.U R17, R38
        @!P0 I2F.U R10, R11
        SEL R34, R32, R8, P1
        @!P0 ISUB R17, R20, R21
        FMUL R27, R10, R25
        @P1 FMIN R38, R31, R26
        FMIN R24, R18, R10
        ST.S [R1+60], R36
        FFMA R10, R11, R19, R24
        @P0 BRA t5, j5
        MOVI R16, 0x9ff2a74a
        DADD R16, R22, R32
        ST.S [R1+28], R39
        BRA   j5, j5
t5:
        ISUB R25, R15, R13
        SEL R10, R30, R17, P0
j5:
        LD.S R8, [R1+0]
        MOVI R20, 0x12e37188
        @P3 BRA t6, j6
        SEL R14, R32, R22, P1
        I2F R29, R18
        FMIN R20, R17, R28
        MOV R30, R9
        BRA   j6, j6
t6:
        SEL R22, R15, R19, P2
        LD.S R37, [R1+24]
j6:
        OR R13, R12, R22
        ISETP.GE.U P3, R29, R34
        HFMA2 R38, R14, R34, R11
        SEL R29, R24, R18, P3
        HADD2 R38, R39, R30
        SHL R24, R34, R39
        SHL R12, R30, R38
        @P1 FFMA R30, R10, R36, R22
        @P0 FSETP.GT P0, R24, R37
        I2F.U R25, R33
        IMIN R18, R9, R17
        @P1 FFMA R35, R11, R14, R29
        SHR R20, R33, R11
        ISUB R14, R36, R38
        HFMA2 R37, R22, R38, R9
        SHL R22, R30, R10
        IMAX R28, R27, R31
        FMUL R16, R38, R29
        LD.S R25, [R1+60]
        MOVI R10, 0xabff2eca
        F2I.U R29, R33
        @!P0 IMAX.U R38, R19, R12
        I2F R24, R37
        @!P3 HFMA2 R24, R24, R34, R18
        DMUL R38, R30, R28
        FADD R19, R8, R38
        MOVI R32, 0xb76ef659
        @P3 ISETP.LE.U P3, R21, R30
        @!P1 FADD R35, R25, R32
        @!P0 IMIN R20, R14, R8
        IMAX.U R39, R15, R18
        IMIN.U R33, R27, R12
        FFMA R23, R36, R17, R19
        @!P0 HADD2 R18, R27, R15
        SEL R35, R27, R13, P3
        FMUL R15, R20, R21
        ST.S [R1+28], R39
        @!P1 IADD R31, R14, R27
        FADD R31, R8, R27
        @P0 ISETP.NE.U P0, R36, R28
        ISETP.NE.U P2, R26, R28
        LD.S R28, [R1+32]
        FFMA R11, R17, R37, R18
        I2F R38, R20
        OR R15, R32, R11
        HADD2 R30, R20, R31
        HFMA2 R27, R10, R26, R34
        @P1 DADD R16, R22, R26
        IMUL R30, R33, R20
        FADD R38, R30, R23
        @!P0 ISETP.NE P1, R37, R18
        HFMA2 R14, R16, R34, R38
        @P1 FSETP.LE P2, R25, R27
        FMIN R34, R37, R36
        HADD2 R27, R10, R16
        ISETP.GE P3, R23, R36
        @!P2 F2I R20, R36
        SEL R18, R31, R20, P3
        DFMA R24, R8, R30, R34
        ISUB R31, R18, R14
        SRA R30, R11, R24
        @!P1 DFMA R20, R16, R32, R16
        @P1 ST.S [R1+4], R21
        IMIN R30, R30, R17
        FMIN R19, R15, R39
        SRA R29, R33, R9
        @P3 ISUB R35, R17, R12
        F2I.U R18, R28
        IMAX R33, R22, R25
        ISETP.EQ.U P3, R32, R18
        HFMA2 R20, R8, R36, R17
        IMAD R37, R22, R28, R33
        IMIN.U R37, R27, R31
        LD.S R31, [R1+8]
        @P2 FADD R16, R13, R15
        @!P0 IMUL R38, R15, R31
        @P3 FADD R10, R30, R33
        IMAD R31, R31, R11, R24
        FFMA R29, R24, R37, R39
        IMAX R20, R10, R30
        IMIN.U R31, R39, R20
        @P3 IADD R15, R29, R21
        IMAD R13, R36, R11, R35
        @!P1 IMAD R27, R39, R8, R34
        SRA R22, R39, R32
        IADD R24, R33, R27
        @!P3 SRA R28, R8, R27
        IMIN R35, R33, R20
        DADD R32, R26, R12
        HFMA2 R14, R38, R34, R12
        IMUL R13, R27, R33
        @P0 BRA t7, j7
        ST.S [R1+24], R35
        BRA   j7, j7
t7:
        HADD2 R24, R37, R23
j7:
        FMIN R23, R20, R18
        DMUL R24, R32, R12
        FFMA R23, R21, R38, R13
        OR R17, R22, R14
        FADD R13, R10, R35
        HFMA2 R35, R35, R9, R30
        SEL R34, R37, R14, P0
        @!P2 FFMA R23, R25, R23, R39
        ISUB R38, R16, R14
        ISETP.EQ.U P1, R31, R29
        FFMA R27, R32, R24, R22
        HADD2 R38, R15, R33
        LD.S R27, [R1+8]
        @P0 BRA t8, j8
        SEL R11, R8, R35, P1
        BRA   j8, j8
t8:
        FMIN R13, R25, R37
j8:
        FMUL R20, R17, R22
        FMIN R33, R39, R20
        @!P2 FADD R19, R23, R36
        MOVI R20, 0x16863a61
        ISETP.LT.U P3, R14, R23
        OR R21, R23, R26
        FADD R16, R24, R19
        FADD R29, R27, R39
        HFMA2 R35, R24, R19, R14
        MOV R39, R30
        FFMA R39, R24, R39, R17
        @!P2 OR R28, R8, R23
        ST.S [R1+28], R28
        @!P0 DMUL R34, R8, R30
        SHL R16, R21, R30
        IADD R14, R12, R14
        HMUL2 R35, R24, R12
        ISUB R35, R30, R37
        DADD R18, R10, R26
        @P0 SRA R11, R39, R29
        @!P3 DMUL R18, R36, R24
        F2I R20, R17
        SRA R11, R21, R35
        @P3 FMIN R12, R13, R11
        FSETP.LE P0, R35, R19
        ST.S [R1+20], R35
        HADD2 R25, R34, R24
        @P0 ISUB R11, R10, R35
        @P0 SRA R33, R28, R32
        @P0 F2I.U R30, R23
        FMIN R32, R37, R31
        SRA R22, R9, R16
        @!P0 FMUL R24, R19, R30
        ISETP.GT.U P2, R16, R39
        HFMA2 R11, R18, R25, R22
        FMAX R36, R39, R17
        FMIN R12, R23, R8
        ISUB R29, R10, R37
        @P1 LD.S R18, [R1+24]
        @!P3 SRA R14, R34, R8
        LD.S R18, [R1+12]
        @P3 BRA t9, j9
        SHL R32, R13, R24
        BRA   j9, j9
t9:
        SHR R23, R17, R26
        IMAX.U R21, R18, R39
        FMUL R14, R13, R20
        MOVI R17, 0x47b97653
j9:
        @P2 IADD R14, R36, R15
        IMAD R21, R26, R26, R13
        IMAX R33, R22, R33
        @P3 FFMA R16, R36, R26, R16
        HFMA2 R34, R12, R33, R37
        @!P0 ISETP.EQ.U P0, R39, R29
        IMIN.U R33, R26, R27
        @P3 HFMA2 R31, R23, R36, R10
        IMAX R38, R26, R15
        ST.S [R1+32], R9
        @!P2 DADD R30, R28, R34
        HFMA2 R23, R32, R8, R19
        FMIN R36, R39, R35
        @P2 BRA t10, j10
        IMUL R14, R30, R28
        IADD R30, R20, R33
        HADD2 R38, R11, R34
        BRA   j10, j10
t10:
        FFMA R17, R17, R27, R32
j10:
        FMIN R34, R27, R34
        DFMA R20, R30, R16, R34
        FMAX R30, R12, R10
        @P2 BRA t11, j11
        FMAX R38, R14, R22
        FADD R12, R22, R19
        BRA   j11, j11
t11:
        SEL R36, R18, R35, P3
        IMAX R26, R17, R35
j11:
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
