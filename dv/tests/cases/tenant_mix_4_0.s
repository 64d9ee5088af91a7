; random instruction mix, seed 400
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
        SEL R39, R37, R34, P3
        SHL R35, R17, R10
        SEL R32, R27, R22, P3
        @!P2 MOVI R12, 0x98b0f685
        @!P0 ISUB R22, R16, R28
        ST.S [R1+48], R9
        FMIN R32, R25, R38
        @P2 IMUL R26, R9, R12
        AND R38, R15, R33
        ST.S [R1+40], R31
        @!P2 HFMA2 R33, R9, R9, R10
        @!P2 FMIN R10, R23, R23
        IMAX.U R22, R39, R20
        IMIN R13, R37, R37
        F2I.U R31, R8
        FMUL R23, R16, R10
        @P0 IMAX R12, R13, R33
        @P1 MOVI R21, 0xf5f1ae9b
        @P2 ISUB R26, R16, R10
        SEL R26, R12, R35, P1
        DADD R34, R24, R38
        MOV R33, R17
        MOV R32, R13
        FMIN R17, R27, R27
        IMIN R30, R25, R38
        HMUL2 R35, R34, R12
        IMAX R34, R24, R20
        IMIN.U R37, R31, R23
        @P2 BRA t1, j1
        IMAX.U R39, R36, R11
        ST.S [R1+44], R26
        SHL R21, R16, R28
        IMAD R24, R34, R20, R11
        BRA   j1, j1
t1:
        IMAD R36, R9, R25, R14
j1:
        @!P0 FMAX R38, R13, R32
        @P1 BRA t2, j2
        SRA R32, R8, R8
        FSETP.GT P2, R26, R11
        ISETP.GT P0, R37, R24
        BRA   j2, j2
t2:
        MOVI R19, 0x6cb32460
j2:
        @P1 FMAX R29, R25, R9
        HFMA2 R14, R14, R8, R20
        HMUL2 R27, R13, R18
        MOVI R8, 0x35e89735
        IMAD R26, R24, R28, R24
        ISETP.GT.U P3, R26, R14
        HFMA2 R26, R30, R36, R37
        DMUL R8, R28, R12
        @P0 BRA t3, j3
        IMAD R25, R29, R32, R27
        BRA   j3, j3
t3:
        FFMA R28, R19, R38, R31
        SHR R31, R31, R21
        ST.S [R1+40], R10
j3:
        @P0 SEL R23, R31, R30, P2
        SEL R30, R14, R14, P0
        @!P2 FMAX R27, R13, R16
        OR R29, R20, R22
        HFMA2 R16, R24, R29, R23
        @P1 MOVI R35, 0x5103545b
        DFMA R14, R12, R10, R18
        @P0 I2F.U R34, R15
        HFMA2 R20, R26, R20, R26
        LD.S R19, [R1+8]
        MOVI R22, 0x6b93ddb6
        FSETP.LT P2, R39, R18
        I2F.U R11, R15
        DMUL R12, R34, R34
        XOR R24, R17, R21
        IMIN R22, R22, R20
        LD.S R20, [R1+24]
        SHL R26, R9, R18
        IMAD R35, R16, R33, R24
        ISETP.LT.U P3, R36, R15
        @!P1 FFMA R33, R30, R23, R39
        FSETP.EQ P1, R30, R21
        @!P2 HMUL2 R23, R15, R28
        AND R38, R16, R38
        ST.S [R1+40], R21
        @P3 IMUL R33, R27, R30
        @!P1 MOVI R24, 0xaee4c555
        IMAD R9, R25, R22, R31
        @P0 BRA t4, j4
        AND R39, R22, R23
        HMUL2 R35, R21, R33
        ST.S [R1+24], R17
        DMUL R14, R28, R30
        BRA   j4, j4
t4:
        IMAX R35, R33, R29
j4:
        SHL R26, R31, R23
        SRA R12, R39, R19
        SRA R28, R34, R18
        FMIN R23, R11, R28
        FMUL R33, R38, R17
        SEL R12, R11, R29, P1
        @P2 BRA t5, j5
        LD.S R14, [R1+48]
        FMIN R27, R8, R25
        BRA   j5, j5
