; random instruction mix, seed 501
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
        IMAX.U R28, R29, R31
        HMUL2 R37, R8, R31
        FMUL R37, R8, R37
        @!P0 SEL R15, R21, R15, P1
        @P0 IADD R29, R32, R37
        FMAX R12, R38, R32
        IMAD R34, R32, R33, R33
        ST.S [R1+44], R36
        SRA R36, R38, R11
        ISUB R24, R11, R27
        FSETP.NE P2, R29, R26
        IADD R20, R27, R8
        HMUL2 R21, R16, R21
        @P0 BRA t1, j1
        XOR R9, R33, R39
        MOV R33, R19
        HADD2 R32, R16, R17
        OR R32, R28, R33
        BRA   j1, j1
t1:
        FMIN R16, R33, R24
        AND R11, R18, R15
j1:
        @!P3 HFMA2 R15, R39, R18, R33
        IADD R11, R15, R26
        @P0 OR R22, R32, R17
        I2F R35, R35
        LD.S R30, [R1+56]
        HADD2 R26, R17, R8
        ISETP.LE.U P3, R14, R39
        LD.S R35, [R1+36]
        ISETP.GE P2, R38, R15
        FFMA R28, R38, R13, R22
        HADD2 R39, R11, R10
        @!P1 IMIN R11, R21, R34
        FADD R23, R11, R23
        ISETP.GE.U P2, R18, R26
        @!P0 FADD R23, R14, R25
        IMAD R12, R17, R29, R39
        @P2 IMIN.U R34, R33, R16
        DADD R14, R22, R26
        SEL R11, R39, R34, P2
        @P1 BRA t2, j2
        IMIN.U R39, R24, R27
        F2I.U R19, R33
        SHL R18, R12, R15
        BRA   j2, j2
t2:
        AND R34, R10, R12
        LD.S R15, [R1+20]
        HMUL2 R37, R17, R31
j2:
        SHL R31, R15, R36
        ISUB R37, R28, R29
        IMIN.U R8, R32, R38
        FFMA R25, R32, R20, R34
        DMUL R14, R24, R26
        IMAX R11, R33, R26
        @P3 BRA t3, j3
        I2F.U R39, R38
        XOR R22, R27, R21
        BRA   j3, j3
t3:
        MOV R34, R10
        FADD R33, R8, R26
        SHR R10, R21, R17
        HADD2 R32, R22, R31
j3:
        DFMA R28, R16, R8, R38
        SEL R30, R22, R25, P3
        @!P3 ST.S [R1+32], R34
        ST.S [R1+8], R29
        HFMA2 R38, R19, R20, R20
        @P0 BRA t4, j4
        FMUL R24, R36, R31
        ST.S [R1+12], R16
        BRA   j4, j4
t4:
        IMUL R28, R25, R9
        FMUL R26, R28, R9
        FMAX R21, R17, R25
j4:
        @!P3 HADD2 R38, R23, R27
        @P2 SEL R18, R31, R23, P2
        IMIN.U R11, R23, R34
        HFMA2 R11, R30, R17, R18
        HMUL2 R8, R29, R28
        FADD R34, R27, R9
        IMIN R37, R25, R26
        ST.S [R1+40], R26
        F2I R17, R36
        F2I R9, R15
        IMAX.U R31, R21, R9
        ISETP.GE.U P0, R36, R26
        @!P1 ISETP.LE.U P2, R9, R32
        FMAX R33, R39, R35
        SRA R35, R36, R28
        IMIN R30, R14, R27
        SRA R22, R26, R16
        @P3 HADD2 R11, R36, R14
        HFMA2 R18, R31, R26, R27
        MOVI R30, 0xfd0da070
        ISETP.LE.U P0, R19, R13
        ISETP.LE P1, R38, R21
        ST.S [R1+4], R12
        HADD2 R38, R16, R17
        IMIN.U R39, R29, R35
        IMAX R31, R14, R12
        LD.S R12, [R1+52]
        @!P1 I2F.U R38, R18
        SEL R39, R36, R28, P2
        @P0 BRA t5, j5
        AND R24, R10, R37
        F2I.U R8, R37
        BRA   j5, j5
