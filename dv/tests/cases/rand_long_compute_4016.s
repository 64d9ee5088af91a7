; random kernels, full-compute, seed 4016
c0_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 80
        IMUL  R3, R0, R7
        LD.G0 R12, [R3+0]
        LD.G0 R13, [R3+4]
        LD.G0 R14, [R3+8]
        LD.G0 R15, [R3+12]
        LD.G0 R16, [R3+16]
        LD.G0 R17, [R3+20]
        LD.G0 R18, [R3+24]
        LD.G0 R19, [R3+28]
        LD.G0 R20, [R3+32]
        LD.G0 R21, [R3+36]
        LD.G0 R22, [R3+40]
        LD.G0 R23, [R3+44]
        LD.G0 R24, [R3+48]
        LD.G0 R25, [R3+52]
        LD.G0 R26, [R3+56]
        LD.G0 R27, [R3+60]
        LD.G0 R28, [R3+64]
        LD.G0 R29, [R3+68]
        LD.G0 R30, [R3+72]
        LD.G0 R31, [R3+76]
        MOVI  R7, 32
        IMUL  R3, R0, R7
        MOVI  R7, 4
        IMUL  R4, R0, R7
        MOVI  R7, 7
        AND   R5, R1, R7
        MOVI  R7, 32
        IMAD  R5, R11, R7, R5
        MOVI  R7, 2
        SHL   R5, R5, R7
        MOVI  R7, 2048
        IADD  R6, R5, R7
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        MOVI  R7, 17
        ISETP.GE P1, R1, R7
        MOVI  R7, 1
        ISETP.GT P2, R1, R7
        MOVI  R7, 9
        ISETP.LT P3, R1, R7
        FFMA R27, R12, R27, R18
        @P2 IMIN R23, R14, R23
        @!P3 ST.G2 [R3+24], R24
        LD.G2 R23, [R3+8]
        FFMA R24, R20, R12, R25
        FSETP.GE P0, R18, R19
        @P0 LD.G2 R28, [R3+0]
        @P0 FMAX R27, R23, R25
        MOVI  R7, 30
        ISETP.NE P2, R1, R7
        @!P0 BRA c0_t1, c0_j2
        ST.S [R4+512], R21
        @P1 BRA c0_t3, c0_j4
        XOR R22, R24, R31
        ST.G2 [R3+8], R12
        @P0 BRA c0_t5, c0_j6
        FMUL R27, R29, R18
        IMIN R16, R13, R20
        ST.S [R4+0], R14
        F2I R28, R29
        @!P1 LD.S R26, [R4+1536]
        ISETP.LE.U P2, R20, R13
        SRA R22, R25, R30
        BRA   c0_j6, c0_j6
c0_t5:
        MOVI R22, 0x00000001
        FSETP.GT P3, R20, R21
        MOV R28, R29
        @P0 ST.G2 [R3+8], R18
        SEL R31, R25, R19, P3
c0_j6:
        BRA   c0_j4, c0_j4
c0_t3:
        OR R29, R30, R22
        @P3 LD.S R31, [R4+1536]
c0_j4:
        BRA   c0_j2, c0_j2
c0_t1:
        DMUL R24, R16, R22
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c0_l7:
        XOR R27, R23, R20
        ISETP.LE P2, R15, R19
        @P3 BRA c0_t9, c0_j10
        @P1 LD.G2 R27, [R3+16]
        BRA   c0_j10, c0_j10
c0_t9:
        HFMA2 R26, R18, R27, R14
        MOVI  R7, 26
        ISETP.GT P0, R1, R7
        I2F R25, R12
        ISETP.NE P2, R19, R12
        MOVI  R7, 29
        ISETP.NE P2, R1, R7
        @!P2 DMUL R26, R24, R26
c0_j10:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l7, c0_e8
c0_e8:
c0_j2:
        ST.S  [R4+0], R22
        BAR   1, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R27, [R11+0]
        BAR   2, 128
        BAR   5, 160
        HMUL2 R27, R21, R25
        @!P3 BRA c0_t11, c0_j12
        FSETP.LE P1, R16, R12
        LD.G2 R27, [R3+24]
        ISETP.NE P2, R12, R18
        IMUL R29, R27, R15
        EXIT
        MOVI R21, 0x3c003c00
        MOVI  R7, 28
        ISETP.LE P0, R1, R7
        BRA   c0_j12, c0_j12