t5:
        FMAX R37, R32, R19
        MOVI R13, 0x4f1eae11
        IMAX.U R16, R9, R26
        IMIN.U R25, R31, R19
j5:
        @P3 OR R20, R23, R36
        DADD R12, R32, R10
        LD.S R24, [R1+4]
        @!P1 MOVI R15, 0xbffe411e
        FMUL R27, R30, R34
        HFMA2 R34, R34, R15, R36
        MOV R34, R35
        XOR R18, R35, R20
        F2I R36, R16
        @P1 I2F R39, R17
        FMAX R31, R14, R16
        FFMA R18, R23, R28, R24
        LD.S R14, [R1+60]
        SEL R9, R13, R11, P0
        LD.S R31, [R1+24]
        @P1 FMAX R34, R9, R10
        FADD R24, R34, R31
        LD.S R33, [R1+48]
        @P1 BRA t6, j6
        IMAX R17, R9, R20
        I2F.U R38, R10
        FSETP.GT P2, R29, R12
        DMUL R24, R26, R8
        BRA   j6, j6
t6:
        FFMA R30, R15, R10, R30
j6:
        @!P2 AND R23, R9, R26
        OR R30, R11, R30
        @P0 SEL R24, R32, R24, P3
        @!P1 SHR R28, R25, R12
        @!P0 SRA R11, R13, R18
        MOVI R28, 0x19d13a45
        F2I.U R32, R16
        @P0 IADD R20, R30, R18
        @P1 BRA t7, j7
        FMUL R31, R17, R31
        SEL R17, R12, R38, P0
        HFMA2 R36, R32, R33, R12
        BRA   j7, j7
t7:
        ISETP.GE P1, R8, R36
        SEL R29, R37, R23, P0
        ST.S [R1+0], R18
        IADD R39, R29, R18
j7:
        @P0 FMIN R37, R16, R32
        SEL R28, R32, R24, P2
        F2I R19, R37
        I2F R23, R9
        DFMA R10, R24, R28, R22
        @P2 BRA t8, j8
        HMUL2 R13, R36, R13
        ST.S [R1+60], R31
        IMIN R27, R27, R16
        BRA   j8, j8
t8:
        ST.S [R1+40], R30
        IMAD R8, R12, R20, R10
j8:
        @!P3 ST.S [R1+0], R38
        SEL R18, R39, R30, P2
        DMUL R30, R34, R16
        IMIN R38, R23, R38
        FADD R18, R12, R10
        @P1 DFMA R18, R38, R22, R18
        F2I.U R18, R10
        SHL R36, R31, R16
        @!P2 HFMA2 R23, R18, R8, R13
        FADD R30, R9, R19
        @!P3 HMUL2 R23, R25, R30
        IMUL R14, R24, R22
        @P0 BRA t9, j9
        IMAX.U R21, R12, R25
        OR R23, R8, R35
        F2I R27, R22
        IMAD R38, R33, R29, R22
        BRA   j9, j9
t9:
        FFMA R37, R8, R10, R22
        IMUL R8, R17, R32
j9:
        SHL R18, R8, R19
        @P2 I2F R30, R35
        @P3 BRA t10, j10
        I2F R34, R20
        ISUB R19, R13, R27
        F2I R21, R11
        ISETP.GE.U P0, R39, R38
        BRA   j10, j10
t10:
        HMUL2 R12, R29, R36
        MOVI R16, 0x6a6b7f91
j10:
        @P2 ISETP.LT P0, R25, R31
        ISUB R36, R27, R13
        IMAD R12, R38, R29, R12
        I2F R37, R24
        HMUL2 R34, R17, R27
        @P2 HMUL2 R36, R34, R33
        @P3 AND R17, R8, R39
        @!P1 SEL R15, R33, R9, P3
        F2I R8, R21
        FSETP.GE P0, R20, R15
        FFMA R36, R38, R13, R16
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
