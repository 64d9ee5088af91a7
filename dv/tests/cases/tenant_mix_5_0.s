; random instruction mix, seed 500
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
        FFMA R32, R21, R14, R29
        SHL R29, R22, R33
        @P2 FMIN R31, R16, R39
        FMUL R31, R31, R29
        IMAD R37, R39, R19, R38
        HMUL2 R36, R25, R25
        FFMA R30, R25, R29, R30
        @!P2 IMAD R29, R34, R10, R31
        @!P1 I2F.U R12, R38
        FFMA R38, R37, R19, R39
        @!P0 I2F R15, R29
        IADD R33, R38, R20
        @P0 SEL R31, R30, R26, P3
        @P0 BRA t1, j1
        FADD R23, R24, R18
        XOR R39, R39, R34
        FADD R31, R17, R28
        BRA   j1, j1
t1:
        HADD2 R39, R19, R22
        FMIN R13, R13, R11
        FMAX R11, R29, R21
        XOR R19, R32, R10
j1:
        MOVI R20, 0x89e36920
        @P3 BRA t2, j2
        SHL R10, R20, R9
        OR R34, R23, R12
        BRA   j2, j2
t2:
        FMIN R31, R30, R18
        FADD R33, R16, R8
        FFMA R15, R39, R17, R34
j2:
        @P3 IMUL R10, R29, R23
        @P0 BRA t3, j3
        FFMA R29, R19, R29, R9
        MOVI R26, 0x7a3a2cc1
        IADD R16, R31, R22
        BRA   j3, j3
t3:
        HADD2 R24, R28, R10
j3:
        FADD R15, R17, R25
        IMAX R14, R18, R16
        FMUL R24, R21, R37
        XOR R24, R27, R29
        @P3 BRA t4, j4
        MOVI R33, 0xaec7cd61
        IMAX R38, R17, R17
        FMAX R36, R18, R25
        BRA   j4, j4
t4:
        SEL R33, R27, R23, P3
j4:
        HMUL2 R16, R30, R19
        @!P0 I2F.U R30, R12
        IMAX.U R35, R18, R22
        DMUL R34, R30, R30
        @!P2 F2I.U R18, R9
        @!P3 IMAX R27, R36, R19
        OR R16, R10, R13
        HADD2 R16, R19, R24
        @P0 BRA t5, j5
        DADD R26, R24, R20
        BRA   j5, j5
t5:
        SEL R14, R22, R10, P3
        HMUL2 R16, R19, R38
        MOVI R19, 0x88d4d8ef
        LD.S R13, [R1+32]
j5:
        OR R22, R32, R29
        FSETP.LT P3, R12, R10
        FSETP.NE P3, R39, R15
        @P3 IMAX R31, R30, R9
        XOR R33, R27, R20
        FFMA R39, R39, R33, R18
        I2F.U R32, R37
        FADD R33, R31, R37
        HFMA2 R8, R14, R20, R28
        MOV R16, R30
        MOV R20, R10
        @!P0 HFMA2 R34, R27, R19, R11
        @P1 FMUL R23, R17, R14
        @P1 HADD2 R32, R31, R26
        FADD R25, R12, R21
        @!P0 LD.S R28, [R1+60]
        IMAD R29, R28, R33, R12
        @!P1 IMUL R25, R38, R23
        ST.S [R1+4], R33
        DMUL R18, R10, R18
        DMUL R38, R30, R20
        FADD R28, R29, R34
        FADD R18, R31, R9
        HMUL2 R14, R36, R16
        ISUB R17, R23, R27
        IMAX.U R32, R10, R39
        ISETP.LE P3, R33, R22
        HADD2 R24, R35, R16
        @!P2 XOR R15, R22, R28
        HADD2 R31, R15, R24
        @!P2 SEL R28, R30, R11, P3
        FMIN R29, R28, R31
        @P3 FMAX R31, R33, R9
        FMIN R19, R13, R15
        DMUL R26, R38, R36
        IMIN.U R18, R15, R9
        FMIN R17, R14, R19
        MOVI R39, 0x05ffa9df
        @P0 BRA t6, j6
        ST.S [R1+48], R28
        BRA   j6, j6
