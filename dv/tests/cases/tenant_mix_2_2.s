; random instruction mix, seed 202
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
        FMUL R20, R33, R11
        XOR R28, R20, R23
        MOVI R20, 0xde6c3a9c
        HMUL2 R10, R23, R24
        FADD R19, R14, R10
        @!P1 IMUL R22, R20, R35
        F2I R27, R26
        ISETP.LT P3, R33, R30
        @P2 DADD R20, R28, R8
        HFMA2 R28, R14, R26, R18
        HMUL2 R27, R16, R19
        FADD R19, R30, R36
        ISUB R20, R18, R8
        MOVI R13, 0x7f0dd061
        HFMA2 R13, R21, R34, R37
        AND R39, R23, R22
        ST.S [R1+20], R37
        SHL R9, R10, R34
        @!P3 DMUL R38, R30, R26
        @P3 HADD2 R15, R24, R23
        FADD R25, R22, R31
        IMIN R20, R38, R29
        @P1 SRA R24, R20, R20
        @P0 ISETP.LT.U P1, R16, R17
        IADD R27, R33, R28
        @!P3 HMUL2 R16, R26, R24
        F2I.U R21, R34
        HMUL2 R23, R26, R20
        MOVI R21, 0xe9fdd632
        @!P1 DFMA R22, R28, R26, R20
        SEL R32, R31, R35, P3
        IMAX R13, R31, R22
        SEL R22, R19, R10, P1
        ISUB R13, R39, R12
        I2F R29, R26
        SRA R23, R11, R20
        HFMA2 R29, R17, R20, R31
        IMUL R8, R15, R17
        DMUL R24, R30, R26
        SRA R21, R30, R39
        LD.S R38, [R1+52]
        @P3 ISETP.NE P0, R25, R34
        FMUL R22, R14, R12
        IMAD R12, R24, R32, R26
        ST.S [R1+8], R27
        @P3 BRA t1, j1
        DMUL R26, R18, R30
        ISETP.NE P1, R30, R33
        BRA   j1, j1
t1:
        FADD R17, R8, R29
        FMUL R11, R29, R33
j1:
        ISUB R36, R32, R36
        LD.S R11, [R1+28]
        @!P3 F2I.U R38, R27
        IMAD R38, R11, R35, R15
        SRA R32, R37, R32
        MOVI R19, 0xc2afe656
        MOVI R34, 0xeace0cc4
        @P1 BRA t2, j2
        FMUL R35, R39, R33
        IMAX R11, R24, R38
        I2F R9, R33
        FMIN R13, R33, R8
        BRA   j2, j2
t2:
        ISETP.EQ P2, R39, R22
        IMAX.U R21, R30, R33
        LD.S R33, [R1+28]
        IMUL R27, R22, R18
j2:
        HFMA2 R35, R18, R9, R39
        FMUL R36, R15, R39
        FMUL R37, R27, R28
        SHL R24, R21, R21
        HMUL2 R12, R18, R33
        LD.S R14, [R1+28]
        ISETP.LT P1, R26, R22
        ISETP.EQ P0, R20, R34
        @P3 BRA t3, j3
        IMAD R37, R25, R29, R11
        FFMA R27, R21, R38, R28
        FSETP.GE P0, R10, R15
        BRA   j3, j3
t3:
        FSETP.LE P0, R11, R32
j3:
        HFMA2 R38, R25, R20, R25
        ISETP.EQ P1, R36, R20
        SEL R19, R9, R30, P0
        DFMA R22, R22, R24, R14
        @!P0 FFMA R32, R17, R23, R38
        OR R28, R31, R12
        @P0 BRA t4, j4
        DADD R34, R24, R26
        BRA   j4, j4
t4:
        MOVI R35, 0xbebd133f
        IMIN R10, R39, R33
        IMAX.U R8, R14, R23
j4:
        DFMA R24, R34, R36, R14
        ISETP.LE.U P1, R29, R15
        SEL R28, R15, R15, P2
        HFMA2 R25, R12, R36, R25
        @!P1 LD.S R11, [R1+36]
        @P0 BRA t5, j5
        FFMA R27, R11, R30, R28
        BRA   j5, j5
