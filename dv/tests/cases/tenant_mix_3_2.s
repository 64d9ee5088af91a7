; random instruction mix, seed 302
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
        FFMA R20, R10, R32, R33
        HMUL2 R15, R9, R22
        XOR R12, R31, R32
        FFMA R32, R26, R16, R13
        FMUL R26, R35, R23
        @!P3 FADD R38, R18, R26
        @P1 BRA t1, j1
        ST.S [R1+52], R28
        F2I.U R33, R38
        IMUL R25, R32, R27
        BRA   j1, j1
t1:
        FSETP.NE P1, R38, R18
        IMAX.U R11, R38, R10
j1:
        @P1 HMUL2 R31, R23, R31
        @P0 I2F R23, R30
        AND R11, R37, R15
        FADD R8, R11, R35
        SEL R15, R8, R22, P3
        FFMA R16, R28, R37, R39
        FFMA R28, R11, R31, R12
        @P0 BRA t2, j2
        IMAD R23, R35, R30, R16
        F2I.U R15, R29
        LD.S R37, [R1+48]
        IMAX R26, R29, R22
        BRA   j2, j2
t2:
        FMAX R8, R19, R26
        DADD R34, R12, R18
        ISETP.LE.U P3, R18, R33
j2:
        @!P0 IMIN.U R31, R15, R14
        @!P3 SEL R11, R30, R16, P0
        LD.S R12, [R1+36]
        FADD R38, R26, R28
        DMUL R12, R12, R34
        HADD2 R36, R27, R10
        IMAD R23, R19, R36, R28
        @P0 IMAX R30, R25, R36
        @P1 HFMA2 R11, R26, R36, R29
        ISETP.GE.U P2, R19, R14
        FMAX R39, R16, R22
        DMUL R22, R14, R8
        IMAX.U R38, R28, R22
        @P2 FMIN R29, R33, R36
        @!P3 FMIN R35, R20, R16
        SHR R37, R26, R27
        SHR R25, R29, R39
        ST.S [R1+28], R32
        HADD2 R31, R19, R28
        @P0 LD.S R20, [R1+52]
        FMAX R35, R13, R11
        @P2 FMIN R16, R10, R22
        @P0 BRA t3, j3
        FFMA R11, R13, R8, R36
        FADD R32, R10, R30
        FADD R28, R12, R14
        IMAD R10, R11, R14, R39
        BRA   j3, j3
t3:
        FMIN R13, R37, R13
        LD.S R10, [R1+52]
        HMUL2 R37, R27, R24
j3:
        IMAX R13, R33, R36
        @P1 FFMA R17, R29, R17, R28
        IMUL R29, R15, R30
        @!P0 IMAD R21, R22, R9, R26
        IMIN R33, R14, R8
        ISETP.NE P2, R20, R16
        MOVI R21, 0x41162cca
        MOVI R29, 0x22a5e2da
        @P0 BRA t4, j4
        IMUL R28, R8, R37
        BRA   j4, j4
t4:
        FADD R18, R20, R36
        IMAD R35, R26, R25, R25
        HADD2 R28, R10, R37
        XOR R37, R11, R37
j4:
        DADD R10, R26, R12
        OR R9, R22, R13
        FMAX R26, R12, R25
        @!P1 IMIN.U R11, R32, R30
        HFMA2 R26, R15, R17, R29
        @P0 IMIN.U R21, R23, R10
        @P3 OR R24, R30, R32
        @P2 XOR R13, R21, R22
        ISUB R11, R13, R9
        @!P1 DFMA R36, R10, R32, R38
        @P1 FSETP.GT P1, R30, R19
        XOR R27, R17, R29
        DMUL R24, R10, R20
        OR R19, R33, R34
        ISETP.GE.U P3, R13, R8
        FADD R13, R26, R38
        IMUL R23, R9, R34
        @!P3 LD.S R27, [R1+32]
        @!P0 SEL R18, R39, R16, P2
        @!P3 IMAD R32, R10, R18, R34
        FFMA R26, R25, R36, R28
        @P2 IMIN.U R34, R9, R27
        FMAX R35, R17, R15
        FADD R24, R29, R33
        FSETP.GT P3, R27, R15
        DADD R36, R34, R20
        @P2 BRA t5, j5
        ST.S [R1+4], R12
        SEL R14, R10, R30, P1
        ISETP.EQ P3, R28, R9
        SEL R39, R28, R29, P2
        BRA   j5, j5
