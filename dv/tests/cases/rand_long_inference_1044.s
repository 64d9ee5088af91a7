; random kernels, full-inference, seed 1044
c0_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 88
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
        LD.G0 R32, [R3+80]
        LD.G0 R33, [R3+84]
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        FSETP.LE P1, R19, R24
        MOVI  R7, 23
        ISETP.GT P2, R1, R7
        MOVI  R7, 21
        ISETP.LT P3, R1, R7
        IMIN R15, R32, R12
        FMAX R21, R19, R24
        ATOM.S.MAX R29, [R6+96], R1
        LD.G2 R27, [R3+1538]
        @!P0 BRA c0_t1, c0_j2
        ISETP.LE.U P3, R23, R16
        LD.G2 R33, [R3+0]
        IDP4A.SU R28, R29, R22, R28
        ST.G2 [R3+3072], R25
        IADD R16, R26, R16
        HADD2 R15, R12, R30
        BRA   c0_j2, c0_j2
c0_t1:
        @P3 BRA c0_t3, c0_j4
        @!P2 BRA c0_t5, c0_j6
        @P1 HFMA2 R15, R26, R31, R29
        BRA   c0_j6, c0_j6
c0_t5:
        FSETP.NE P1, R19, R12
        ISETP.LT P1, R24, R29
        IDP4A.UU R22, R17, R17, R17
c0_j6:
        @P1 XOR R26, R26, R18
        IMIN R32, R26, R27
        BRA   c0_j4, c0_j4
c0_t3:
        ATOM.S.AND R20, [R6+0], R25
        @!P0 IDP4A.SU R15, R24, R18, R24
        IADD R24, R14, R15
        ISETP.NE.U P0, R33, R21
        LD.G2 R29, [R3+3072]
c0_j4:
c0_j2:
        ST.S  [R4+1536], R33
        BAR   0, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R26, [R11+1536]
        BAR   1, 128
        SHL R15, R29, R28
        ATOM.S.CAS R17, [R6+96], R1, R1
        @P0 BRA c0_t7, c0_j8
        FADD R20, R12, R31
        @!P0 BRA c0_t9, c0_j10
        EXIT
        BRA   c0_j10, c0_j10
c0_t9:
        @P3 FADD R15, R21, R27
c0_j10:
        BRA   c0_j8, c0_j8
c0_t7:
        @P1 OR R13, R21, R18
c0_j8:
        ST.G2 [R3+4608], R24
        @!P1 FADD R17, R30, R12
        FFMA R19, R31, R21, R31
        ISETP.GT.U P0, R28, R21
        HADD2 R31, R22, R25
        FMUL R12, R25, R12
        FADD R13, R17, R15
        SHR R25, R21, R25
        ISETP.LE P2, R30, R27
        @P3 FADD R12, R20, R17
        @!P2 HADD2 R30, R29, R23
        ST.S [R4+1536], R19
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
        ST.G1 [R11+10240], R32
        ST.G1 [R11+10752], R33
        EXIT
c1_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 56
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
        MOVI  R7, 25
        ISETP.NE P0, R1, R7
        MOVI  R7, 15
        ISETP.LT P1, R1, R7
        FSETP.NE P2, R20, R18
        MOVI  R7, 6
        ISETP.NE P3, R1, R7
        SEL R18, R12, R21, P2
        @P2 BRA c1_t1, c1_j2
        HFMA2 R19, R14, R25, R24
        IDP4A R12, R24, R22, R20
        MOVI  R7, 31
        ISETP.EQ P1, R1, R7
        @!P0 BRA c1_t3, c1_j4
        @P2 BRA c1_t5, c1_j6
        @!P3 MOV R21, R15
        FMUL R21, R22, R15
        BRA   c1_j6, c1_j6
c1_t5:
        ISETP.GE P3, R19, R18
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c1_l7:
        HFMA2 R17, R25, R22, R25
        @P1 MOVI R12, 0x00000000
        IMIN R16, R12, R21
        I2F R17, R16
        FMIN R18, R12, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l7, c1_e8
