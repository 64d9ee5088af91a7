; random instruction mix, seed 303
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
        HADD2 R13, R24, R10
        IMAD R33, R16, R39, R26
        BRA   j1, j1
t1:
        LD.S R33, [R1+32]
j1:
        F2I.U R10, R22
        @!P2 SEL R23, R24, R23, P0
        FSETP.NE P2, R12, R39
        ISUB R19, R39, R13
        IMIN R23, R18, R12
        @!P1 IMIN.U R9, R8, R24
        @P1 IMAD R32, R10, R39, R17
        OR R34, R17, R21
        FFMA R10, R38, R37, R34
        @P2 BRA t2, j2
        FFMA R22, R29, R26, R17
        BRA   j2, j2
t2:
        FMUL R37, R18, R28
        FFMA R13, R24, R17, R17
        SEL R29, R25, R29, P1
        LD.S R25, [R1+56]
j2:
        FADD R17, R9, R13
        FFMA R32, R20, R10, R27
        MOVI R19, 0x671a954e
        @P2 FFMA R19, R35, R29, R19
        IADD R23, R39, R29
        ISETP.LE.U P2, R27, R16
        FMUL R17, R23, R8
        ST.S [R1+60], R15
        FADD R12, R15, R25
        @P2 IMIN.U R24, R23, R36
        IMAX R9, R12, R15
        @P1 ISUB R25, R25, R27
        SEL R19, R21, R30, P3
        MOVI R36, 0x672a651e
        ISETP.LT.U P1, R21, R31
        MOVI R26, 0x09541dfe
        MOVI R33, 0xa1f373d2
        FMAX R16, R21, R10
        ST.S [R1+52], R27
        @!P0 SRA R21, R26, R33
        IMAD R26, R19, R37, R25
        @P3 IMIN.U R24, R26, R17
        HFMA2 R8, R35, R10, R29
        @!P0 SEL R8, R39, R24, P2
        @!P3 SEL R19, R32, R21, P2
        @!P3 HFMA2 R22, R29, R30, R9
        ISETP.EQ.U P3, R24, R26
        @!P0 SEL R13, R29, R17, P2
        I2F.U R39, R21
        IMAD R30, R30, R18, R13
        SEL R31, R25, R14, P2
        MOVI R12, 0xb63c8f77
        IMAX.U R17, R9, R8
        @P2 FSETP.GT P3, R18, R37
        IMAX R27, R31, R18
        IMUL R20, R38, R11
        HFMA2 R34, R27, R30, R16
        @!P3 IMAX R13, R8, R23
        DFMA R30, R36, R12, R26
        @P1 HADD2 R31, R20, R10
        IMAX R25, R22, R34
        IADD R9, R25, R32
        @P2 IMIN R19, R23, R37
        XOR R38, R18, R18
        IMAD R18, R21, R38, R18
        HFMA2 R16, R28, R18, R27
        DMUL R18, R26, R22
        SRA R9, R13, R21
        SEL R21, R23, R17, P2
        SEL R21, R30, R31, P0
        XOR R12, R32, R37
        HMUL2 R19, R23, R37
        SEL R31, R32, R22, P2
        ISETP.EQ P1, R12, R18
        @!P3 IMUL R19, R15, R21
        HMUL2 R21, R21, R14
        FADD R28, R19, R14
        SEL R24, R19, R34, P0
        @!P0 IMAD R29, R10, R19, R24
        HADD2 R33, R13, R33
        FFMA R36, R39, R39, R30
        FMUL R24, R29, R22
        I2F.U R20, R12
        @!P0 HFMA2 R12, R11, R24, R11
        FSETP.NE P0, R28, R18
        HMUL2 R35, R26, R23
        HADD2 R26, R19, R32
        @P3 BRA t3, j3
        F2I.U R13, R29
        ISUB R29, R29, R10
        BRA   j3, j3
t3:
        OR R14, R18, R35
        MOVI R32, 0x8f28274e
        MOV R21, R13