c0_t11:
        IMAD R27, R29, R23, R29
        MOVI  R7, 24
        ISETP.NE P2, R1, R7
c0_j12:
        LD.G2 R26, [R3+24]
        SRA R31, R13, R17
        DMUL R26, R24, R26
        AND R25, R30, R20
        HADD2 R26, R24, R14
        @P1 DADD R26, R20, R20
        FMAX R21, R19, R13
        @!P1 BRA c0_t13, c0_j14
        FMIN R31, R13, R14
        @P0 ISUB R31, R17, R23
        I2F.U R27, R30
        FSETP.EQ P1, R18, R13
        @!P3 FMIN R22, R28, R15
        BRA   c0_j14, c0_j14
c0_t13:
        @!P0 BRA c0_t15, c0_j16
        @!P0 DFMA R30, R30, R12, R28
        DFMA R22, R22, R28, R18
        FMAX R24, R14, R28
        @!P2 BRA c0_t17, c0_j18
        SEL R22, R29, R12, P1
        BRA   c0_j18, c0_j18
c0_t17:
        @!P1 SHL R24, R25, R24
        FFMA R24, R16, R31, R31
c0_j18:
        BRA   c0_j16, c0_j16
c0_t15:
        LD.S R29, [R4+512]
        F2I.U R26, R16
        @P0 ST.S [R4+1024], R23
        HFMA2 R28, R22, R31, R21
        @P2 ST.G2 [R3+0], R22
        MOVI  R7, 13
        ISETP.NE P1, R1, R7
        EXIT
        ISETP.EQ.U P1, R17, R20
c0_j16:
c0_j14:
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+512], R13
        ST.G1 [R11+1024], R14
        ST.G1 [R11+1536], R15
        ST.G1 [R11+2048], R16
        ST.G1 [R11+2560], R17
        ST.G1 [R11+3072], R18
        ST.G1 [R11+3584], R19
        ST.G1 [R11+4096], R20
        ST.G1 [R11+4608], R21
        ST.G1 [R11+5120], R22
        ST.G1 [R11+5632], R23
        ST.G1 [R11+6144], R24
        ST.G1 [R11+6656], R25
        ST.G1 [R11+7168], R26
        ST.G1 [R11+7680], R27
        ST.G1 [R11+8192], R28
        ST.G1 [R11+8704], R29
        ST.G1 [R11+9216], R30
        ST.G1 [R11+9728], R31
        EXIT
c1_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 48
        IMUL  R3, R0, R7
        LD.G0 R12, [R3+0]
        LD.G0 R13, [R3+4]
        LD.G0 R14, [R3+8]
        LD.G0 R15, [R3+12]
        LD.G0 R16, [R3+16]
        LD.G0 R17, [R3+20]
        LD.G0 R18, [R3+24]
        LD.G0 R19, [R3+28]
        LD.G0 R20, [R3+32]
        LD.G0 R21, [R3+36]
        LD.G0 R22, [R3+40]
        LD.G0 R23, [R3+44]
        MOVI  R7, 4
        IMUL  R3, R0, R7
        MOVI  R7, 4
        IMUL  R4, R0, R7
        MOVI  R7, 7
        AND   R5, R1, R7
        MOVI  R7, 32
        IMAD  R5, R11, R7, R5
        MOVI  R7, 2
        SHL   R5, R5, R7
        MOVI  R7, 768
        IADD  R6, R5, R7
        MOVI  R7, 16
        ISETP.NE P0, R1, R7
        FSETP.NE P1, R16, R14
        MOVI  R7, 10
        ISETP.NE P2, R1, R7
        MOVI  R7, 22
        ISETP.GT P3, R1, R7
        @P0 BRA c1_t1, c1_j2
        @P3 BRA c1_t3, c1_j4
        ST.G2 [R3+1152], R21
        ST.G2 [R3+0], R16
        XOR R21, R22, R23
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l5:
        ISETP.NE.U P0, R15, R12
        DFMA R20, R16, R20, R22
        FMUL R20, R13, R13
        ST.S [R4+0], R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l5, c1_e6
c1_e6:
        BRA   c1_j4, c1_j4
c1_t3:
        MOVI  R7, 29
        ISETP.LT P0, R1, R7
c1_j4:
        BRA   c1_j2, c1_j2
c1_t1:
        @!P0 BRA c1_t7, c1_j8
        LD.G2 R22, [R3+768]
        ST.G2 [R3+0], R21
        IMAX.U R17, R12, R15
        FFMA R22, R23, R20, R16
        @P2 FMAX R18, R21, R19
        @!P1 FMUL R21, R14, R12
        BRA   c1_j8, c1_j8
