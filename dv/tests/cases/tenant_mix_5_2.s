; random instruction mix, seed 502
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
        @!P1 LD.S R10, [R1+52]
        IMAD R28, R20, R14, R28
        FSETP.EQ P0, R12, R13
        @P0 FADD R23, R16, R23
        @P1 BRA t1, j1
        DFMA R14, R24, R32, R38
        SEL R15, R21, R8, P1
        ISUB R18, R10, R33
        BRA   j1, j1
t1:
        MOVI R17, 0x882ad1df
j1:
        FFMA R13, R14, R27, R23
        @P2 IMAD R9, R9, R28, R30
        HADD2 R30, R39, R8
        HMUL2 R9, R10, R29
        @!P1 ISETP.GE P3, R36, R17
        FADD R39, R27, R34
        DADD R38, R12, R22
        IMUL R18, R16, R20
        IMAD R25, R22, R26, R20
        HFMA2 R35, R22, R39, R17
        @!P3 FMUL R24, R17, R37
        FMIN R19, R36, R13
        HMUL2 R23, R39, R38
        @P3 FADD R19, R31, R23
        LD.S R29, [R1+52]
        SEL R8, R31, R38, P2
        @P2 FADD R29, R8, R30
        IMIN.U R34, R39, R12
        I2F.U R39, R31
        IMAX R37, R38, R32
        F2I.U R23, R33
        SHR R39, R28, R31
        F2I.U R24, R25
        IMAX.U R24, R16, R17
        @!P1 FMAX R25, R11, R30
        FMIN R11, R28, R32
        @P0 FMUL R29, R26, R34
        IMAX R37, R11, R33
        I2F.U R21, R29
        @P2 BRA t2, j2
        IADD R38, R12, R17
        FMIN R34, R12, R14
        BRA   j2, j2
t2:
        MOVI R8, 0x13a8330f
        FADD R15, R38, R34
        MOV R11, R18
        SEL R31, R32, R10, P0
j2:
        FSETP.NE P2, R29, R13
        @!P2 LD.S R14, [R1+48]
        F2I.U R20, R34
        MOVI R21, 0x597dafb6
        HADD2 R12, R38, R15
        SHL R36, R20, R32
        @!P3 ST.S [R1+40], R34
        @!P1 SHR R14, R30, R9
        SRA R37, R35, R29
        @P2 ISETP.GE.U P0, R9, R36
        IMAX R39, R15, R36
        LD.S R34, [R1+16]
        FMIN R36, R17, R24
        SRA R8, R25, R12
        F2I.U R17, R38
        FSETP.NE P2, R28, R31
        @!P2 HFMA2 R17, R25, R17, R38
        HMUL2 R30, R16, R25
        FSETP.GE P1, R33, R8
        FMUL R36, R35, R38
        ST.S [R1+32], R22
        ST.S [R1+36], R36
        SEL R31, R34, R31, P1
        SRA R26, R27, R11
        SEL R21, R37, R22, P2
        FSETP.GT P0, R17, R33
        @P1 BRA t3, j3
        SEL R26, R26, R11, P3
        FADD R10, R13, R11
        ISETP.NE.U P1, R34, R31
        BRA   j3, j3
t3:
        I2F.U R15, R18
        IMIN.U R34, R28, R24
        MOVI R34, 0x9a221551
j3:
        XOR R15, R34, R36
        IMIN R36, R15, R37
        DFMA R10, R16, R20, R18
        SHL R39, R37, R30
        IMAX.U R23, R31, R11
        @P1 BRA t4, j4
        FFMA R33, R25, R36, R33
        MOV R23, R8
        SHR R11, R28, R34
        IMIN R25, R30, R39
        BRA   j4, j4
t4:
        ST.S [R1+0], R32
        XOR R23, R11, R21
        FMUL R12, R9, R24
        FMAX R30, R37, R29