j3:
        @P3 IMAX.U R22, R30, R30
        ISETP.LE P1, R25, R17
        @!P3 SEL R22, R9, R10, P2
        @P3 XOR R16, R16, R30
        IMAD R19, R20, R8, R24
        @P2 BRA t4, j4
        FMAX R35, R16, R22
        DFMA R28, R34, R24, R10
        IMAD R25, R28, R29, R23
        IMAD R20, R25, R17, R13
        BRA   j4, j4
t4:
        HFMA2 R30, R9, R14, R17
        SHR R35, R15, R10
j4:
        F2I R28, R27
        FSETP.GE P0, R20, R35
        IADD R21, R14, R32
        IMAD R25, R13, R29, R17
        ISETP.LT.U P0, R32, R37
        FMIN R21, R11, R11
        @P0 DFMA R18, R14, R8, R34
        @P3 BRA t5, j5
        OR R37, R24, R36
        BRA   j5, j5
t5:
        I2F.U R18, R31
j5:
        SEL R33, R11, R22, P2
        FADD R14, R13, R22
        HMUL2 R27, R16, R39
        F2I R18, R36
        FMUL R24, R13, R10
        IADD R39, R24, R17
        SRA R29, R39, R12
        IMAX R32, R14, R38
        IMUL R15, R33, R26
        DADD R26, R34, R24
        IMIN.U R33, R9, R19
        @P2 BRA t6, j6
        DMUL R32, R24, R38
        DADD R28, R36, R30
        AND R9, R9, R22
        BRA   j6, j6
t6:
        XOR R36, R29, R28
j6:
        XOR R22, R29, R20
        ST.S [R1+40], R22
        @P3 IMAX R11, R13, R12
        ISETP.NE.U P1, R11, R29
        SEL R39, R19, R19, P2
        MOVI R25, 0x839e101f
        @P2 HFMA2 R34, R37, R35, R17
        I2F.U R10, R17
        @P3 DFMA R30, R26, R16, R38
        SEL R23, R14, R12, P0
        FMIN R8, R26, R28
        FADD R18, R22, R14
        @P1 BRA t7, j7
        SEL R13, R32, R39, P1
        MOV R9, R15
        BRA   j7, j7
t7:
        HFMA2 R18, R26, R9, R32
        XOR R25, R36, R9
j7:
        SEL R10, R27, R13, P0
        @P3 HFMA2 R36, R14, R36, R37
        @P1 BRA t8, j8
        IMIN.U R39, R17, R33
        BRA   j8, j8
t8:
        HFMA2 R22, R33, R21, R22
        FMUL R37, R29, R31
        FMUL R17, R36, R21
        IMAD R24, R39, R28, R35
j8:
        @!P2 IMUL R34, R37, R11
        @!P0 IMIN R22, R11, R17
        LD.S R34, [R1+48]
        SEL R25, R24, R27, P1
        IMIN R20, R26, R38
        @!P0 FMUL R14, R33, R23
        SHR R11, R36, R8
        @!P3 ST.S [R1+4], R35
        OR R26, R29, R31
        IMAD R17, R18, R20, R16
        ISUB R12, R10, R8
        @P3 HADD2 R13, R34, R15
        IMIN R15, R38, R35
        IMAX.U R8, R39, R11
        @!P1 FMAX R28, R26, R14
        @!P1 ISUB R37, R35, R16
        @!P1 ISETP.LE.U P3, R10, R30
        @P3 BRA t9, j9
        F2I.U R8, R20
        FSETP.LE P0, R20, R11
        IMAX.U R15, R29, R16
        HFMA2 R20, R8, R10, R25
        BRA   j9, j9
t9:
        DMUL R30, R20, R14
        FMUL R9, R11, R35
        SEL R39, R34, R32, P0
j9:
        OR R15, R8, R12
        FSETP.NE P0, R37, R21
        @P0 FFMA R38, R35, R22, R10
        @!P3 SEL R11, R32, R15, P0
        FMIN R27, R26, R22
        @P0 BRA t10, j10
        IMIN.U R28, R31, R21
        FMIN R28, R24, R34
        IMIN.U R36, R36, R26
        SRA R36, R39, R30
        BRA   j10, j10
