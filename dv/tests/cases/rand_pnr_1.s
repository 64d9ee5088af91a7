; random kernels, pnr-compute, seed 1
c0_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 72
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
        MOVI  R7, 48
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
        MOVI  R7, 8
        ISETP.NE P0, R1, R7
        FSETP.LT P1, R18, R15
        FSETP.GE P2, R22, R15
        MOVI  R7, 16
        ISETP.LT P3, R1, R7
        FMUL R14, R21, R12
        @P3 LD.G2 R27, [R3+24]
        MOVI  R7, 27
        ISETP.GE P3, R1, R7
        IMUL R12, R15, R23
        @P2 BRA c0_t1, c0_j2
        FMAX R29, R16, R23
        ST.G2 [R3+12], R24
        DADD R20, R28, R12
        IMAD R18, R24, R22, R21
        BRA   c0_j2, c0_j2
c0_t1:
        MOVI  R7, 10
        ISETP.EQ P3, R1, R7
        @P2 BRA c0_t3, c0_j4
        ST.G2 [R3+0], R24
        @!P2 HFMA2 R15, R15, R18, R25
        BRA   c0_j4, c0_j4
c0_t3:
        MOVI R16, 0x7f800000
c0_j4:
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c0_l5:
        @!P1 FMUL R16, R13, R21
        @P2 MUFU.EX2 R25, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l5, c0_e6
c0_e6:
c0_j2:
        @P0 LD.S R29, [R4+768]
        HFMA2 R19, R25, R25, R26
        ST.G2 [R3+12], R20
        FMAX R19, R14, R23
        ST.S  [R4+768], R25
        BAR   1, 96
        LD.S  R27, [R4+768]
        BAR   2, 96
        LD.G2 R16, [R3+24]
        DADD R18, R12, R24
        @!P1 BRA c0_t7, c0_j8
        @P3 BRA c0_t9, c0_j10
        FMAX R24, R23, R13
        FMIN R28, R27, R22
        @P3 LD.G2 R18, [R3+12]
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c0_l11:
        XOR R21, R22, R26
        MUFU.SQRT R15, R19
        IMAD R27, R17, R16, R17
        IMUL R23, R23, R16
        FADD R26, R16, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l11, c0_e12
c0_e12:
        BRA   c0_j10, c0_j10
c0_t9:
        FADD R21, R21, R25
c0_j10:
        BRA   c0_j8, c0_j8
c0_t7:
        ST.G2 [R3+36], R24
        @!P0 BRA c0_t13, c0_j14
        @P0 BRA c0_t15, c0_j16
        @P0 FMIN R23, R13, R25
        HADD2 R17, R22, R29
        BRA   c0_j16, c0_j16
c0_t15:
        LD.S R19, [R4+768]
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c0_l17:
        @P3 ST.S [R4+1152], R12
        @!P0 IMAD R27, R13, R19, R13
        LD.G2 R13, [R3+24]
        ISETP.EQ.U P0, R29, R27
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l17, c0_e18
c0_e18:
c0_j16:
        BRA   c0_j14, c0_j14
c0_t13:
        @!P0 SEL R28, R12, R29, P2
        @P3 LD.G2 R22, [R3+24]
        @P3 HFMA2 R16, R20, R12, R19
        @P3 FFMA R16, R22, R28, R17
c0_j14:
c0_j8:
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
        ST.G1 [R11+4608], R24
        ST.G1 [R11+4992], R25
        ST.G1 [R11+5376], R26
        ST.G1 [R11+5760], R27
        ST.G1 [R11+6144], R28
        ST.G1 [R11+6528], R29
        EXIT
c1_entry:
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
        MOVI  R7, 16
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
        FSETP.EQ P0, R15, R12
        MOVI  R7, 29
        ISETP.GT P1, R1, R7
        FSETP.GE P2, R23, R15
        MOVI  R7, 23
        ISETP.LT P3, R1, R7
        @P1 ST.G2 [R3+12], R16
        @P2 DMUL R24, R16, R18
        @!P0 BRA c1_t1, c1_j2
        SHR R17, R12, R17
        BRA   c1_j2, c1_j2