t5:
        IMAD R30, R36, R38, R39
        DFMA R10, R36, R38, R18
        IADD R20, R17, R16
        DFMA R24, R32, R8, R28
j5:
        IMAD R9, R17, R39, R13
        @P2 FMAX R20, R10, R25
        ISUB R23, R12, R8
        I2F R28, R20
        HFMA2 R32, R13, R10, R19
        XOR R9, R33, R38
        ST.S [R1+56], R21
        @!P3 IADD R35, R8, R35
        FMUL R38, R31, R26
        LD.S R37, [R1+36]
        XOR R26, R32, R26
        OR R26, R37, R38
        ISETP.NE P1, R21, R29
        FMIN R19, R38, R38
        @P2 FMAX R28, R17, R11
        IMAD R39, R23, R32, R8
        MOV R11, R28
        @!P3 DMUL R30, R24, R10
        IADD R21, R36, R12
        @P0 IMAD R16, R13, R14, R39
        AND R14, R28, R37
        FADD R37, R13, R25
        @!P0 FMUL R31, R19, R27
        @!P2 ISETP.LT P1, R37, R9
        SHR R27, R31, R9
        I2F.U R20, R9
        ST.S [R1+4], R26
        FMUL R19, R27, R11
        ISETP.EQ P3, R32, R31
        DMUL R24, R24, R10
        @P2 FFMA R14, R30, R27, R30
        @P3 BRA t6, j6
        I2F.U R37, R28
        MOVI R16, 0x54686af7
        BRA   j6, j6
t6:
        FMIN R17, R30, R31
        FMIN R31, R32, R22
        IMAX.U R31, R25, R12
j6:
        @!P2 IMAD R11, R38, R19, R14
        SEL R33, R24, R37, P3
        @!P0 MOV R37, R35
        IMAD R12, R11, R12, R29
        ISETP.LE.U P1, R24, R21
        LD.S R10, [R1+36]
        ISUB R15, R39, R34
        HFMA2 R34, R18, R38, R15
        I2F.U R25, R22
        AND R17, R32, R18
        IMAD R22, R10, R24, R33
        LD.S R23, [R1+0]
        AND R37, R29, R16
        @P3 BRA t7, j7
        SRA R38, R9, R32
        DMUL R16, R34, R32
        BRA   j7, j7
t7:
        HADD2 R31, R11, R8
        ST.S [R1+60], R33
        FADD R34, R35, R29
j7:
        FFMA R22, R36, R20, R38
        @P2 FMUL R33, R21, R24
        @P3 LD.S R37, [R1+52]
        @!P1 MOVI R22, 0x8f646193
        SEL R22, R37, R14, P1
        @P0 HMUL2 R37, R19, R22
        FFMA R14, R24, R28, R15
        @P2 I2F R10, R31
        HADD2 R25, R10, R27
        I2F.U R30, R13
        ISETP.GE.U P0, R26, R18
        @P1 FADD R16, R31, R8
        MOVI R29, 0x243608f8
        IMAX.U R8, R19, R39
        IADD R15, R20, R22
        @!P1 FMIN R9, R11, R22
        SRA R21, R17, R29
        @P1 OR R32, R23, R28
        FMIN R39, R19, R35
        IADD R25, R11, R29
        I2F.U R18, R15
        DMUL R16, R32, R28
        IMAX R10, R9, R9
        IMAD R18, R30, R38, R38
        @P0 DMUL R10, R14, R32
        @P0 FMIN R21, R14, R11
        DMUL R8, R34, R12
        @P3 BRA t8, j8
        IMAX R35, R31, R29
        FFMA R34, R21, R28, R27
        BRA   j8, j8
