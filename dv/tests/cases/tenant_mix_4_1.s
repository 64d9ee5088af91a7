; random instruction mix, seed 401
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
        SEL R33, R38, R28, P1
        FADD R12, R24, R14
        @P0 IMIN.U R14, R18, R26
        @P1 ST.S [R1+44], R25
        @P3 BRA t1, j1
        LD.S R14, [R1+4]
        IMAX R35, R19, R26
        HFMA2 R27, R11, R8, R24
        BRA   j1, j1
t1:
        IMAD R14, R37, R23, R29
        SHR R27, R38, R29
j1:
        LD.S R11, [R1+20]
        @P3 I2F R33, R8
        @!P2 FFMA R38, R9, R28, R16
        FADD R11, R37, R22
        IADD R19, R8, R32
        @P3 MOVI R29, 0x10e9f565
        OR R8, R23, R15
        MOVI R34, 0x2e84dfb5
        FMIN R20, R25, R8
        OR R14, R18, R17
        AND R9, R33, R26
        LD.S R21, [R1+12]
        XOR R27, R12, R8
        ST.S [R1+8], R20
        SEL R29, R37, R10, P2
        HMUL2 R11, R38, R9
        MOVI R17, 0xa0f44ece
        HMUL2 R39, R8, R33
        @P3 FMAX R31, R32, R12
        DFMA R36, R34, R14, R8
        @!P0 HMUL2 R11, R19, R22
        @!P0 SRA R37, R17, R25
        IMIN.U R20, R17, R23
        @!P2 SHL R15, R33, R23
        ISUB R27, R38, R26
        ISETP.GT P3, R24, R37
        IMUL R27, R17, R30
        FFMA R27, R36, R33, R32
        FSETP.GT P1, R23, R16
        I2F.U R29, R20
        IMAX.U R12, R25, R10
        MOVI R28, 0xac006e2d
        IMAX R30, R26, R8
        HMUL2 R9, R18, R31
        SHL R21, R32, R35
        MOVI R34, 0xf85c4b38
        IMAX R39, R17, R16
        IMAX.U R20, R9, R19
        SEL R37, R19, R22, P3
        HMUL2 R27, R16, R37
        OR R27, R20, R35
        MOV R11, R26
        FSETP.LE P2, R36, R21
        OR R21, R19, R10
        @P0 ISETP.GT P2, R20, R14
        SRA R33, R13, R39
        SHR R27, R37, R11
        FMUL R26, R28, R17
        @!P0 FFMA R36, R22, R28, R8
        SEL R11, R31, R35, P2
        MOVI R21, 0x6f03040a
        HMUL2 R39, R37, R36
        FFMA R23, R36, R8, R22
        @!P0 SHR R29, R26, R31
        FMAX R28, R17, R19
        I2F.U R11, R10
        FMAX R8, R29, R31
        @!P3 FMAX R17, R20, R29
        FFMA R27, R39, R28, R32
        @!P1 HMUL2 R25, R14, R11
        @!P0 FFMA R27, R16, R39, R34
        @P0 BRA t2, j2
        HMUL2 R20, R19, R38
        FMIN R32, R29, R25
        FMAX R9, R23, R14
        SEL R29, R22, R24, P1
        BRA   j2, j2
t2:
        IMAX.U R24, R18, R10
j2:
        @P2 DFMA R8, R18, R14, R38
        IMUL R10, R9, R13
        ISETP.GT P0, R13, R32
        LD.S R13, [R1+60]
        IMAX R32, R26, R20
        HADD2 R33, R16, R11
        I2F.U R26, R20
        SEL R18, R26, R29, P3
        HFMA2 R37, R30, R15, R8
        I2F R17, R21
        FMUL R30, R27, R39
        SEL R10, R23, R12, P1
        @!P3 SRA R35, R14, R38
        MOVI R33, 0xfb7574d2
        SEL R36, R28, R23, P0
        I2F R18, R35
        FFMA R27, R21, R34, R17
        SHR R25, R34, R36
        @!P3 XOR R16, R14, R20
        SEL R8, R29, R34, P3
        SHL R18, R16, R12
        HFMA2 R17, R33, R16, R36
        @P1 BRA t3, j3
        ISUB R20, R20, R8
        ST.S [R1+32], R32
        FFMA R8, R34, R38, R11
        BRA   j3, j3
