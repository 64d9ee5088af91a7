; random instruction mix, seed 201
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
        SHR R28, R38, R25
        IMAD R38, R11, R22, R21
        ISUB R23, R25, R19
        FSETP.GE P3, R26, R39
        HFMA2 R32, R20, R9, R34
        @P2 AND R16, R23, R8
        HMUL2 R25, R29, R20
        @!P3 HFMA2 R8, R12, R31, R19
        IMAX R31, R39, R36
        @P1 BRA t1, j1
        IMAD R19, R33, R37, R23
        FMUL R23, R23, R19
        LD.S R12, [R1+4]
        HFMA2 R32, R18, R27, R30
        BRA   j1, j1
t1:
        ISETP.GT.U P3, R18, R11
        IADD R15, R21, R29
        SRA R35, R9, R8
        DFMA R28, R20, R26, R10
j1:
        IADD R9, R13, R20
        XOR R31, R38, R18
        @P3 FADD R17, R19, R13
        SEL R22, R26, R24, P0
        DADD R26, R28, R22
        @P2 HFMA2 R27, R19, R14, R32
        FFMA R27, R31, R11, R23
        @!P0 XOR R35, R11, R17
        IADD R36, R31, R15
        @P1 DADD R38, R28, R22
        FMAX R28, R24, R32
        ISETP.LE P0, R36, R17
        @P3 FADD R24, R27, R9
        SRA R18, R31, R18
        HFMA2 R17, R18, R13, R31
        DFMA R12, R16, R14, R18
        MOVI R12, 0x52580d96
        FFMA R18, R33, R27, R35
        @P0 BRA t2, j2
        HADD2 R15, R37, R14
        IADD R15, R22, R29
        FADD R12, R37, R33
        F2I.U R39, R26
        BRA   j2, j2
t2:
        FMIN R28, R10, R10
        MOV R12, R39
j2:
        @P0 BRA t3, j3
        IMAX R10, R9, R35
        ST.S [R1+44], R28
        BRA   j3, j3
t3:
        IADD R21, R21, R26
j3:
        FSETP.NE P3, R39, R38
        IMAD R19, R38, R25, R38
        F2I R14, R17
        DADD R18, R28, R34
        IMAX.U R16, R32, R34
        MOVI R25, 0x20371bed
        IMIN.U R10, R9, R22
        SRA R16, R31, R17
        @P3 BRA t4, j4
        DMUL R28, R24, R32
        HADD2 R11, R26, R37
        DADD R14, R32, R34
        BRA   j4, j4
t4:
        IMAX R39, R38, R10
        FSETP.NE P3, R25, R19
        DADD R16, R32, R12
j4:
        FSETP.NE P3, R31, R26
        FSETP.EQ P3, R28, R31
        @P1 BRA t5, j5
        IADD R35, R17, R15
        SEL R21, R8, R38, P3
        HADD2 R23, R10, R14
        ISETP.GE P3, R38, R38
        BRA   j5, j5
t5:
        IMAD R22, R38, R24, R19
        IMAD R24, R10, R20, R19
        FADD R30, R37, R14
        SRA R32, R11, R28
j5:
        HMUL2 R21, R19, R11
        @P0 BRA t6, j6
        IMIN.U R29, R25, R30
        BRA   j6, j6
t6:
        F2I R39, R36
j6:
        IMIN.U R38, R8, R26
        @P3 DFMA R18, R8, R34, R30
        @!P3 LD.S R32, [R1+24]
        HMUL2 R21, R20, R11
        @P2 HMUL2 R9, R34, R19
        IMAX R26, R24, R33
        FMAX R8, R31, R30
        @!P2 MOVI R14, 0x4a8a5aed
        IMAX R21, R23, R38
        HADD2 R32, R20, R11
        ISUB R35, R20, R33
        FMIN R34, R36, R13
        @P1 BRA t7, j7
        HADD2 R16, R30, R21
        ISUB R8, R27, R27
        IMAX.U R27, R18, R35
        BRA   j7, j7
t7:
        I2F.U R28, R30