c1_e8:
c1_j6:
        BRA   c1_j4, c1_j4
c1_t3:
        @!P1 AND R24, R21, R13
        IMAD R18, R15, R14, R22
        @!P0 BRA c1_t9, c1_j10
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c1_l11:
        ISETP.NE.U P1, R15, R17
        FSETP.EQ P3, R12, R13
        ISETP.NE P3, R25, R17
        SEL R20, R24, R21, P0
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        BRA   c1_j10, c1_j10
c1_t9:
        F2I R16, R13
        SEL R15, R21, R16, P1
        MOVI  R7, 2
        ISETP.GT P0, R1, R7
        IMAD R15, R15, R17, R20
        MOVI  R7, 2
        ISETP.LE P2, R1, R7
        HADD2 R22, R14, R21
        MOVI  R7, 16
        ISETP.LE P1, R1, R7
c1_j10:
c1_j4:
        BRA   c1_j2, c1_j2
c1_t1:
        IADD R23, R25, R22
        FMUL R14, R13, R12
        ISETP.NE.U P0, R25, R17
        IDP4A.US R14, R14, R20, R14
        SHL R17, R21, R17
        IDP4A R13, R18, R14, R23
        IMAX R20, R17, R19
c1_j2:
        ST.S  [R4+256], R23
        BAR   5, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+256]
        BAR   6, 64
        MOVI  R7, 28
        ISETP.LT P3, R1, R7
        MOVI  R7, 11
        ISETP.LE P2, R1, R7
        @P1 FFMA R20, R15, R12, R17
        ISETP.GE P3, R20, R23
        FADD R22, R22, R13
        @P2 LD.S R14, [R4+0]
        ATOM.S.MAX.U R16, [R6+32], R25
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c1_l13:
        FFMA R17, R18, R13, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l13, c1_e14
c1_e14:
        ST.G2 [R3+3840], R17
        OR R24, R22, R13
        IMAX.U R16, R20, R12
        @P0 BRA c1_t15, c1_j16
        IDP4A.UU R19, R16, R12, R16
        BRA   c1_j16, c1_j16
c1_t15:
        ST.S [R4+512], R15
        @P3 XOR R16, R22, R19
        ST.S [R4+0], R14
        IDP4A R21, R17, R16, R12
        SEL R15, R16, R15, P3
c1_j16:
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c1_l17:
        FFMA R21, R12, R13, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l17, c1_e18
c1_e18:
        ISUB R19, R14, R13
        XOR R12, R12, R17
        ST.S  [R4+512], R18
        BAR   6, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+512]
        BAR   7, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t19, c1_j20
        HMUL2 R21, R13, R22
        BRA   c1_j20, c1_j20
c1_t19:
        MUFU.EX2 R25, R17
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t21, c1_j22
        IDP4A.US R12, R13, R17, R16
        BRA   c1_j22, c1_j22
c1_t21:
        IMAD R12, R21, R16, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t23, c1_j24
        FMIN R20, R23, R24
        BRA   c1_j24, c1_j24
c1_t23:
        @!P2 IDP4A.US R23, R17, R17, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t25, c1_j26
        SEL R17, R20, R13, P2
        BRA   c1_j26, c1_j26
c1_t25:
        @P3 FMIN R20, R22, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t27, c1_j28
        MOV R23, R17
        BRA   c1_j28, c1_j28
c1_t27:
        @P0 SEL R25, R25, R17, P0
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t29, c1_j30
        @!P1 I2F R15, R24
        BRA   c1_j30, c1_j30
c1_t29:
        ISUB R20, R25, R13
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t31, c1_j32
        IDP4A.SU R12, R19, R13, R18
        BRA   c1_j32, c1_j32
c1_t31:
        @P1 FADD R17, R20, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t33, c1_j34
        FMAX R18, R13, R25
        BRA   c1_j34, c1_j34
