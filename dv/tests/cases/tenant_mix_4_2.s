; random instruction mix, seed 402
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
        @P3 FMAX R34, R33, R18
        @P3 BRA t1, j1
        HADD2 R21, R35, R22
        SHL R21, R31, R11
        BRA   j1, j1
t1:
        IMUL R24, R39, R14
        SEL R38, R8, R17, P2
        HMUL2 R31, R15, R9
        FFMA R31, R22, R27, R21
j1:
        HFMA2 R28, R16, R37, R19
        @!P2 IMAD R11, R16, R17, R35
        HMUL2 R15, R32, R17
        @P3 SEL R30, R18, R23, P1
        @P2 HMUL2 R27, R36, R17
        IMAX R15, R12, R11
        @!P2 FFMA R17, R16, R29, R8
        IMUL R22, R26, R10
        IMAX.U R34, R8, R23
        AND R23, R32, R22
        LD.S R11, [R1+52]
        SEL R28, R37, R29, P2
        OR R23, R28, R37
        DADD R14, R14, R26
        HFMA2 R14, R32, R12, R38
        @P1 FMAX R26, R32, R39
        IMIN R39, R27, R27
        MOVI R25, 0x9706f840
        @P3 BRA t2, j2
        I2F.U R32, R24
        BRA   j2, j2
t2:
        MOV R35, R22
        FFMA R28, R32, R31, R9
        MOVI R12, 0xc2d08322
j2:
        FMUL R38, R33, R24
        @P2 XOR R34, R37, R25
        FMUL R13, R22, R37
        @!P0 MOV R20, R17
        ST.S [R1+24], R27
        LD.S R37, [R1+20]
        IMAD R36, R34, R28, R39
        IMAX R30, R26, R13
        @P1 BRA t3, j3
        ST.S [R1+40], R19
        ST.S [R1+44], R11
        HFMA2 R30, R23, R17, R12
        BRA   j3, j3
t3:
        IMIN R38, R17, R39
        F2I R11, R19
        IMIN R26, R8, R32
j3:
        @P3 SRA R19, R39, R25
        ISETP.LT P0, R38, R20
        FFMA R37, R27, R13, R11
        @!P3 DFMA R32, R30, R24, R36
        SHL R29, R16, R13
        @!P2 FMIN R17, R11, R23
        SHL R8, R9, R17
        @P2 IADD R38, R27, R31
        IMAD R32, R33, R15, R32
        ISUB R20, R15, R21
        I2F.U R20, R37
        HFMA2 R30, R35, R9, R20
        IMAX R31, R35, R34
        MOV R33, R10
        ISETP.LT P3, R31, R27
        SRA R27, R28, R34
        FADD R35, R12, R11
        FMIN R12, R9, R9
        FMUL R32, R31, R24
        XOR R31, R19, R33
        @P3 SHR R31, R23, R29
        IMUL R28, R17, R23
        @P1 SRA R37, R12, R35
        @!P3 AND R10, R37, R13
        SHL R32, R17, R37
        IMIN R10, R25, R25
        ST.S [R1+60], R26
        AND R8, R32, R33
        MOVI R14, 0xbe970012
        IMIN R14, R20, R33
        SHR R13, R9, R21
        FSETP.LT P3, R22, R35
        ISETP.GT.U P2, R14, R18
        HFMA2 R19, R13, R29, R9
        @P1 LD.S R24, [R1+24]
        @P1 BRA t4, j4
        ISETP.GE.U P3, R19, R25
        HFMA2 R15, R39, R34, R18
        DFMA R22, R38, R34, R28
        BRA   j4, j4
t4:
        IMAX R28, R17, R33