t3:
        IMUL R22, R39, R24
        IADD R21, R31, R19
        HFMA2 R14, R14, R35, R25
        IMAD R37, R15, R16, R39
j3:
        IMAD R9, R18, R31, R25
        ISETP.LT.U P3, R14, R31
        @P1 BRA t4, j4
        FFMA R30, R30, R32, R26
        FMIN R29, R17, R16
        FMIN R16, R23, R37
        BRA   j4, j4
t4:
        FMIN R19, R30, R37
        SEL R22, R30, R26, P3
        F2I.U R26, R38
j4:
        @!P0 MOV R14, R22
        @P0 SEL R17, R34, R13, P1
        ISETP.GT P3, R32, R14
        ISETP.EQ.U P3, R36, R30
        XOR R9, R8, R17
        @P2 ST.S [R1+20], R34
        ISETP.GT P2, R36, R14
        FADD R10, R35, R11
        @P2 DFMA R30, R34, R18, R10
        @P0 AND R10, R28, R17
        IMIN.U R25, R25, R11
        IMAD R25, R30, R17, R35
        @!P2 DMUL R8, R16, R12
        HFMA2 R39, R19, R37, R18
        FFMA R12, R21, R38, R31
        @!P0 MOV R34, R8
        SHR R16, R35, R28
        HFMA2 R25, R24, R18, R37
        ISETP.LE P1, R21, R17
        @!P3 HFMA2 R38, R33, R37, R19
        @P3 AND R31, R25, R32
        @P1 IMAX.U R35, R31, R13
        @P3 IMAX R34, R32, R31
        FADD R34, R15, R17
        IMIN R29, R15, R34
        @!P0 HFMA2 R14, R38, R28, R28
        DMUL R18, R14, R24
        @!P3 FMUL R8, R22, R33
        @P2 BRA t5, j5
        DADD R10, R36, R8
        IMAX R14, R35, R15
        BRA   j5, j5
t5:
        IMUL R13, R31, R23
        IMAX.U R13, R36, R16
        SEL R9, R26, R26, P2
        SRA R20, R16, R25
j5:
        IMIN.U R34, R13, R34
        SEL R23, R32, R30, P1
        HFMA2 R36, R28, R18, R31
        FFMA R25, R37, R25, R28
        XOR R38, R15, R26
        @!P3 AND R26, R26, R19
        @!P2 FFMA R38, R19, R13, R14
        @P1 IADD R35, R13, R18
        IMAX R13, R37, R30
        HMUL2 R31, R26, R34
        FFMA R35, R18, R12, R39
        FMIN R12, R37, R11
        MOVI R25, 0x45b6b8e3
        @P2 IMIN R9, R27, R18
        IMAX R18, R39, R15
        @P1 DFMA R24, R18, R34, R36
        FSETP.LT P1, R35, R33
        F2I R38, R34
        FSETP.NE P3, R24, R34
        @P2 HFMA2 R29, R37, R29, R24
        IMAD R32, R24, R14, R15
        SHR R28, R12, R24
        SEL R13, R12, R36, P1
        @P1 HADD2 R11, R21, R15
        DADD R28, R38, R24
        SHR R37, R24, R32
        FSETP.GE P1, R10, R26
        @P3 BRA t6, j6
        IMAX.U R14, R8, R33
        IMAD R38, R22, R23, R22
        FADD R38, R23, R37
        BRA   j6, j6
t6:
        AND R27, R19, R30
        DADD R22, R8, R28
        DADD R14, R10, R38
j6:
        @P1 I2F.U R19, R39
        @!P1 MOVI R22, 0x210fab20
        I2F.U R28, R16
        FMUL R27, R23, R22
        @P2 IMAX.U R19, R22, R9
        I2F.U R30, R39
        FMIN R11, R9, R10
        SEL R14, R39, R32, P0
        @!P1 IMIN.U R29, R11, R15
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