c1_t33:
        @P3 IMIN R18, R19, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t35, c1_j36
        FADD R25, R21, R18
        BRA   c1_j36, c1_j36
c1_t35:
        @P1 IDP4A R21, R16, R12, R12
        I2F R22, R19
c1_j36:
        IMIN R24, R14, R16
c1_j34:
        MOVI R14, 0xffffffff
c1_j32:
        FMIN R16, R24, R17
c1_j30:
        SEL R17, R18, R14, P0
c1_j28:
        FADD R14, R18, R18
c1_j26:
        OR R23, R18, R21
c1_j24:
        HMUL2 R13, R12, R18
c1_j22:
        IDP4A.UU R13, R24, R13, R23
c1_j20:
        OR R15, R12, R13
        MOVI  R7, 25
        ISETP.NE P1, R1, R7
        ISETP.EQ.U P2, R20, R22
        @!P2 FMIN R19, R16, R17
        FSETP.LE P0, R20, R22
        AND R22, R19, R19
        @!P2 SEL R24, R19, R13, P0
        @!P3 I2F R12, R18
        MOVI  R7, 30
        ISETP.NE P1, R1, R7
        ATOM.S.AND R19, [R6+0], R1
        @P3 BRA c1_t37, c1_j38
        FSETP.LE P1, R20, R25
        ISUB R21, R19, R22
        MOVI  R7, 12
        ISETP.LT P3, R1, R7
        IADD R25, R15, R12
        LD.S R21, [R4+512]
        MOVI  R7, 3
        ISETP.EQ P3, R1, R7
        HADD2 R21, R24, R20
        FMIN R12, R24, R22
        BRA   c1_j38, c1_j38
c1_t37:
        MOVI  R7, 10
        ISETP.NE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c1_l39:
        @!P3 HFMA2 R19, R16, R16, R25
        SEL R18, R17, R21, P3
        EXIT
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l39, c1_e40
c1_e40:
c1_j38:
        ISETP.LE P3, R23, R14
        FSETP.LT P2, R21, R18
        SRA R18, R16, R18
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
        ST.G1 [R11+3072], R24
        ST.G1 [R11+3328], R25
        EXIT
c2_entry:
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        FSETP.EQ P0, R21, R13
        FSETP.NE P1, R13, R19
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        MOVI  R7, 8
        ISETP.NE P3, R1, R7
        @!P0 BRA c2_t1, c2_j2
        HMUL2 R31, R12, R20
        BRA   c2_j2, c2_j2
c2_t1:
        @!P3 IDP4A R28, R23, R19, R15
c2_j2:
        FSETP.GT P1, R14, R18
        IDP4A.UU R19, R13, R28, R25
        IDP4A.UU R18, R30, R27, R18
        HFMA2 R30, R31, R16, R25
        LD.G2 R28, [R3+24]
        ATOM.S.ADD R15, [R6+64], R28
        MUFU.COS R23, R17
        IDP4A.SU R26, R27, R31, R18
        FMIN R31, R31, R22
        @P2 BRA c2_t3, c2_j4
        ST.G2 [R3+24], R28
        FSETP.LT P3, R19, R27
        @P3 SEL R31, R28, R24, P3
        SHL R12, R23, R29
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l5:
        @P3 ST.S [R4+2400], R28
        IMIN.U R22, R15, R16
        ISETP.LT P0, R29, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        BRA   c2_j4, c2_j4
c2_t3:
        FADD R21, R27, R18
        IDP4A R19, R28, R28, R25
        ISETP.GT P0, R22, R26
        FMUL R17, R16, R17
        ISETP.GE P2, R25, R13
        @!P2 HMUL2 R17, R25, R20
        @P2 BRA c2_t7, c2_j8
        HFMA2 R16, R14, R28, R21
        HMUL2 R24, R26, R12
        FMAX R15, R22, R20
        MOVI  R7, 14
        ISETP.EQ P3, R1, R7
        LD.S R27, [R4+2400]
        @P3 BRA c2_t9, c2_j10
        ST.S [R4+1600], R17
        ST.G2 [R3+24], R22
        IDP4A.SU R30, R23, R25, R29
        BRA   c2_j10, c2_j10