j7:
        OR R15, R20, R34
        @!P0 ISUB R26, R13, R25
        @P1 ISUB R17, R35, R27
        @!P3 FMAX R11, R22, R37
        SEL R32, R36, R27, P2
        @!P2 MOV R32, R13
        DMUL R26, R20, R32
        @P0 FMAX R11, R21, R13
        @!P3 FFMA R33, R38, R8, R31
        I2F.U R23, R14
        MOVI R11, 0x60661d8a
        @!P2 SRA R12, R34, R21
        @P3 HMUL2 R24, R13, R35
        FFMA R35, R12, R27, R16
        MOVI R28, 0x14b0a0c1
        IMIN.U R29, R15, R15
        MOVI R27, 0xa05f1fec
        XOR R15, R17, R13
        LD.S R37, [R1+32]
        @!P1 ISETP.GT P3, R17, R10
        @!P2 AND R38, R24, R21
        FMAX R37, R23, R38
        @P2 FFMA R26, R8, R29, R34
        ST.S [R1+52], R20
        SHR R25, R15, R12
        FFMA R16, R21, R22, R34
        IMIN R8, R14, R31
        SRA R23, R15, R18
        FADD R32, R23, R39
        @P0 F2I R25, R19
        @P3 MOV R38, R31
        IMIN R35, R38, R8
        IMAX.U R37, R24, R39
        AND R27, R21, R39
        HADD2 R38, R10, R21
        I2F R8, R21
        HMUL2 R39, R27, R31
        @!P2 SEL R36, R15, R14, P1
        @P2 FMIN R14, R9, R12
        @P3 BRA t8, j8
        ST.S [R1+8], R24
        SRA R24, R39, R12
        DMUL R24, R12, R24
        MOVI R25, 0x132a3925
        BRA   j8, j8
t8:
        ST.S [R1+4], R24
        XOR R39, R23, R18
        HFMA2 R27, R35, R15, R26
j8:
        IMAX.U R39, R20, R34
        HMUL2 R39, R29, R30
        LD.S R16, [R1+24]
        FADD R29, R38, R19
        @!P3 SRA R23, R11, R9
        ST.S [R1+24], R32
        @!P2 ST.S [R1+16], R34
        OR R32, R10, R28
        SRA R9, R21, R15
        FSETP.LE P3, R29, R30
        HMUL2 R38, R35, R19
        @!P3 SRA R25, R30, R14
        FMUL R19, R15, R25
        SRA R26, R20, R29
        LD.S R21, [R1+48]
        @P1 HADD2 R15, R14, R38
        SHL R19, R21, R10
        IMAD R33, R33, R16, R25
        @P1 DFMA R38, R14, R22, R38
        OR R32, R12, R29
        ST.S [R1+8], R32
        @P3 AND R25, R15, R21
        F2I R37, R20
        IMAX R9, R34, R30
        SHR R8, R34, R15
        FMIN R37, R11, R39
        @P2 ISUB R37, R9, R21
        FSETP.GT P0, R31, R18
        @P1 MOV R22, R38
        AND R32, R18, R25
        SHL R28, R17, R18
        IMUL R34, R32, R33
        @P2 OR R39, R32, R24
        @P3 IMAX.U R34, R27, R12
        HFMA2 R28, R11, R33, R20
        @P1 SHR R13, R8, R24
        XOR R27, R37, R15
        F2I R19, R38
        @P2 FMAX R12, R18, R9
        @!P2 F2I.U R12, R21
        XOR R20, R9, R19
        SEL R35, R35, R15, P3
        @!P2 SRA R11, R24, R8
        SEL R35, R18, R39, P0
        HADD2 R37, R24, R30
        XOR R27, R21, R37
        IMAD R34, R35, R20, R14
        ISETP.NE.U P2, R16, R39
        @P3 BRA t9, j9
        XOR R24, R28, R21
        IMIN R22, R9, R31
        BRA   j9, j9
t9:
        FMAX R12, R12, R23
        SEL R23, R23, R8, P3
        FFMA R21, R27, R20, R23
        SEL R8, R22, R32, P2