c1_t1:
        @P2 DFMA R26, R16, R18, R14
        HMUL2 R20, R18, R12
        LD.G2 R24, [R3+12]
        ISETP.GT P1, R12, R23
c1_j2:
        HADD2 R23, R25, R25
        @P0 BRA c1_t3, c1_j4
        IMAD R14, R23, R17, R15
        SEL R26, R17, R21, P0
        FMAX R15, R23, R22
        BRA   c1_j4, c1_j4
c1_t3:
        @!P0 HMUL2 R23, R25, R25
        @!P2 SEL R20, R25, R13, P2
        MOVI R13, 0x80000000
        DADD R18, R12, R22
        FSETP.LE P3, R25, R21
c1_j4:
        MOVI  R7, 22
        ISETP.EQ P2, R1, R7
        ISETP.GT P3, R27, R14
        IMAX R27, R15, R18
        @!P2 DFMA R14, R18, R16, R26
        LD.G2 R22, [R3+12]
        LD.G2 R19, [R3+6]
        MOVI  R7, 6
        ISETP.LE P2, R1, R7
        ISETP.GT P0, R23, R26
        MUFU.SQRT R18, R14
        FMAX R26, R22, R21
        LD.G2 R25, [R3+12]
        I2F R18, R20
        ST.S  [R4+0], R27
        BAR   1, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R16, [R11+0]
        BAR   2, 64
        @!P1 FMAX R23, R22, R15
        LD.G2 R22, [R3+12]
        ST.S [R4+0], R21
        DMUL R24, R20, R12
        SEL R15, R19, R17, P3
        @!P3 BRA c1_t5, c1_j6
        IMUL R15, R13, R26
        FMIN R19, R26, R16
        ISETP.GT P3, R21, R13
        F2I.U R21, R26
        BRA   c1_j6, c1_j6
c1_t5:
        AND   R7, R1, R2
        ATOM.S.ADD R23, [R6+32], R7
        @P2 SHR R24, R12, R12
        HFMA2 R22, R17, R15, R22
        FADD R25, R22, R22
        FSETP.LT P1, R20, R18
        LD.S R16, [R4+768]
c1_j6:
        ISUB R22, R25, R21
        HFMA2 R16, R24, R12, R19
        @!P2 ST.G2 [R3+8], R24
        @!P1 ST.G2 [R3+8], R14
        FFMA R21, R18, R14, R12
        HFMA2 R15, R21, R12, R20
        @P1 BRA c1_t7, c1_j8
        DMUL R12, R14, R14
        @!P1 HADD2 R16, R21, R15
        ISETP.LE P2, R14, R22
        FMUL R12, R17, R17
        BRA   c1_j8, c1_j8
c1_t7:
        IMIN.U R24, R22, R25
        @P2 IMAD R26, R17, R16, R26
        MOVI  R7, 21
        ISETP.EQ P1, R1, R7
        MOVI  R7, 22
        ISETP.GE P0, R1, R7
c1_j8:
        ST.S  [R4+0], R27
        BAR   7, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R12, [R11+0]
        BAR   0, 64
        @P2 BRA c1_t9, c1_j10
        HMUL2 R18, R12, R12
        FSETP.LE P2, R16, R15
        @P3 DFMA R14, R12, R26, R20
        MUFU.COS R12, R25
        @!P1 OR R12, R14, R13
        I2F R14, R21
        @!P2 FMAX R13, R22, R13
        @!P0 BRA c1_t11, c1_j12
        @P2 LD.S R18, [R4+512]
        LD.S R15, [R4+512]
        MOV R26, R25
        DMUL R14, R22, R12
        BRA   c1_j12, c1_j12