c1_t7:
        ATOM.S.MAX.U R21, [R6+64], R1
        LD.G2 R18, [R3+384]
        @!P0 BRA c1_t9, c1_j10
        ST.G2 [R3+768], R18
        MOVI R18, 0x7fc00000
        ISETP.LE P0, R16, R12
        AND R22, R19, R15
        ISETP.NE P1, R13, R15
        MOVI  R7, 0
        ISETP.EQ P1, R1, R7
        BRA   c1_j10, c1_j10
c1_t9:
        ISETP.GT.U P1, R17, R15
        ST.S [R4+192], R13
        FMAX R21, R15, R16
        @!P0 IMAX.U R20, R17, R16
c1_j10:
c1_j8:
c1_j2:
        ST.S  [R4+576], R13
        BAR   0, 0
        LD.S  R21, [R4+576]
        BAR   1, 0
        DADD R22, R16, R18
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l11:
        DADD R12, R12, R14
        ST.S [R4+0], R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        ST.G2 [R3+0], R19
        OR R19, R23, R20
        MOVI  R7, 20
        ISETP.EQ P3, R1, R7
        DADD R20, R22, R12
        IMIN.U R18, R18, R20
        @!P1 BRA c1_t13, c1_j14
        SEL R19, R13, R20, P3
        LD.S R20, [R4+192]
        MOVI R15, 0xff800000
        BRA   c1_j14, c1_j14
c1_t13:
        FMAX R13, R12, R17
c1_j14:
        ISETP.GE.U P0, R15, R13
        ST.S  [R4+384], R18
        BAR   0, 0
        LD.S  R20, [R4+384]
        BAR   1, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t15, c1_j16
        @P3 IMAX.U R22, R13, R23
        BRA   c1_j16, c1_j16
c1_t15:
        DMUL R22, R20, R22
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t17, c1_j18
        @P3 I2F R17, R12
        BRA   c1_j18, c1_j18
c1_t17:
        MOVI R19, 0x7fffffff
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t19, c1_j20
        @P0 SHL R23, R13, R16
        BRA   c1_j20, c1_j20
c1_t19:
        ISUB R22, R23, R23
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t21, c1_j22
        @!P3 FMIN R21, R22, R12
        BRA   c1_j22, c1_j22
c1_t21:
        SHL R20, R22, R22
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t23, c1_j24
        HMUL2 R18, R21, R16
        BRA   c1_j24, c1_j24
c1_t23:
        DFMA R20, R14, R18, R12
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t25, c1_j26
        @P2 DMUL R20, R16, R16
        BRA   c1_j26, c1_j26
c1_t25:
        DFMA R20, R22, R22, R16
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t27, c1_j28
        MOV R14, R17
        BRA   c1_j28, c1_j28
c1_t27:
        FMUL R17, R16, R13
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t29, c1_j30
        DFMA R18, R16, R14, R20
        BRA   c1_j30, c1_j30
c1_t29:
        @!P0 FFMA R21, R14, R17, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t31, c1_j32
        MOVI R20, 0x7f800000
        BRA   c1_j32, c1_j32
c1_t31:
        HFMA2 R18, R21, R19, R12
        IMAX.U R20, R16, R20
c1_j32:
        @P3 IMIN.U R16, R14, R13
c1_j30:
        MOVI R17, 0x00000000
c1_j28:
        FMIN R17, R17, R17
c1_j26:
        FFMA R19, R15, R22, R14
c1_j24:
        IMAX R23, R21, R15
c1_j22:
        @!P0 F2I.U R23, R18
c1_j20:
        HADD2 R19, R14, R14
c1_j18:
        IMIN.U R18, R22, R22
