; random instruction mix, seed 503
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
        SHR R16, R9, R10
        IADD R37, R34, R10
        F2I.U R37, R34
        HMUL2 R26, R39, R16
        FMAX R22, R35, R17
        @P2 FMIN R17, R31, R13
        @!P3 FSETP.LT P1, R11, R38
        @P3 IMAX.U R15, R18, R18
        IMUL R34, R26, R23
        FSETP.LE P0, R20, R11
        @P2 FSETP.EQ P3, R34, R20
        LD.S R15, [R1+20]
        HFMA2 R27, R32, R30, R33
        @!P3 LD.S R15, [R1+24]
        @P0 BRA t1, j1
        AND R29, R8, R37
        IADD R37, R39, R29
        BRA   j1, j1
t1:
        IMIN.U R15, R37, R12
        OR R16, R18, R33
        SRA R25, R25, R10
j1:
        ISETP.GT P3, R32, R12
        IMAX R9, R11, R20
        IMIN.U R28, R25, R33
        @!P0 HADD2 R10, R11, R12
        ISETP.GT P2, R9, R11
        IMUL R39, R27, R38
        FMIN R19, R24, R9
        SRA R18, R37, R39
        @P2 BRA t2, j2
        HMUL2 R23, R37, R25
        HFMA2 R30, R20, R32, R22
        MOV R28, R8
        IMIN.U R28, R11, R25
        BRA   j2, j2
t2:
        HADD2 R21, R20, R37
        ISUB R23, R27, R22
        F2I R19, R9
j2:
        @P1 IMAD R34, R39, R12, R16
        IMAD R8, R38, R21, R30
        @P3 BRA t3, j3
        SEL R37, R26, R31, P1
        I2F R16, R14
        DFMA R20, R18, R24, R20
        BRA   j3, j3
t3:
        DADD R32, R8, R34
j3:
        F2I R25, R29
        SEL R13, R25, R12, P2
        FFMA R16, R9, R18, R17
        LD.S R25, [R1+4]
        HFMA2 R10, R17, R31, R39
        @P1 ISETP.LE.U P3, R11, R17
        LD.S R12, [R1+12]
        MOVI R31, 0xca23ba4a
        LD.S R11, [R1+52]
        FMAX R19, R26, R19
        @!P3 FADD R27, R9, R12
        HMUL2 R33, R17, R23
        DFMA R36, R14, R20, R16
        IMAX R27, R34, R37
        ISETP.LT P0, R39, R35
        SHL R16, R37, R26
        @P1 F2I R28, R32
        @P0 BRA t4, j4
        HADD2 R23, R31, R31
        BRA   j4, j4
t4:
        SHL R18, R10, R19
        DADD R22, R30, R22
        FMIN R23, R38, R37
        XOR R38, R31, R11
j4:
        @P3 MOVI R11, 0x1981928a
        @P2 BRA t5, j5
        XOR R10, R27, R29
        IADD R33, R9, R9
        BRA   j5, j5
t5:
        IMAD R22, R11, R21, R12
        LD.S R31, [R1+8]
j5:
        IADD R13, R11, R23
        MOV R18, R11
        HMUL2 R28, R31, R20
        IMUL R12, R21, R19
        @!P1 IADD R8, R17, R22
        FADD R26, R31, R9
        HFMA2 R28, R36, R28, R15
        @!P3 FMUL R9, R31, R32
        I2F R22, R29
        XOR R29, R27, R27
        HMUL2 R24, R19, R32
        @!P0 XOR R31, R39, R34
        LD.S R16, [R1+4]
        FSETP.EQ P3, R14, R15
        FMAX R24, R14, R34
        ISETP.EQ.U P2, R34, R32
        SEL R27, R18, R10, P1
        HADD2 R19, R15, R38
        DADD R24, R14, R38
        FMAX R10, R11, R11
        SEL R8, R24, R29, P1
        FFMA R16, R34, R35, R20
        IMUL R12, R36, R26
        I2F.U R32, R24
        @!P2 IMAD R21, R34, R23, R20
        LD.S R26, [R1+24]
        @P0 BRA t6, j6
        LD.S R35, [R1+40]
        DFMA R22, R38, R28, R12
        ISETP.EQ.U P2, R16, R11
        BRA   j6, j6