j4:
        @P1 FFMA R38, R36, R31, R13
        @!P2 ISUB R17, R30, R22
        HADD2 R17, R10, R17
        IMAD R12, R12, R9, R11
        ST.S [R1+12], R33
        @P1 ST.S [R1+20], R14
        @!P1 F2I.U R26, R16
        I2F R24, R27
        @P3 F2I R39, R12
        ST.S [R1+56], R33
        @P0 FSETP.EQ P2, R33, R12
        FFMA R31, R17, R24, R36
        @P0 HFMA2 R17, R10, R11, R12
        FMAX R10, R16, R9
        LD.S R22, [R1+12]
        ST.S [R1+32], R8
        IMIN R29, R29, R20
        SRA R16, R19, R16
        HADD2 R28, R11, R19
        HADD2 R18, R37, R10
        FMAX R34, R9, R34
        @!P0 IMIN.U R26, R30, R16
        @!P0 OR R12, R38, R16
        XOR R17, R19, R36
        OR R16, R28, R33
        HMUL2 R29, R37, R27
        XOR R30, R33, R20
        @P1 BRA t5, j5
        FMIN R29, R17, R10
        MOV R29, R31
        DFMA R22, R30, R16, R20
        SHR R10, R39, R16
        BRA   j5, j5
t5:
        IMIN R19, R21, R29
        MOVI R13, 0x3e66fbd7
        IMAX R22, R16, R14
        FFMA R14, R20, R24, R15
j5:
        MOVI R13, 0x4a15d5ac
        FFMA R31, R18, R20, R24
        @!P0 SRA R26, R19, R36
        IMIN R28, R25, R9
        FSETP.EQ P3, R9, R25
        F2I R37, R27
        @P3 SRA R36, R31, R34
        @P2 IMIN R12, R32, R36
        @P0 LD.S R27, [R1+16]
        SHR R21, R23, R27
        FFMA R26, R9, R21, R16
        IMAX.U R23, R31, R16
        ISETP.NE P0, R19, R18
        FFMA R39, R8, R19, R11
        MOVI R21, 0xe07d6151
        FMAX R36, R9, R34
        @P1 FADD R15, R35, R33
        AND R19, R14, R27
        FFMA R8, R23, R29, R8
        AND R27, R23, R24
        I2F R11, R19
        HADD2 R31, R16, R35
        ISETP.LT.U P3, R30, R21
        HADD2 R27, R12, R33
        SRA R9, R21, R36
        ISUB R34, R13, R28
        SHL R31, R30, R32
        I2F R19, R33
        @!P1 IMAX.U R37, R33, R8
        @P1 BRA t6, j6
        FFMA R13, R32, R36, R19
        HMUL2 R29, R25, R38
        BRA   j6, j6
t6:
        LD.S R39, [R1+60]
j6:
        @P0 BRA t7, j7
        SHL R27, R12, R9
        BRA   j7, j7
t7:
        IMIN.U R29, R37, R12
j7:
        HADD2 R30, R25, R13
        @!P0 FMIN R12, R17, R8
        SHR R12, R36, R33
        DFMA R8, R12, R14, R34
        ISETP.LE.U P1, R38, R11
        IMAD R20, R8, R33, R14
        @!P3 SHR R30, R28, R23
        FFMA R26, R28, R29, R29
        @P3 AND R12, R14, R36
        I2F R18, R29
        @!P1 FMIN R21, R39, R10
        @!P1 FSETP.LE P0, R27, R23
        FMIN R17, R26, R13
        FFMA R23, R29, R38, R17
        F2I R10, R9
        IMIN R38, R35, R38
        FSETP.EQ P2, R34, R17
        SEL R29, R39, R36, P2
        FMUL R19, R28, R38
        @P3 BRA t8, j8
        ISUB R25, R29, R16
        DADD R8, R10, R38
        HADD2 R32, R38, R19
        ISETP.LT P2, R24, R13
        BRA   j8, j8
t8:
        FMAX R21, R12, R17
        FFMA R31, R34, R9, R29
j8:
        SHL R30, R36, R11
        @!P0 IADD R22, R38, R9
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