c1_j16:
        XOR R20, R23, R18
        FSETP.EQ P0, R17, R15
        MOVI  R7, 24
        ISETP.NE P1, R1, R7
        ISETP.LT P0, R12, R15
        ISETP.LE P3, R13, R15
        OR R23, R17, R12
        HFMA2 R23, R17, R13, R12
        FSETP.GE P1, R14, R12
        @P3 DADD R20, R18, R18
        ISETP.EQ.U P3, R16, R16
        MOVI  R7, 14
        ISETP.LE P0, R1, R7
        FMIN R22, R13, R23
        @!P2 HADD2 R20, R19, R14
        DMUL R20, R14, R20
        FMUL R23, R18, R21
        SEL R19, R20, R12, P1
        ISETP.EQ P1, R17, R14
        MOVI R14, 0x80000000
        ISETP.NE P3, R14, R15
        I2F R20, R19
        IMAD R18, R22, R16, R12
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+192], R13
        ST.G1 [R11+384], R14
        ST.G1 [R11+576], R15
        ST.G1 [R11+768], R16
        ST.G1 [R11+960], R17
        ST.G1 [R11+1152], R18
        ST.G1 [R11+1344], R19
        ST.G1 [R11+1536], R20
        ST.G1 [R11+1728], R21
        ST.G1 [R11+1920], R22
        ST.G1 [R11+2112], R23
        EXIT
c2_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 48
        IMUL  R3, R0, R7
        LD.G0 R12, [R3+0]
        LD.G0 R13, [R3+4]
        LD.G0 R14, [R3+8]
        LD.G0 R15, [R3+12]
        LD.G0 R16, [R3+16]
        LD.G0 R17, [R3+20]
        LD.G0 R18, [R3+24]
        LD.G0 R19, [R3+28]
        LD.G0 R20, [R3+32]
        LD.G0 R21, [R3+36]
        LD.G0 R22, [R3+40]
        LD.G0 R23, [R3+44]
        MOVI  R7, 80
        IMUL  R3, R0, R7
        MOVI  R7, 4
        IMUL  R4, R0, R7
        MOVI  R7, 7
        AND   R5, R1, R7
        MOVI  R7, 32
        IMAD  R5, R11, R7, R5
        MOVI  R7, 2
        SHL   R5, R5, R7
        MOVI  R7, 1536
        IADD  R6, R5, R7
        FSETP.NE P0, R12, R16
        MOVI  R7, 20
        ISETP.GE P1, R1, R7
        FSETP.GT P2, R14, R13
        MOVI  R7, 21
        ISETP.LT P3, R1, R7
        FMIN R18, R19, R20
        @!P2 HMUL2 R23, R18, R20
        @!P2 ST.G2 [R3+20], R20
        MOVI  R7, 11
        ISETP.LE P0, R1, R7
        MUFU.COS R22, R21
        ST.G2 [R3+20], R20
        @P1 FADD R18, R23, R22
        @P0 BRA c2_t1, c2_j2
        @P2 BRA c2_t3, c2_j4
        @!P1 BRA c2_t5, c2_j6
        HMUL2 R19, R19, R17
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l7:
        HMUL2 R19, R17, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l7, c2_e8
c2_e8:
        BRA   c2_j6, c2_j6
c2_t5:
        FADD R23, R19, R19
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l9:
        IMIN.U R15, R12, R14
        @!P2 LD.S R23, [R4+0]
        ST.G2 [R3+0], R20
        DADD R18, R22, R20
        MOVI  R7, 9
        ISETP.GE P2, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l9, c2_e10
c2_e10:
c2_j6:
        BRA   c2_j4, c2_j4
c2_t3:
        IADD R20, R18, R18
        @P3 BRA c2_t11, c2_j12
        DADD R22, R20, R20
        FADD R19, R23, R13
        FMUL R21, R14, R22
        @!P3 ST.G2 [R3+40], R16
        FMIN R22, R14, R23
        BRA   c2_j12, c2_j12
c2_t11:
        @P2 DFMA R22, R20, R20, R16
        F2I.U R19, R23
        LD.S R19, [R4+0]
        @P1 SHL R19, R18, R18
        MOVI  R7, 0
        ISETP.LT P1, R1, R7
        @P1 FADD R21, R23, R16
        @P0 LD.G2 R23, [R3+0]
        MOVI  R7, 26
        ISETP.LT P0, R1, R7
c2_j12:
c2_j4:
        BRA   c2_j2, c2_j2
c2_t1:
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c2_l13:
        @P1 F2I R12, R12
        @P3 BRA c2_t15, c2_j16
        ST.S [R4+768], R14
        I2F R15, R17
        ST.G2 [R3+60], R21
        MUFU.RCP R20, R18
        BRA   c2_j16, c2_j16
c2_t15:
        @!P3 FFMA R21, R19, R23, R13
        ST.G2 [R3+40], R20
        @!P1 IMIN.U R20, R21, R18