c1_t11:
        @!P0 BRA c1_t13, c1_j14
        DADD R12, R18, R20
        @P1 ST.G2 [R3+12], R23
        @!P1 IMAD R13, R12, R19, R24
        LD.S R27, [R4+256]
        EXIT
        EXIT
        ATOM.S.OR R15, [R6+64], R1
        BRA   c1_j14, c1_j14
c1_t13:
        FADD R13, R13, R21
        @P2 DMUL R18, R26, R18
        SRA R15, R13, R15
        EXIT
        @!P2 IMAD R23, R17, R13, R12
        FMIN R22, R13, R26
c1_j14:
c1_j12:
        BRA   c1_j10, c1_j10
c1_t9:
        FMAX R21, R26, R24
        IMAD R13, R13, R20, R19
        @P1 BRA c1_t15, c1_j16
        HADD2 R25, R21, R23
        IMAX R16, R15, R19
        ST.G2 [R3+4], R22
        @!P1 BRA c1_t17, c1_j18
        FMAX R23, R24, R15
        HFMA2 R13, R17, R21, R19
        HMUL2 R21, R26, R23
        SHR R18, R21, R14
        DMUL R22, R12, R16
        EXIT
        @P0 SHL R23, R13, R16
        BRA   c1_j18, c1_j18
c1_t17:
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c1_l19:
        DADD R26, R12, R26
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l19, c1_e20
c1_e20:
c1_j18:
        BRA   c1_j16, c1_j16
c1_t15:
        I2F.U R14, R25
        LD.S R22, [R4+512]
        @!P2 BRA c1_t21, c1_j22
        FADD R23, R12, R16
        @P2 MOVI R16, 0x7c00fc00
        @!P0 OR R26, R21, R27
        IMAD R20, R27, R23, R25
        BRA   c1_j22, c1_j22
c1_t21:
        @!P0 XOR R22, R18, R13
        IMAD R27, R20, R17, R17
        HMUL2 R16, R26, R27
        @!P2 FMAX R21, R16, R24
        AND R22, R26, R20
        EXIT
c1_j22:
c1_j16:
c1_j10:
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
        ST.G1 [R11+3584], R26
        ST.G1 [R11+3840], R27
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
        MOVI  R7, 48
        IMUL  R3, R0, R7
        MOVI  R7, 4
        IMUL  R4, R0, R7
        MOVI  R7, 7
        AND   R5, R1, R7
        MOVI  R7, 32
        IMAD  R5, R11, R7, R5
        MOVI  R7, 2
        SHL   R5, R5, R7
        MOVI  R7, 512
        IADD  R6, R5, R7
        MOVI  R7, 23
        ISETP.NE P0, R1, R7
        MOVI  R7, 22
        ISETP.GT P1, R1, R7
        FSETP.GE P2, R22, R21
        MOVI  R7, 5
        ISETP.GE P3, R1, R7
        AND R23, R19, R21
        DADD R22, R20, R14
        @!P0 FMIN R14, R19, R20
        ST.S [R4+0], R16
        IMAD R18, R13, R17, R21
        FADD R15, R13, R20
        @!P3 IMAD R13, R17, R16, R22
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c2_l1:
        ST.G2 [R3+0], R19
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        MOVI  R7, 16
        ISETP.EQ P2, R1, R7
        IMIN.U R23, R16, R22
        IMIN.U R16, R16, R16
        AND R20, R12, R18
        LD.G2 R14, [R3+0]
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c2_l3:
        MOVI  R7, 3
        AND   R9, R21, R7
        IADD  R9, R9, R2