t6:
        SEL R24, R38, R30, P2
        HADD2 R26, R27, R15
        IMUL R22, R10, R32
j6:
        SEL R35, R8, R33, P3
        MOVI R19, 0x0cc95a69
        @P0 ISETP.LT P3, R17, R23
        @P1 BRA t7, j7
        IMIN.U R35, R38, R9
        BRA   j7, j7
t7:
        ST.S [R1+32], R10
        FFMA R23, R13, R21, R33
        HMUL2 R11, R22, R25
j7:
        I2F R38, R13
        IMAX.U R8, R36, R37
        @!P2 SRA R19, R23, R25
        @!P3 MOV R22, R18
        SRA R28, R10, R34
        DMUL R36, R30, R26
        FFMA R27, R20, R20, R32
        SRA R13, R26, R12
        @P2 LD.S R24, [R1+44]
        @P2 SHR R33, R15, R15
        ISETP.GE.U P0, R28, R27
        FFMA R16, R20, R37, R33
        @!P2 FMUL R24, R37, R32
        SHL R30, R22, R39
        SEL R28, R33, R39, P0
        @P2 BRA t8, j8
        FADD R37, R21, R27
        MOVI R18, 0xde669e75
        HFMA2 R31, R37, R26, R13
        BRA   j8, j8
t8:
        F2I R11, R13
        DMUL R26, R26, R24
j8:
        @!P2 SHL R19, R10, R26
        IMIN R17, R33, R36
        HMUL2 R18, R16, R25
        @!P0 FMAX R11, R22, R35
        LD.S R31, [R1+48]
        @!P3 IMIN.U R39, R19, R9
        F2I.U R33, R8
        @P1 BRA t9, j9
        SHR R30, R38, R16
        BRA   j9, j9
t9:
        HMUL2 R33, R37, R21
        I2F.U R37, R35
j9:
        SHR R29, R31, R9
        FMAX R11, R34, R15
        IMIN R29, R32, R20
        FMUL R23, R14, R14
        ISUB R10, R35, R21
        SRA R18, R25, R22
        HADD2 R10, R8, R27
        IMIN.U R12, R19, R14
        DFMA R14, R12, R34, R16
        DFMA R34, R38, R38, R16
        I2F.U R25, R29
        FMAX R34, R13, R8
        HFMA2 R30, R34, R17, R17
        @P1 BRA t10, j10
        LD.S R14, [R1+0]
        FMIN R31, R38, R25
        XOR R10, R15, R30
        LD.S R20, [R1+0]
        BRA   j10, j10
t10:
        F2I.U R33, R19
        FSETP.GT P2, R31, R17
        FFMA R18, R26, R26, R33
j10:
        FMAX R20, R27, R35
        @P0 LD.S R13, [R1+24]
        MOVI R17, 0x2fffeeb9
        FMIN R25, R25, R21
        DFMA R22, R32, R24, R28
        HMUL2 R9, R29, R29
        I2F.U R35, R35
        @P0 MOVI R13, 0x19518648
        @!P1 MOV R15, R9
        @P1 ISUB R15, R22, R18
        @P2 DADD R20, R28, R12
        IADD R14, R22, R39
        SRA R8, R37, R37
        @P3 SEL R25, R13, R9, P3
        IMAD R22, R35, R39, R16
        @P1 FFMA R34, R11, R30, R33
        I2F.U R9, R23
        @!P0 ISETP.LT P0, R24, R10
        HADD2 R39, R18, R20
        @P3 BRA t11, j11
        HADD2 R25, R25, R33
        I2F.U R19, R9
        FMAX R20, R25, R24
        DMUL R12, R28, R28
        BRA   j11, j11
t11:
        IMUL R16, R19, R23
        IADD R23, R30, R17
j11:
        @!P1 MOVI R15, 0x9dfa2a78
        HFMA2 R14, R36, R13, R28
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