j9:
        IMAX.U R21, R21, R36
        @P3 BRA t10, j10
        FADD R21, R30, R21
        SRA R15, R10, R31
        FADD R8, R33, R11
        BRA   j10, j10
t10:
        F2I R16, R32
        LD.S R37, [R1+60]
        HFMA2 R38, R13, R24, R39
        IMAX.U R25, R19, R20
j10:
        @!P3 OR R12, R27, R24
        XOR R9, R15, R8
        IADD R12, R33, R35
        IMAD R36, R33, R8, R23
        @P0 MOVI R30, 0xbaf5d52f
        @!P0 MOVI R36, 0xe51d5189
        HMUL2 R30, R31, R15
        HADD2 R38, R9, R39
        MOVI R28, 0x9c32b6b9
        @P3 DMUL R12, R36, R22
        IMUL R24, R12, R31
        I2F.U R15, R11
        HADD2 R39, R33, R26
        HFMA2 R11, R31, R16, R32
        @P1 BRA t11, j11
        FMUL R31, R26, R27
        BRA   j11, j11
t11:
        IMIN R13, R8, R37
        SEL R21, R38, R18, P0
        IMAD R20, R26, R30, R15
        SEL R26, R21, R13, P1
j11:
        ST.S [R1+36], R15
        FFMA R17, R36, R16, R8
        IMAX.U R16, R36, R19
        LD.S R36, [R1+60]
        FMUL R22, R38, R27
        FADD R10, R11, R10
        MOVI R23, 0x2ae0e49d
        AND R32, R8, R29
        @!P3 MOVI R20, 0x13d2ba57
        FSETP.EQ P2, R18, R17
        LD.S R32, [R1+48]
        FFMA R21, R39, R18, R9
        IMAX.U R18, R17, R33
        IMAX R25, R39, R35
        @!P2 FMUL R13, R34, R31
        XOR R35, R19, R38
        MOVI R19, 0x51cad523
        IMAD R8, R25, R26, R19
        FMIN R38, R32, R38
        SEL R23, R29, R13, P2
        ISUB R31, R17, R8
        I2F.U R25, R14
        @P1 FADD R30, R27, R27
        ISUB R23, R34, R26
        FADD R27, R39, R9
        HADD2 R18, R12, R21
        @P0 SEL R23, R35, R14, P1
        SRA R13, R30, R14
        @!P3 ISETP.GT.U P3, R30, R35
        FMIN R12, R18, R16
        AND R13, R19, R13
        @P0 FADD R13, R22, R14
        ISETP.GE.U P0, R14, R29
        FFMA R17, R23, R36, R21
        ST.S [R1+56], R25
        DFMA R36, R30, R32, R8
        FMIN R24, R31, R38
        @P3 ISETP.EQ P2, R38, R26
        IMAD R8, R34, R20, R24
        @!P2 IMIN R26, R19, R28
        DFMA R14, R20, R34, R28
        IMIN R25, R16, R14
        MOVI R31, 0x541c1ec2
        FMUL R38, R13, R34
        @P0 ISETP.NE.U P0, R26, R28
        @!P3 HADD2 R18, R36, R21
        @P1 BRA t12, j12
        I2F.U R25, R25
        FFMA R31, R24, R24, R27
        FADD R37, R13, R18
        ST.S [R1+20], R17
        BRA   j12, j12
t12:
        HADD2 R11, R30, R23
        F2I R24, R23
        SEL R11, R35, R9, P3
        HFMA2 R20, R37, R26, R10
j12:
        @P1 LD.S R23, [R1+16]
        @P2 OR R39, R22, R26
        ISUB R27, R15, R17
        FADD R33, R35, R33
        HMUL2 R19, R37, R29
        IMUL R32, R39, R28
        @P0 BRA t13, j13
        FFMA R37, R23, R31, R22
        SRA R38, R35, R35
        IMUL R21, R9, R28
        IMAX.U R15, R26, R11
        BRA   j13, j13
t13:
        ST.S [R1+60], R32
        XOR R17, R8, R15
        ISETP.EQ.U P0, R20, R28
        SHL R20, R38, R18
j13:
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