c2_l5:
        @P3 HFMA2 R18, R18, R22, R18
        ST.G2 [R3+12], R18
        LD.G2 R23, [R3+0]
        HFMA2 R22, R19, R15, R18
        SEL R21, R13, R16, P0
        AND R13, R13, R23
        ISETP.LT P3, R13, R17
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        IMIN R17, R16, R12
        LD.G2 R15, [R3+24]
        ISETP.GT P2, R15, R12
        MOVI  R7, 19
        ISETP.LT P1, R1, R7
        FMAX R22, R13, R18
        @P2 SHL R14, R16, R23
        IMIN R18, R16, R15
        HADD2 R15, R20, R13
        ST.G2 [R3+36], R16
        FMIN R17, R12, R23
        @!P2 LD.G2 R20, [R3+24]
        ISETP.EQ.U P2, R21, R12
        @!P0 ATOM.S.CAS R23, [R6+64], R12, R1
        IMAX.U R18, R12, R17
        @P2 DFMA R18, R14, R18, R12
        ISETP.NE P2, R16, R20
        MOVI  R7, 27
        ISETP.LE P0, R1, R7
        MOVI  R7, 30
        ISETP.GT P3, R1, R7
        @!P3 DADD R14, R20, R22
        ISETP.EQ P3, R22, R21
        ST.S  [R4+128], R17
        BAR   2, 0
        LD.S  R16, [R4+128]
        BAR   3, 0
        HMUL2 R13, R22, R14
        SRA R12, R22, R14
        F2I.U R18, R14
        @P3 BRA c2_t7, c2_j8
        @!P2 F2I.U R13, R19
        BRA   c2_j8, c2_j8
c2_t7:
        @P0 BRA c2_t9, c2_j10
        IMAD R19, R22, R15, R12
        @P0 BRA c2_t11, c2_j12
        MOVI  R7, 20
        ISETP.LE P3, R1, R7
        @!P1 ST.S [R4+0], R20
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c2_l13:
        @P0 ST.G2 [R3+24], R15
        IMAX.U R15, R15, R18
        EXIT
        MOVI R12, 0x00000001
        DFMA R14, R14, R14, R12
        LD.G2 R16, [R3+36]
        I2F R21, R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
        BRA   c2_j12, c2_j12
c2_t11:
        FMIN R23, R21, R23
        MOVI  R7, 25
        ISETP.GE P2, R1, R7
        @!P1 ST.G2 [R3+24], R15
c2_j12:
        BRA   c2_j10, c2_j10
c2_t9:
        LD.S R14, [R4+384]
        IMAX.U R13, R22, R14
        MOVI  R7, 20
        ISETP.LT P1, R1, R7
        FMAX R20, R14, R22
c2_j10:
c2_j8:
        @!P3 BRA c2_t15, c2_j16
        ST.G2 [R3+24], R12
        HMUL2 R18, R15, R23
        BRA   c2_j16, c2_j16
c2_t15:
        @P0 DADD R20, R12, R14
        @!P3 IMAX R14, R22, R16
        @P0 DFMA R18, R18, R22, R14
        ISETP.LE P0, R19, R15
c2_j16:
        @!P3 DADD R22, R18, R20
        SEL R15, R16, R20, P2
        HMUL2 R19, R22, R13
        ISETP.GE.U P2, R12, R18
        ISUB R23, R12, R12
        HADD2 R20, R13, R20
        DFMA R14, R18, R14, R20
        MOVI R15, 0x7fffffff
        ATOM.S.XOR R20, [R6+32], R23
        @P2 BRA c2_t17, c2_j18
        IMAD R13, R18, R18, R22
        FSETP.EQ P0, R19, R23
        ST.G2 [R3+36], R19
        BRA   c2_j18, c2_j18
c2_t17:
        MOVI  R7, 6
        ISETP.LE P3, R1, R7
        SHR R18, R23, R12
        FMAX R21, R12, R15
        SRA R18, R14, R20
c2_j18:
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+128], R13
        ST.G1 [R11+256], R14
        ST.G1 [R11+384], R15
        ST.G1 [R11+512], R16
        ST.G1 [R11+640], R17
        ST.G1 [R11+768], R18
        ST.G1 [R11+896], R19
        ST.G1 [R11+1024], R20
        ST.G1 [R11+1152], R21
        ST.G1 [R11+1280], R22
        ST.G1 [R11+1408], R23
        EXIT