t8:
        XOR R31, R38, R37
j8:
        LD.S R14, [R1+32]
        @!P1 IADD R31, R11, R34
        ISUB R24, R39, R11
        @P3 BRA t9, j9
        DFMA R14, R18, R10, R16
        FFMA R16, R11, R23, R15
        DMUL R26, R8, R26
        HADD2 R11, R39, R16
        BRA   j9, j9
t9:
        AND R26, R28, R12
        IMAX.U R22, R39, R16
j9:
        DMUL R18, R10, R38
        FFMA R25, R22, R32, R13
        AND R14, R13, R38
        IMIN.U R19, R9, R25
        @!P3 DADD R10, R20, R32
        IMAD R11, R20, R21, R8
        @!P3 ISETP.GE.U P3, R15, R8
        ISETP.GT.U P1, R39, R39
        @!P1 ST.S [R1+16], R13
        AND R26, R25, R23
        @P1 IMUL R21, R34, R13
        IMIN R38, R38, R17
        SHL R28, R14, R28
        DFMA R16, R8, R26, R28
        IMUL R22, R35, R35
        IMAX R11, R38, R27
        @P3 BRA t10, j10
        FFMA R18, R10, R35, R11
        HFMA2 R26, R36, R20, R35
        SHR R32, R28, R23
        LD.S R8, [R1+0]
        BRA   j10, j10
t10:
        FMUL R14, R18, R20
        OR R31, R32, R26
        FMAX R39, R20, R34
        FSETP.LT P1, R11, R25
j10:
        @P0 IMAD R23, R14, R22, R35
        MOV R20, R34
        FMAX R34, R30, R16
        ISETP.LE.U P3, R11, R37
        HADD2 R10, R12, R11
        FFMA R34, R33, R30, R17
        SHL R11, R30, R37
        ISETP.LT.U P1, R22, R29
        IMAD R24, R25, R27, R16
        IMIN.U R33, R12, R18
        @P0 SHL R17, R31, R33
        F2I.U R13, R31
        @P0 BRA t11, j11
        ISETP.GE P0, R25, R36
        BRA   j11, j11
t11:
        FMIN R9, R17, R15
        IMAX.U R17, R34, R9
j11:
        DMUL R10, R10, R16
        F2I R25, R15
        SEL R26, R27, R9, P1
        FMUL R18, R10, R23
        ST.S [R1+32], R36
        @!P0 IMAD R10, R24, R25, R25
        MOVI R29, 0xbe258582
        @P3 BRA t12, j12
        LD.S R28, [R1+24]
        MOVI R21, 0x47b04b15
        BRA   j12, j12
t12:
        FMAX R20, R36, R15
j12:
        @P3 SHL R11, R30, R29
        OR R22, R24, R10
        @!P1 IMIN R18, R15, R18
        ST.S [R1+8], R36
        MOV R24, R16
        @P1 IMIN R9, R28, R14
        ISETP.LT.U P2, R28, R26
        @!P0 IADD R38, R23, R33
        HMUL2 R34, R10, R14
        IMUL R26, R34, R9
        @!P2 HMUL2 R18, R17, R24
        ISUB R18, R9, R30
        HADD2 R31, R37, R24
        HFMA2 R35, R18, R30, R28
        FMIN R23, R33, R8
        SEL R25, R21, R18, P0
        IMAD R20, R33, R38, R38
        @!P1 SHR R33, R17, R14
        @P1 FFMA R13, R9, R16, R14
        @P2 AND R13, R38, R20
        @P1 MOVI R26, 0xd8117201
        DMUL R30, R12, R32
        SHR R35, R35, R18
        IMIN.U R22, R22, R14
        @!P3 HFMA2 R11, R15, R14, R21
        FADD R33, R23, R35
        FMUL R14, R35, R24
        IMAX R21, R35, R38
        HMUL2 R18, R11, R15
        I2F.U R22, R29
        ISETP.LE.U P0, R30, R27
        DMUL R14, R32, R36
        SEL R9, R24, R14, P0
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