t10:
        HADD2 R17, R12, R24
        SHL R14, R26, R29
        LD.S R17, [R1+28]
j10:
        AND R27, R28, R30
        FMAX R16, R22, R26
        ISETP.LE.U P3, R30, R38
        HMUL2 R31, R31, R8
        FSETP.EQ P2, R15, R37
        IMIN.U R20, R20, R36
        @!P1 ISETP.GT.U P3, R39, R27
        @P2 ST.S [R1+0], R32
        IMAD R35, R30, R35, R11
        IMAD R39, R27, R10, R13
        FMIN R25, R29, R29
        HFMA2 R39, R24, R19, R35
        @!P2 MOV R30, R38
        MOVI R22, 0xa071f690
        @P0 BRA t11, j11
        HADD2 R25, R38, R10
        FMIN R39, R12, R16
        SEL R23, R32, R17, P3
        BRA   j11, j11
t11:
        FFMA R39, R11, R32, R19
        MOVI R16, 0x3de9be11
        FFMA R26, R15, R19, R9
j11:
        @!P2 FMIN R15, R34, R31
        @P3 FFMA R13, R13, R28, R17
        @P2 ST.S [R1+52], R8
        FMAX R30, R23, R36
        ISETP.LE.U P1, R9, R33
        @P0 F2I R37, R28
        @P1 BRA t12, j12
        I2F R19, R29
        BRA   j12, j12
t12:
        FFMA R14, R20, R26, R22
j12:
        IMAD R10, R8, R18, R33
        ST.S [R1+0], R32
        SHL R32, R38, R34
        HMUL2 R20, R29, R10
        @P3 BRA t13, j13
        LD.S R34, [R1+52]
        SEL R28, R16, R33, P0
        FADD R9, R29, R37
        BRA   j13, j13
t13:
        SHL R15, R19, R35
        IMAD R21, R14, R14, R36
        ISETP.GT P2, R36, R15
        FMAX R15, R15, R17
j13:
        @P3 IMAX.U R31, R33, R8
        @P2 ISETP.LT.U P2, R27, R30
        OR R24, R28, R17
        FMIN R30, R23, R30
        HADD2 R15, R12, R19
        SEL R14, R33, R21, P1
        @P1 FMAX R29, R38, R37
        @P2 SRA R10, R36, R16
        IMIN R26, R36, R12
        I2F R11, R39
        DADD R18, R30, R20
        @!P3 FMUL R19, R15, R12
        I2F R14, R23
        IMAX.U R10, R32, R30
        SEL R28, R20, R20, P0
        @P3 SHR R33, R18, R13
        DFMA R16, R38, R28, R30
        @P1 HFMA2 R26, R38, R24, R34
        ISETP.LT P2, R17, R37
        @P0 BRA t14, j14
        SHL R30, R18, R12
        BRA   j14, j14
t14:
        SRA R32, R19, R32
j14:
        SHL R15, R13, R37
        SHL R16, R25, R22
        F2I.U R38, R26
        FMAX R38, R31, R12
        @P0 BRA t15, j15
        DADD R28, R36, R28
        BRA   j15, j15
t15:
        IMAX R22, R28, R9
        XOR R37, R8, R28
        F2I.U R29, R25
j15:
        DMUL R18, R34, R16
        @P0 BRA t16, j16
        IMAX.U R20, R32, R15
        DMUL R32, R22, R20
        BRA   j16, j16
t16:
        SEL R39, R20, R35, P0
        IADD R11, R38, R35
j16:
        ISUB R16, R30, R14
        @P1 SEL R31, R20, R24, P3
        @P0 BRA t17, j17
        OR R38, R27, R38
        BRA   j17, j17
t17:
        SRA R13, R23, R20
j17:
        ST.S [R1+0], R16
        @!P2 FMIN R35, R31, R37
        ST.S [R1+36], R23
        IMAX.U R21, R16, R22
        @P3 OR R28, R38, R14
        ISETP.GT P1, R16, R8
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