c2_j16:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
c2_j2:
        ST.S  [R4+1152], R23
        BAR   2, 0
        LD.S  R21, [R4+1152]
        BAR   3, 0
        @!P2 BRA c2_t17, c2_j18
        @!P2 AND R22, R16, R12
        MOVI  R7, 30
        ISETP.LT P1, R1, R7
        SEL R19, R21, R14, P0
        MOVI  R7, 31
        ISETP.LT P2, R1, R7
        @P0 XOR R21, R22, R20
        ISETP.EQ.U P1, R17, R13
        @P0 MUFU.RCP R23, R12
        BRA   c2_j18, c2_j18
c2_t17:
        DFMA R18, R22, R16, R16
        @P2 BRA c2_t19, c2_j20
        @!P1 BRA c2_t21, c2_j22
        ISETP.NE.U P3, R12, R15
        HADD2 R21, R16, R17
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c2_l23:
        @!P0 AND R13, R13, R17
        LD.S R23, [R4+768]
        F2I.U R20, R22
        ST.G2 [R3+20], R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l23, c2_e24
c2_e24:
        BRA   c2_j22, c2_j22
c2_t21:
        DADD R18, R20, R18
c2_j22:
        BRA   c2_j20, c2_j20
c2_t19:
        LD.S R22, [R4+384]
        @P0 BRA c2_t25, c2_j26
        ATOM.S.MIN R19, [R6+0], R1
        HFMA2 R20, R15, R20, R20
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c2_l27:
        FSETP.GE P1, R17, R17
        @P3 ST.G2 [R3+20], R14
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l27, c2_e28
c2_e28:
        BRA   c2_j26, c2_j26
c2_t25:
        @!P2 IMIN.U R19, R14, R21
        DFMA R22, R16, R22, R16
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l29:
        IMAX.U R23, R14, R20
        IMIN R20, R12, R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l29, c2_e30
c2_e30:
c2_j26:
c2_j20:
c2_j18:
        ST.S  [R4+0], R20
        BAR   5, 96
        LD.S  R19, [R4+0]
        BAR   6, 96
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t31, c2_j32
        FMIN R21, R15, R20
        BRA   c2_j32, c2_j32
c2_t31:
        IMUL R15, R15, R15
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t33, c2_j34
        @P1 IMAX R18, R23, R15
        BRA   c2_j34, c2_j34
c2_t33:
        IMAD R19, R15, R12, R19
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t35, c2_j36
        FMAX R19, R15, R18
        BRA   c2_j36, c2_j36
c2_t35:
        MUFU.RCP R20, R14
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t37, c2_j38
        @!P3 FFMA R21, R13, R22, R20
        BRA   c2_j38, c2_j38
c2_t37:
        @!P1 FMIN R15, R14, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t39, c2_j40
        @!P1 FMUL R21, R20, R14
        BRA   c2_j40, c2_j40
c2_t39:
        @P1 OR R20, R17, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t41, c2_j42
        @P2 HADD2 R19, R23, R13
        BRA   c2_j42, c2_j42
c2_t41:
        @P0 MUFU.RSQ R22, R12
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t43, c2_j44
        SHR R20, R19, R18
        BRA   c2_j44, c2_j44
c2_t43:
        IMAD R21, R16, R23, R20
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t45, c2_j46
        @!P0 MOVI R21, 0xffffffff
        BRA   c2_j46, c2_j46
c2_t45:
        SHR R17, R13, R15
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t47, c2_j48
        DMUL R20, R16, R22
        BRA   c2_j48, c2_j48
c2_t47:
        @P1 FMAX R21, R22, R19
        IMIN.U R22, R15, R12
c2_j48:
        XOR R22, R22, R18
c2_j46:
        MOVI R17, 0x00000000
c2_j44:
        FFMA R21, R15, R18, R16
c2_j42:
        @!P3 IMAD R20, R19, R19, R14
c2_j40:
        DMUL R16, R16, R14
c2_j38:
        FADD R23, R20, R15
c2_j36:
        @P1 HMUL2 R18, R20, R16
c2_j34:
        IMUL R19, R18, R22