t5:
        XOR R38, R23, R25
        FSETP.GT P2, R34, R27
j5:
        DFMA R26, R22, R16, R20
        MOV R31, R34
        SHL R37, R18, R8
        F2I.U R18, R16
        @P3 BRA t6, j6
        SEL R17, R23, R23, P2
        FADD R11, R24, R18
        BRA   j6, j6
t6:
        HMUL2 R16, R10, R15
        FSETP.GE P2, R24, R22
        FMAX R24, R21, R35
        F2I.U R25, R16
j6:
        AND R10, R30, R33
        @P0 BRA t7, j7
        MOVI R11, 0x55831685
        I2F.U R22, R17
        BRA   j7, j7
t7:
        IMAX.U R17, R14, R39
        MOVI R19, 0x29f90b4d
        FMAX R25, R23, R30
        FFMA R25, R23, R14, R29
j7:
        HMUL2 R8, R10, R13
        ISUB R34, R24, R19
        SHL R29, R26, R8
        FSETP.NE P1, R29, R13
        IMAD R9, R8, R17, R19
        IMAX R16, R38, R19
        ISETP.LT P0, R20, R12
        @P1 BRA t8, j8
        ISUB R32, R38, R34
        HMUL2 R24, R32, R10
        FFMA R19, R33, R10, R22
        BRA   j8, j8
t8:
        FMUL R22, R17, R33
j8:
        ISUB R35, R13, R14
        @P2 IMAX R27, R38, R16
        @!P1 LD.S R19, [R1+12]
        MOVI R39, 0x326a63bc
        MOVI R32, 0xa2a8967f
        FMIN R16, R39, R38
        SEL R19, R31, R18, P0
        @!P3 HADD2 R35, R27, R27
        ISETP.EQ P2, R8, R30
        @!P2 FADD R38, R38, R18
        MOV R20, R28
        IMUL R27, R38, R32
        FFMA R36, R31, R39, R34
        IMIN R30, R16, R32
        ISETP.LT.U P3, R38, R19
        IMIN R13, R16, R8
        ST.S [R1+0], R29
        SHL R21, R27, R10
        SHL R26, R38, R25
        XOR R28, R25, R28
        @!P0 LD.S R16, [R1+48]
        FFMA R35, R34, R18, R17
        HMUL2 R31, R10, R10
        @!P3 FMAX R25, R21, R23
        @P3 IMIN.U R31, R23, R9
        FFMA R39, R36, R19, R15
        HADD2 R30, R27, R39
        @!P0 F2I.U R16, R13
        @P1 BRA t9, j9
        LD.S R31, [R1+40]
        IMIN.U R39, R16, R15
        FMIN R15, R10, R36
        SEL R22, R31, R22, P3
        BRA   j9, j9
t9:
        DADD R32, R24, R22
        HFMA2 R28, R14, R23, R15
j9:
        @!P1 AND R39, R8, R9
        MOVI R25, 0xf1911e91
        SRA R31, R8, R37
        I2F.U R14, R36
        @!P3 F2I R20, R30
        IMUL R20, R19, R14
        SHR R31, R36, R9
        HMUL2 R33, R28, R37
        SHL R37, R14, R12
        F2I R13, R24
        HMUL2 R23, R34, R8
        FFMA R36, R20, R32, R20
        IMIN R32, R37, R16
        ST.S [R1+44], R33
        LD.S R21, [R1+44]
        @!P3 ISETP.GT P2, R38, R35
        @P1 BRA t10, j10
        FMUL R38, R35, R36
        SHL R29, R11, R34
        DADD R34, R32, R16
        BRA   j10, j10
t10:
        FMIN R28, R10, R32
j10:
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