c2_t9:
        @P3 IDP4A R13, R17, R29, R22
        SRA R23, R26, R20
        IDP4A.UU R16, R19, R14, R16
        FMAX R20, R21, R13
        ISETP.GT P3, R22, R25
        SHR R19, R20, R15
c2_j10:
        BRA   c2_j8, c2_j8
c2_t7:
        IDP4A.SU R12, R14, R16, R24
        IDP4A.UU R16, R18, R26, R28
        @P2 BRA c2_t11, c2_j12
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c2_l13:
        @!P3 I2F R30, R16
        FMIN R28, R27, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
        BRA   c2_j12, c2_j12
c2_t11:
        LD.G2 R26, [R3+0]
        @!P2 FMIN R12, R27, R18
        XOR R21, R29, R30
        I2F.U R14, R19
        IMAX.U R22, R30, R14
        ST.G2 [R3+0], R16
        HADD2 R22, R25, R20
        ISETP.LT.U P1, R30, R28
c2_j12:
c2_j8:
c2_j4:
        ST.S  [R4+800], R18
        BAR   6, 0
        LD.S  R12, [R4+800]
        BAR   7, 0
        HMUL2 R12, R28, R18
        ISETP.NE.U P1, R27, R18
        @!P0 BRA c2_t15, c2_j16
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c2_l17:
        FMUL R15, R12, R26
        LD.G2 R28, [R3+0]
        MOVI  R7, 3
        AND   R9, R25, R7
        IADD  R9, R9, R2
c2_l19:
        @P0 EXIT
        SEL R21, R31, R27, P1
        MOVI  R7, 6
        ISETP.NE P3, R1, R7
        FFMA R21, R12, R18, R28
        IDP4A.US R18, R23, R21, R15
        LD.G2 R14, [R3+8]
        @P3 FFMA R27, R19, R31, R24
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l19, c2_e20
c2_e20:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l17, c2_e18
c2_e18:
        BRA   c2_j16, c2_j16
c2_t15:
        FSETP.GE P1, R24, R22
        HFMA2 R19, R17, R28, R12
        OR R18, R14, R22
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l21:
        IMAX R16, R24, R23
        MOVI  R7, 3
        AND   R9, R19, R7
        IADD  R9, R9, R2
c2_l23:
        @!P3 BRA c2_t25, c2_j26
        FADD R12, R27, R19
        @P1 FMAX R26, R14, R30
        IMIN R25, R14, R17
        @!P0 LD.S R14, [R4+2400]
        MUFU.LG2 R17, R24
        BRA   c2_j26, c2_j26
c2_t25:
        @P0 IADD R31, R29, R29
        FMAX R18, R18, R30
        IMAX R24, R29, R12
        @P3 EXIT
c2_j26:
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l23, c2_e24
c2_e24:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l21, c2_e22
c2_e22:
c2_j16:
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+800], R13
        ST.G1 [R11+1600], R14
        ST.G1 [R11+2400], R15
        ST.G1 [R11+3200], R16
        ST.G1 [R11+4000], R17
        ST.G1 [R11+4800], R18
        ST.G1 [R11+5600], R19
        ST.G1 [R11+6400], R20
        ST.G1 [R11+7200], R21
        ST.G1 [R11+8000], R22
        ST.G1 [R11+8800], R23
        ST.G1 [R11+9600], R24
        ST.G1 [R11+10400], R25
        ST.G1 [R11+11200], R26
        ST.G1 [R11+12000], R27
        ST.G1 [R11+12800], R28
        ST.G1 [R11+13600], R29
        ST.G1 [R11+14400], R30
        ST.G1 [R11+15200], R31
        EXIT