c2_j32:
        MOVI  R7, 24
        ISETP.NE P0, R1, R7
        SEL R21, R22, R18, P0
        FMIN R22, R16, R18
        SEL R23, R21, R13, P2
        MOV R20, R21
        ISETP.EQ P3, R14, R17
        @P1 HMUL2 R22, R18, R23
        IADD R20, R18, R19
        MOVI  R7, 31
        ISETP.EQ P0, R1, R7
        @P3 IADD R20, R20, R20
        DFMA R12, R16, R12, R16
        FFMA R23, R14, R18, R18
        @P1 LD.G2 R21, [R3+60]
        ISETP.GT P3, R17, R13
        FFMA R21, R12, R12, R23
        @!P0 DMUL R22, R12, R22
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c2_l49:
        @P3 BRA c2_t51, c2_j52
        @!P0 DADD R16, R16, R14
        @P1 IADD R21, R22, R14
        @P0 FFMA R22, R15, R21, R14
        FFMA R21, R13, R15, R15
        DADD R22, R12, R22
        EXIT
        BRA   c2_j52, c2_j52
c2_t51:
        MOVI  R7, 25
        ISETP.GE P0, R1, R7
        MUFU.COS R21, R12
        @P3 IMAD R20, R15, R16, R21
        SRA R19, R23, R20
        EXIT
c2_j52:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l49, c2_e50
c2_e50:
        XOR R21, R13, R13
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+384], R13
        ST.G1 [R11+768], R14
        ST.G1 [R11+1152], R15
        ST.G1 [R11+1536], R16
        ST.G1 [R11+1920], R17
        ST.G1 [R11+2304], R18
        ST.G1 [R11+2688], R19
        ST.G1 [R11+3072], R20
        ST.G1 [R11+3456], R21
        ST.G1 [R11+3840], R22
        ST.G1 [R11+4224], R23
        EXIT
c3_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 64
        IMUL  R3, R0, R7
        LD.G0 R12, [R3+0]
        LD.G0 R13, [R3+4]
        LD.G0 R14, [R3+8]
        LD.G0 R15, [R3+12]
        LD.G0 R16, [R3+16]
        LD.G0 R17, [R3+20]
        LD.G0 R18, [R3+24]
        LD.G0 R19, [R3+28]
        LD.G0 R20, [R3+32]
        LD.G0 R21, [R3+36]
        LD.G0 R22, [R3+40]
        LD.G0 R23, [R3+44]
        LD.G0 R24, [R3+48]
        LD.G0 R25, [R3+52]
        LD.G0 R26, [R3+56]
        LD.G0 R27, [R3+60]
        MOVI  R7, 4
        IMUL  R3, R0, R7
        MOVI  R7, 4
        IMUL  R4, R0, R7
        MOVI  R7, 7
        AND   R5, R1, R7
        MOVI  R7, 32
        IMAD  R5, R11, R7, R5
        MOVI  R7, 2
        SHL   R5, R5, R7
        MOVI  R7, 768
        IADD  R6, R5, R7
        MOVI  R7, 6
        ISETP.LT P0, R1, R7
        MOVI  R7, 11
        ISETP.NE P1, R1, R7
        FSETP.GT P2, R15, R17
        MOVI  R7, 18
        ISETP.NE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l1:
        I2F.U R14, R17
        XOR R20, R20, R27
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l1, c3_e2
c3_e2:
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c3_l3:
        ST.S [R4+0], R16
        @P0 SHR R25, R12, R22
        FADD R21, R26, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l3, c3_e4
c3_e4:
        DADD R20, R24, R16
        @P0 BRA c3_t5, c3_j6
        @P3 ATOM.S.MIN R22, [R6+64], R16
        IMIN.U R27, R21, R27
        ISETP.GE P3, R13, R18
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c3_l7:
        DMUL R24, R18, R26
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l7, c3_e8
c3_e8:
        BRA   c3_j6, c3_j6
c3_t5:
        @!P2 SEL R24, R24, R19, P3
c3_j6:
        ISUB R22, R21, R21
        IMAX R22, R18, R22
        MOVI R27, 0x80000000
        SEL R22, R21, R16, P3
        @!P2 FMAX R21, R20, R26
        ISETP.GT P2, R14, R19
        ST.S  [R4+384], R19
        BAR   5, 0
        LD.S  R23, [R4+384]
        BAR   6, 0
        @!P3 BRA c3_t9, c3_j10
        @P3 BRA c3_t11, c3_j12
        FFMA R21, R15, R25, R13
        @P0 BRA c3_t13, c3_j14
        @!P1 ST.G2 [R3+1152], R22
        SRA R23, R14, R18
        DFMA R26, R16, R24, R18
        HADD2 R27, R27, R13
        FFMA R21, R24, R14, R26
        BRA   c3_j14, c3_j14