t5:
        MOVI R16, 0xd127d76e
        ISUB R34, R37, R36
j5:
        MOVI R28, 0xf47e3188
        @!P2 F2I R9, R25
        I2F R30, R26
        HMUL2 R28, R10, R27
        ISETP.LE P0, R32, R32
        @P3 FSETP.LT P3, R30, R39
        IMAX R9, R29, R34
        HFMA2 R18, R39, R13, R25
        IMAD R34, R37, R16, R22
        DFMA R30, R14, R16, R28
        ISETP.GT.U P2, R23, R17
        @P0 FMIN R35, R37, R13
        SEL R14, R19, R31, P2
        @P1 BRA t6, j6
        IADD R19, R19, R39
        MOVI R34, 0x5859c89c
        BRA   j6, j6
t6:
        SRA R12, R34, R25
        FFMA R22, R19, R31, R24
        SHL R37, R25, R39
j6:
        LD.S R31, [R1+16]
        @P3 AND R14, R30, R18
        @!P1 FMUL R38, R25, R30
        ISETP.GE.U P1, R19, R33
        AND R8, R18, R15
        @!P3 HFMA2 R27, R16, R26, R18
        @P0 FFMA R27, R28, R19, R29
        SHR R27, R31, R31
        HFMA2 R37, R24, R9, R26
        FMIN R13, R34, R37
        @!P3 IMAX R32, R8, R33
        @P1 HADD2 R11, R33, R15
        IMAD R19, R30, R18, R27
        @P3 MOVI R19, 0xb0a44572
        FFMA R31, R35, R32, R19
        @P2 HMUL2 R27, R29, R20
        @P0 IMAD R8, R34, R14, R11
        FFMA R24, R10, R17, R10
        LD.S R22, [R1+52]
        IMAX R9, R36, R13
        MOVI R21, 0x90a59447
        IMAD R24, R10, R37, R33
        SEL R8, R31, R24, P0
        HADD2 R8, R36, R33
        IMAD R12, R22, R20, R12
        @P0 SEL R19, R26, R36, P0
        F2I R38, R39
        HADD2 R14, R10, R35
        @P1 BRA t7, j7
        FMIN R12, R16, R29
        AND R36, R36, R35
        BRA   j7, j7
t7:
        LD.S R9, [R1+44]
        IMAD R38, R34, R8, R28