j4:
        I2F R13, R26
        HADD2 R23, R34, R13
        MOVI R28, 0x180d377a
        @!P2 SEL R26, R35, R11, P3
        HADD2 R23, R24, R35
        DFMA R22, R12, R36, R10
        DFMA R18, R26, R26, R22
        @P2 OR R14, R31, R36
        I2F R24, R29
        @P3 IMAX R10, R25, R25
        @P3 FADD R33, R39, R32
        IMAX.U R19, R13, R36
        HMUL2 R9, R13, R11
        HFMA2 R36, R8, R11, R21
        MOVI R13, 0x92006c98
        SEL R8, R8, R10, P3
        MOVI R25, 0xe0ba5e37
        SHR R19, R34, R20
        SEL R19, R10, R19, P3
        @!P3 ISETP.LE P0, R12, R22
        FMIN R24, R26, R17
        I2F R18, R10
        FMUL R34, R38, R15
        XOR R32, R33, R28
        @P0 IMAX R20, R8, R36
        IMAD R15, R28, R32, R20
        @P3 HFMA2 R37, R39, R19, R23
        IMAX.U R30, R34, R11
        IMIN R39, R34, R12
        MOVI R14, 0xcac3fcf1
        HFMA2 R11, R11, R12, R13
        IMIN.U R30, R37, R13
        FADD R35, R11, R28
        @!P0 HADD2 R16, R23, R15
        @P0 BRA t5, j5
        ISETP.GT.U P0, R8, R11
        IADD R9, R27, R32
        HFMA2 R21, R31, R12, R8
        IMAD R16, R13, R37, R11
        BRA   j5, j5
t5:
        HADD2 R33, R21, R38
        FFMA R23, R29, R39, R31
j5:
        IMIN R28, R13, R12
        @!P1 SHL R12, R32, R29
        @P2 BRA t6, j6
        FMAX R26, R36, R33
        BRA   j6, j6
t6:
        IMAX R37, R11, R25
        HFMA2 R30, R18, R38, R27
        FFMA R14, R19, R25, R28
        XOR R21, R19, R37
j6:
        FSETP.GE P1, R31, R26
        @P3 LD.S R27, [R1+56]
        @!P1 FMAX R23, R23, R9
        SEL R30, R36, R10, P1
        HFMA2 R32, R33, R37, R36
        IMIN R25, R29, R16
        IMAD R31, R27, R20, R13
        IMAX R8, R38, R16
        @P0 FSETP.GT P2, R20, R10
        IMAX.U R34, R21, R36
        IMIN R32, R21, R29
        @P1 HMUL2 R14, R34, R20
        IMAX.U R10, R15, R30
        @P2 BRA t7, j7
        SHL R11, R20, R34
        BRA   j7, j7
t7:
        XOR R29, R23, R30
        HFMA2 R16, R19, R19, R22
j7:
        @P2 ISETP.LT.U P0, R38, R11
        ISETP.GE P0, R39, R9
        @P2 BRA t8, j8
        I2F R21, R30
        SHR R19, R12, R25
        DADD R38, R34, R38
        BRA   j8, j8
t8:
        FMAX R28, R8, R26
        SRA R21, R20, R34
        IMUL R32, R31, R27
        HADD2 R10, R15, R13
j8:
        @P2 ISUB R33, R39, R38
        ISETP.EQ.U P0, R37, R12
        @P1 BRA t9, j9
        IMAD R21, R39, R24, R27
        BRA   j9, j9
t9:
        FMAX R22, R10, R34
        XOR R39, R34, R10
        FFMA R8, R19, R18, R32
        OR R21, R34, R32
j9:
        FFMA R30, R32, R12, R33
        HMUL2 R29, R25, R32
        F2I R12, R26
        @!P3 DMUL R30, R14, R8
        I2F.U R20, R25
        HADD2 R25, R19, R26
        FMAX R11, R19, R31
        @!P1 IMIN.U R23, R26, R15
        @!P0 HMUL2 R30, R9, R26
        AND R21, R9, R15
        F2I.U R26, R35
        @!P0 ISETP.LE P3, R39, R15
        AND R38, R9, R13
        IMUL R25, R24, R30
        OR R37, R33, R12
        FMUL R38, R24, R9
        @!P0 FMAX R24, R35, R14
        FADD R28, R16, R16
        XOR R25, R14, R28
        IMIN.U R38, R29, R34
        MOV R21, R25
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