c3_t13:
        FADD R13, R13, R19
        HMUL2 R21, R13, R24
        FMUL R17, R15, R18
        IMIN.U R21, R27, R26
        @P3 DMUL R22, R16, R24
c3_j14:
        BRA   c3_j12, c3_j12
c3_t11:
        @!P2 FFMA R20, R17, R13, R26
        @P3 BRA c3_t15, c3_j16
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c3_l17:
        DADD R24, R24, R26
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l17, c3_e18
c3_e18:
        BRA   c3_j16, c3_j16
c3_t15:
        ISETP.GE.U P0, R12, R17
        IMAX.U R27, R26, R15
        ST.S [R4+384], R24
        MUFU.COS R23, R14
        @!P1 FMIN R20, R24, R18
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c3_l19:
        ST.G2 [R3+1152], R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l19, c3_e20
c3_e20:
c3_j16:
c3_j12:
        BRA   c3_j10, c3_j10
c3_t9:
        @P2 BRA c3_t21, c3_j22
        EXIT
        @!P1 BRA c3_t23, c3_j24
        @P0 HADD2 R25, R27, R23
        @P1 FFMA R24, R21, R27, R17
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c3_l25:
        @P2 EXIT
        SRA R21, R24, R27
        LD.G2 R25, [R3+576]
        AND   R7, R1, R2
        ATOM.S.ADD R21, [R6+0], R7
        EXIT
        DMUL R18, R16, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l25, c3_e26
c3_e26:
        BRA   c3_j24, c3_j24
c3_t23:
        SHR R23, R16, R22
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c3_l27:
        EXIT
        AND R20, R19, R25
        LD.S R26, [R4+192]
        @P3 FFMA R17, R14, R13, R19
        MOVI  R7, 26
        ISETP.GT P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l27, c3_e28
c3_e28:
c3_j24:
        BRA   c3_j22, c3_j22
c3_t21:
        @!P0 ATOM.S.CAS R27, [R6+96], R1, R10
        LD.G2 R26, [R3+576]
        OR R21, R15, R27
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c3_l29:
        AND   R7, R1, R2
        ATOM.S.XOR R20, [R6+64], R7
        HADD2 R12, R17, R14
        @!P1 HADD2 R27, R18, R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l29, c3_e30
c3_e30:
c3_j22:
c3_j10:
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+192], R13
        ST.G1 [R11+384], R14
        ST.G1 [R11+576], R15
        ST.G1 [R11+768], R16
        ST.G1 [R11+960], R17
        ST.G1 [R11+1152], R18
        ST.G1 [R11+1344], R19
        ST.G1 [R11+1536], R20
        ST.G1 [R11+1728], R21
        ST.G1 [R11+1920], R22
        ST.G1 [R11+2112], R23
        ST.G1 [R11+2304], R24
        ST.G1 [R11+2496], R25
        ST.G1 [R11+2688], R26
        ST.G1 [R11+2880], R27
        EXIT
c4_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 48
        IMUL  R3, R0, R7
        LD.G0 R12, [R3+0]
        LD.G0 R13, [R3+4]
        LD.G0 R14, [R3+8]
        LD.G0 R15, [R3+12]
        LD.G0 R16, [R3+16]
        LD.G0 R17, [R3+20]
        LD.G0 R18, [R3+24]
        LD.G0 R19, [R3+28]
        LD.G0 R20, [R3+32]
        LD.G0 R21, [R3+36]
        LD.G0 R22, [R3+40]
        LD.G0 R23, [R3+44]
        MOVI  R7, 4
        IMUL  R3, R0, R7
        MOVI  R7, 4
        IMUL  R4, R0, R7
        MOVI  R7, 7
        AND   R5, R1, R7
        MOVI  R7, 32
        IMAD  R5, R11, R7, R5
        MOVI  R7, 2
        SHL   R5, R5, R7
        MOVI  R7, 1024
        IADD  R6, R5, R7
        MOVI  R7, 17
        ISETP.LT P0, R1, R7
        FSETP.GT P1, R16, R16
        FSETP.EQ P2, R17, R17
        MOVI  R7, 21
        ISETP.GE P3, R1, R7
        FMIN R19, R22, R17
        @P3 MOVI R21, 0x7fc00000
        FFMA R19, R15, R13, R21
        ISUB R22, R22, R17
        MOVI  R7, 7
        ISETP.LE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c4_l1:
        ISETP.LT P0, R16, R13
        @!P3 ST.S [R4+256], R19
        FFMA R23, R13, R13, R23
        .raw 0x7f00000000000000
        LD.S R18, [R4+256]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l1, c4_e2