j7:
        XOR R29, R22, R16
        ISETP.GE.U P0, R20, R17
        FMAX R38, R12, R10
        @P0 FMIN R16, R23, R21
        FMIN R37, R18, R15
        IMAX R18, R38, R34
        HADD2 R15, R26, R15
        HADD2 R21, R24, R39
        HFMA2 R35, R25, R22, R21
        IADD R19, R13, R24
        FMUL R20, R37, R24
        SRA R18, R31, R13
        FADD R8, R27, R39
        ISETP.LT P1, R9, R29
        MOVI R21, 0x11f8552c
        @P3 FMUL R34, R14, R15
        IMAD R10, R10, R38, R27
        FMIN R26, R28, R31
        @!P2 MOVI R25, 0xdcb79c35
        F2I.U R29, R19
        ISUB R29, R31, R36
        MOVI R23, 0x28165fe1
        IMIN.U R8, R17, R24
        @!P0 ISETP.LE P2, R38, R15
        IMAX R30, R30, R25
        FMUL R33, R29, R38
        FMUL R31, R22, R24
        LD.S R9, [R1+16]
        SEL R8, R27, R33, P0
        @P3 FFMA R8, R22, R24, R28
        HMUL2 R36, R18, R28
        F2I.U R34, R31
        FMAX R19, R13, R17
        @P3 DMUL R20, R32, R28
        ST.S [R1+0], R21
        SEL R34, R9, R28, P3
        FFMA R9, R18, R13, R14
        IMAX R13, R18, R29
        IMAD R11, R38, R28, R28
        SEL R31, R34, R10, P2
        @!P1 FFMA R24, R9, R22, R37
        @P0 I2F.U R15, R36
        HADD2 R14, R9, R25
        MOVI R31, 0xb169a80c
        IADD R31, R17, R19
        FMIN R20, R29, R25
        @P1 FADD R10, R34, R23
        HMUL2 R28, R18, R32
        SHL R32, R36, R15
        FMIN R11, R14, R28
        FMUL R28, R31, R35
        FADD R24, R24, R24
        HFMA2 R35, R18, R36, R38
        AND R16, R37, R12
        FMUL R25, R26, R12
        @!P1 OR R33, R21, R39
        @P2 FSETP.EQ P2, R29, R39
        ISETP.LT.U P1, R16, R36
        SEL R23, R26, R15, P1
        IMAD R26, R14, R12, R12
        HMUL2 R22, R17, R34
        XOR R37, R35, R21
        FSETP.LT P2, R12, R29
        @P3 HFMA2 R21, R12, R19, R9
        @P3 FMAX R29, R17, R12
        SHL R11, R13, R38
        F2I.U R23, R15
        MOVI R38, 0xd1979933
        @P1 IMAD R29, R11, R8, R34
        LD.S R33, [R1+4]
        XOR R34, R38, R23
        FMAX R30, R8, R37
        IMUL R9, R38, R30
        IMAD R27, R22, R19, R31
        @P2 IMAD R25, R14, R11, R19
        @!P3 SEL R9, R8, R12, P0
        @P1 ST.S [R1+56], R38
        IMAD R33, R13, R20, R39
        FMIN R30, R22, R26
        HFMA2 R20, R23, R22, R38
        I2F.U R32, R13
        SEL R34, R16, R8, P3
        @P0 BRA t8, j8
        IMAX R18, R11, R38
        HADD2 R27, R13, R22
        BRA   j8, j8
t8:
        IMAX.U R35, R19, R9
        OR R26, R11, R29
        HMUL2 R36, R28, R36
        FADD R32, R8, R33
j8:
        FMUL R16, R31, R26
        SRA R32, R28, R19
        DADD R22, R12, R18
        ISETP.GT.U P3, R10, R18
        SHL R37, R33, R11
        @!P3 FMAX R30, R18, R29
        IMIN R12, R8, R19
        LD.S R36, [R1+36]
        @!P3 HADD2 R31, R33, R37
        @!P3 FMUL R29, R11, R9
        HADD2 R30, R31, R9
        ISETP.LE P1, R38, R14
        F2I R15, R34
        FSETP.GT P2, R36, R26
        FADD R30, R8, R14
        HMUL2 R22, R9, R30
        SEL R30, R34, R33, P0
        ISETP.EQ.U P3, R8, R27
        SHL R20, R18, R16
        SEL R38, R12, R24, P2
        @P1 FMUL R34, R11, R19
        SHR R23, R13, R21
        ISETP.NE.U P1, R31, R36
        IMIN R25, R24, R13
        @P0 IMUL R28, R26, R32
        @P0 FMUL R32, R38, R12
        IMIN R32, R10, R27
        FFMA R28, R34, R35, R12
        FMUL R38, R13, R12
        IMIN.U R9, R26, R27
        ST.S [R1+56], R8
        IMAX R39, R26, R9
        AND R22, R39, R13
        FMUL R15, R13, R21
        I2F.U R10, R29
        @P1 HFMA2 R37, R8, R33, R34
        SEL R29, R30, R25, P1
        @P3 IMAD R31, R12, R32, R13
        @P1 DMUL R26, R18, R36
        SHL R10, R22, R33
        @!P0 SEL R11, R33, R24, P0
        LD.S R30, [R1+24]
        OR R35, R13, R32
        IMAX R26, R13, R38
        IMAX.U R18, R18, R22
        FFMA R16, R35, R12, R39
        @P1 BRA t9, j9
        FMIN R18, R30, R29
        HMUL2 R34, R24, R39
        BRA   j9, j9
t9:
        ISETP.LE P0, R26, R21
j9:
        MOVI R30, 0xfc6c48b7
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