t6:
        SEL R17, R21, R29, P3
        IMIN R8, R37, R28
        IMAX.U R31, R25, R30
        HMUL2 R31, R8, R30
j6:
        IMAX.U R21, R32, R26
        FMIN R21, R15, R21
        FMUL R39, R39, R18
        OR R11, R36, R11
        @!P0 ISETP.LT.U P0, R19, R26
        I2F R25, R17
        SEL R12, R22, R20, P2
        @!P2 DADD R26, R14, R26
        XOR R8, R12, R19
        @P1 ST.S [R1+60], R29
        IMAD R34, R13, R12, R17
        @P1 FADD R21, R21, R24
        LD.S R31, [R1+44]
        XOR R39, R12, R13
        @!P0 DFMA R36, R20, R22, R38
        F2I.U R25, R36
        @P2 BRA t7, j7
        SHL R22, R35, R28
        HMUL2 R29, R10, R26
        BRA   j7, j7
t7:
        IMIN.U R38, R13, R26
j7:
        DFMA R26, R24, R30, R28
        FFMA R26, R21, R31, R34
        IMAD R10, R30, R17, R16
        @P3 BRA t8, j8
        HFMA2 R19, R22, R15, R31
        FMUL R30, R25, R37
        BRA   j8, j8
t8:
        SHR R17, R28, R16
        I2F.U R35, R17
        IMIN R36, R35, R24
        HADD2 R21, R34, R33
j8:
        @!P2 LD.S R24, [R1+0]
        @P2 SHL R21, R16, R14
        @P0 ISETP.NE P2, R17, R8
        FMAX R33, R29, R16
        I2F.U R36, R29
        FADD R9, R31, R13
        ISETP.GT P0, R31, R36
        @P2 DADD R34, R36, R26
        OR R20, R22, R26
        ISETP.GE P0, R21, R15
        SHL R33, R39, R24
        @P1 BRA t9, j9
        LD.S R29, [R1+56]
        IMAD R23, R20, R26, R11
        IMUL R27, R23, R32
        BRA   j9, j9
t9:
        ISETP.LT P3, R34, R36
        IMAX.U R37, R20, R13
j9:
        @P3 IMUL R8, R17, R19
        @!P2 LD.S R11, [R1+16]
        LD.S R20, [R1+44]
        IMIN R34, R32, R9
        IMUL R24, R11, R21
        I2F.U R25, R11
        IMUL R32, R20, R15
        ISETP.GE.U P3, R34, R34
        DFMA R26, R22, R24, R34
        LD.S R38, [R1+20]
        FSETP.GE P1, R14, R26
        SEL R35, R34, R26, P2
        I2F.U R14, R22
        ISETP.EQ.U P3, R32, R17
        @!P1 IMAD R39, R13, R8, R14
        ISETP.NE P3, R8, R17
        @P2 FADD R33, R18, R26
        LD.S R30, [R1+16]
        @!P3 HFMA2 R29, R27, R12, R24
        @!P2 SEL R26, R22, R14, P2
        LD.S R30, [R1+56]
        ISETP.NE P0, R30, R14
        HFMA2 R17, R32, R24, R31
        @P1 AND R34, R33, R26
        IADD R14, R34, R13
        IADD R37, R24, R27
        HADD2 R29, R28, R30
        IMIN R20, R11, R10
        DMUL R18, R18, R12
        XOR R10, R15, R13
        OR R27, R36, R15
        LD.S R12, [R1+4]
        MOV R11, R8
        I2F R26, R28
        SEL R16, R37, R15, P0
        I2F R20, R13
        @P1 ISUB R12, R18, R29
        @P3 BRA t10, j10
        HADD2 R32, R23, R14
        HMUL2 R13, R19, R20
        HADD2 R37, R13, R13
        BRA   j10, j10
t10:
        F2I R9, R32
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