c4_e2:
        LD.G2 R22, [R3+1024]
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c4_l3:
        ISETP.EQ P3, R13, R14
        FMAX R19, R15, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l3, c4_e4
c4_e4:
        ST.S  [R4+512], R18
        BAR   7, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R22, [R11+512]
        BAR   0, 64
        SHL R14, R17, R12
        @P0 BRA c4_t5, c4_j6
        MUFU.RSQ R18, R19
        @P2 ST.G2 [R3+512], R15
        FMIN R20, R13, R21
        IMIN R23, R19, R14
        ATOM.S.EXCH R20, [R6+64], R1
        @P3 BRA c4_t7, c4_j8
        AND   R7, R1, R2
        @!P0 ATOM.S.ADD R20, [R6+32], R7
        I2F.U R22, R16
        ST.G2 [R3+1024], R17
        BRA   c4_j8, c4_j8
c4_t7:
        DMUL R20, R14, R20
        FMIN R18, R17, R23
        @P1 BRA c4_t9, c4_j10
        SEL R22, R18, R18, P2
        FSETP.EQ P0, R16, R14
        FADD R19, R23, R18
        FMIN R20, R15, R21
        BRA   c4_j10, c4_j10
c4_t9:
        SEL R21, R12, R22, P0
        @P0 IADD R18, R22, R16
        FSETP.LE P0, R15, R16
c4_j10:
c4_j8:
        BRA   c4_j6, c4_j6
c4_t5:
        SEL R20, R14, R22, P3
        @P3 IMUL R22, R14, R23
        MOVI R15, 0x67ca5173
c4_j6:
        ST.S  [R4+768], R12
        BAR   1, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R19, [R11+768]
        BAR   2, 64
        SEL R21, R14, R19, P1
        SEL R21, R19, R22, P0
        FFMA R22, R18, R20, R22
        XOR R20, R22, R16
        @P1 SHL R18, R23, R18
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c4_l11:
        @P3 HFMA2 R21, R22, R12, R14
        I2F R22, R19
        AND   R7, R1, R2
        @!P2 ATOM.S.MAX.U R21, [R6+64], R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l11, c4_e12
c4_e12:
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c4_l13:
        FMIN R22, R15, R17
        @!P1 MOVI R12, 0x7fc00000
        @P0 MOVI R12, 0xffffffff
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l13, c4_e14
c4_e14:
        DMUL R14, R16, R12
        ST.S  [R4+256], R17
        BAR   2, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R21, [R11+256]
        BAR   3, 64
        @P0 BRA c4_t15, c4_j16
        @!P1 FADD R23, R21, R21
        @P0 BRA c4_t17, c4_j18
        DFMA R18, R12, R12, R14
        @P0 BRA c4_t19, c4_j20
        @P3 DADD R18, R16, R16
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c4_l21:
        @P2 EXIT
        LD.S R22, [R4+0]
        I2F.U R21, R20
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l21, c4_e22
c4_e22:
        BRA   c4_j20, c4_j20
c4_t19:
        DMUL R22, R20, R12
c4_j20:
        BRA   c4_j18, c4_j18
c4_t17:
        ST.S [R4+512], R23
        @P3 BRA c4_t23, c4_j24
        @!P3 DADD R18, R22, R18
        @P1 SEL R23, R18, R14, P1
        DFMA R20, R20, R14, R12
        FADD R18, R13, R12
        BRA   c4_j24, c4_j24
c4_t23:
        @!P1 DFMA R18, R14, R22, R22
        AND   R7, R1, R2
        @!P2 ATOM.S.CAS R23, [R6+96], R7, R13
c4_j24:
c4_j18:
        BRA   c4_j16, c4_j16
c4_t15:
        FSETP.LE P2, R12, R16
        HFMA2 R19, R15, R20, R22
        LD.G2 R19, [R3+1024]
        FMUL R20, R16, R13
c4_j16:
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+256], R13
        ST.G1 [R11+512], R14
        ST.G1 [R11+768], R15
        ST.G1 [R11+1024], R16
        ST.G1 [R11+1280], R17
        ST.G1 [R11+1536], R18
        ST.G1 [R11+1792], R19
        ST.G1 [R11+2048], R20
        ST.G1 [R11+2304], R21
        ST.G1 [R11+2560], R22
        ST.G1 [R11+2816], R23
        EXIT
