; random kernels, full-compute, seed 2
c0_entry:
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        FSETP.LE P0, R19, R18
        FSETP.LT P1, R21, R24
        FSETP.GT P2, R20, R14
        MOVI  R7, 5
        ISETP.LT P3, R1, R7
        DFMA R18, R24, R22, R18
        @P2 ST.G2 [R3+4224], R22
        @P3 FMAX R15, R13, R17
        AND R15, R15, R24
        @P2 IMAD R22, R13, R18, R21
        FSETP.EQ P0, R12, R14
        ISETP.LE P1, R13, R14
        DADD R12, R16, R24
        @P2 BRA c0_t1, c0_j2
        @!P1 SEL R20, R13, R22, P1
        SHL R15, R15, R23
        ST.G2 [R3+12672], R21
        @P2 BRA c0_t3, c0_j4
        LD.G2 R24, [R3+12672]
        LD.S R15, [R4+0]
        @!P0 DMUL R22, R16, R12
        BRA   c0_j4, c0_j4
c0_t3:
        @P0 BRA c0_t5, c0_j6
        MOVI  R7, 9
        ISETP.LE P3, R1, R7
        FSETP.LT P0, R12, R17
        @!P1 FMAX R24, R25, R13
        LD.S R13, [R4+0]
        BRA   c0_j6, c0_j6
c0_t5:
        FFMA R13, R19, R25, R21
c0_j6:
c0_j4:
        BRA   c0_j2, c0_j2
c0_t1:
        F2I.U R18, R15
c0_j2:
        FSETP.GT P0, R17, R15
        ST.S  [R4+256], R25
        BAR   4, 0
        LD.S  R15, [R4+256]
        BAR   5, 0
        SEL R14, R13, R14, P0
        @!P3 HMUL2 R21, R15, R17
        DMUL R24, R24, R16
        @!P1 MOVI R17, 0x7f800000
        HFMA2 R22, R20, R21, R23
        FFMA R22, R15, R17, R16
        DMUL R22, R14, R12
        MOVI  R7, 9
        ISETP.NE P2, R1, R7
        @P0 F2I.U R24, R21
        LD.G2 R24, [R3+12672]
        @P1 BRA c0_t7, c0_j8
        I2F R22, R16
        FMIN R15, R22, R17
        BRA   c0_j8, c0_j8
c0_t7:
        ST.S [R4+256], R23
        @P2 FMAX R15, R19, R14
        @!P0 IMAX R20, R24, R17
        OR R23, R20, R20
        @!P1 BRA c0_t9, c0_j10
        @P1 FMUL R14, R23, R14
        @!P2 LD.G2 R13, [R3+4224]
        FMAX R21, R25, R12
        MOVI R21, 0x3c003c00
        @!P2 FMUL R16, R22, R16
        BRA   c0_j10, c0_j10
c0_t9:
        FMUL R21, R19, R25
        HFMA2 R23, R25, R19, R14
        ST.G2 [R3+8448], R13
        ST.G2 [R3+12672], R20
c0_j10:
c0_j8:
        ST.S  [R4+0], R13
        BAR   1, 32
        LD.S  R23, [R4+0]
        BAR   2, 32
        FMAX R24, R13, R24
        @P2 BRA c0_t11, c0_j12
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c0_l13:
        ISETP.LT P3, R13, R14
        SEL R18, R24, R23, P0
        IMAX.U R14, R19, R15
        ISETP.LT.U P1, R16, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l13, c0_e14
c0_e14:
        BRA   c0_j12, c0_j12
c0_t11:
        ST.G2 [R3+0], R23
        F2I.U R19, R15
        @P2 MOVI R19, 0x7c00fc00
        @!P2 DMUL R16, R22, R16
        @P3 IMIN.U R21, R12, R14
c0_j12:
        @P0 AND R13, R16, R16
        ATOM.S.OR R19, [R6+96], R18
        IMAX.U R15, R22, R15
        DMUL R20, R12, R20
        DFMA R24, R14, R16, R20
        SEL R13, R15, R23, P0
        ISETP.LT.U P0, R21, R12
        ST.G2 [R3+12672], R18
        IMAX.U R20, R21, R23
        ST.S  [R4+384], R16
        BAR   1, 32
        LD.S  R14, [R4+384]
        BAR   2, 32
        SEL R17, R23, R16, P3
        @P2 FMAX R17, R23, R15
        @P2 BRA c0_t15, c0_j16
        FMUL R18, R14, R14
        SHL R16, R16, R18
        IMIN.U R25, R24, R24
        ISETP.GE P2, R20, R21
        MOVI R23, 0xffffffff
        @P3 ST.G2 [R3+0], R14
        @P1 BRA c0_t17, c0_j18
        SHR R25, R13, R18
        @P2 BRA c0_t19, c0_j20
        EXIT
        EXIT
        BRA   c0_j20, c0_j20
c0_t19:
        EXIT
        @P1 ST.G2 [R3+8448], R14
        ST.G2 [R3+12672], R17
c0_j20:
        BRA   c0_j18, c0_j18
c0_t17:
        @P3 FFMA R21, R13, R22, R20
        AND R21, R24, R20
        ATOM.S.AND R14, [R6+32], R1
        DFMA R24, R18, R14, R16
c0_j18:
        BRA   c0_j16, c0_j16
c0_t15:
        @P0 BRA c0_t21, c0_j22
        @!P1 BRA c0_t23, c0_j24
        IADD R21, R23, R19
        @P3 EXIT
        MOVI  R7, 22
        ISETP.LE P1, R1, R7
        AND   R7, R1, R2
        ATOM.S.ADD R16, [R6+32], R7
        LD.G2 R25, [R3+4224]
        @!P0 EXIT
        @!P0 EXIT
        MUFU.EX2 R23, R20
        BRA   c0_j24, c0_j24
c0_t23:
        DMUL R16, R12, R20
        ISETP.LT.U P2, R23, R17
        DADD R12, R18, R12
        @!P3 ST.G2 [R3+12672], R19
        @P3 SHR R17, R16, R23
        DADD R14, R20, R12
        @P3 LD.S R15, [R4+128]
        SHL R19, R14, R21
c0_j24:
        BRA   c0_j22, c0_j22
c0_t21:
        @P3 BRA c0_t25, c0_j26
        MOVI  R7, 3
        ISETP.NE P2, R1, R7
        BRA   c0_j26, c0_j26
c0_t25:
        SRA R17, R23, R15
        @!P2 ST.S [R4+128], R23
        @P1 FADD R24, R23, R12
        EXIT
        EXIT
        SHR R16, R22, R24
c0_j26:
c0_j22:
c0_j16:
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
        ST.G1 [R11+1536], R24
        ST.G1 [R11+1664], R25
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        MOVI  R7, 25
        ISETP.NE P1, R1, R7
        MOVI  R7, 23
        ISETP.NE P2, R1, R7
        MOVI  R7, 22
        ISETP.GE P3, R1, R7
        @!P1 BRA c1_t1, c1_j2
        ST.S [R4+768], R22
        ATOM.S.MIN R21, [R6+64], R1
        OR R21, R17, R16
        @!P2 ATOM.S.AND R23, [R6+0], R1
        DADD R18, R12, R12
        IMAX R12, R21, R12
        MOVI  R7, 19
        ISETP.GE P3, R1, R7
        BRA   c1_j2, c1_j2
c1_t1:
        @!P2 LD.S R24, [R4+768]
c1_j2:
        @!P1 HADD2 R19, R13, R21
        DFMA R18, R22, R22, R16
        @P0 BRA c1_t3, c1_j4
        IMAD R24, R21, R25, R14
        BRA   c1_j4, c1_j4
c1_t3:
        @!P2 I2F.U R14, R24
        @P1 LD.G2 R23, [R3+12672]
c1_j4:
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c1_l5:
        ST.G2 [R3+12672], R14
        FSETP.GE P3, R25, R17
        LD.G2 R21, [R3+25344]
        IMAX R24, R24, R13
        ISETP.LT.U P2, R12, R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l5, c1_e6
c1_e6:
        IMAD R18, R15, R23, R16
        ST.S  [R4+768], R14
        BAR   7, 96
        LD.S  R12, [R4+768]
        BAR   0, 96
        ATOM.S.MAX R12, [R6+64], R25
        F2I.U R21, R17
        @P3 AND R20, R21, R15
        ST.G2 [R3+0], R19
        @!P2 ST.S [R4+768], R12
        @P2 HMUL2 R19, R23, R15
        ST.G2 [R3+38016], R25
        @!P2 BRA c1_t7, c1_j8
        ATOM.S.MAX R16, [R6+32], R1
        DFMA R22, R12, R12, R12
        BRA   c1_j8, c1_j8
c1_t7:
        @!P3 ST.G2 [R3+38016], R25
        @!P1 BRA c1_t9, c1_j10
        SEL R15, R19, R25, P1
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c1_l11:
        MOVI  R7, 4
        ISETP.LT P2, R1, R7
        @!P3 DADD R16, R12, R24
        MOVI  R7, 14
        ISETP.NE P0, R1, R7
        ISETP.LE.U P0, R19, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        BRA   c1_j10, c1_j10
c1_t9:
        HMUL2 R17, R16, R21
        ST.G2 [R3+12672], R15
        MOVI  R7, 11
        ISETP.GT P0, R1, R7
        @!P1 DADD R24, R24, R24
        @P1 DMUL R12, R16, R22
        ISETP.GT P1, R18, R19
        FSETP.LE P3, R25, R16
c1_j10:
c1_j8:
        ST.S  [R4+768], R14
        BAR   0, 0
        LD.S  R18, [R4+768]
        BAR   1, 0
        FMAX R20, R19, R25
        FMUL R19, R25, R13
        @!P2 BRA c1_t13, c1_j14
        HFMA2 R24, R18, R18, R19
        @!P3 FADD R24, R24, R19
        @!P0 FMIN R16, R14, R15
        @P3 IADD R15, R17, R20
        @P2 ATOM.S.OR R23, [R6+96], R1
        DFMA R24, R16, R12, R18
        BRA   c1_j14, c1_j14
c1_t13:
        IMAD R20, R22, R23, R16
        @!P2 BRA c1_t15, c1_j16
        @!P2 F2I.U R22, R17
        @P1 F2I.U R12, R17
        MOVI  R7, 3
        AND   R8, R24, R7
        IADD  R8, R8, R2
c1_l17:
        IMIN R19, R21, R12
        IMUL R21, R17, R12
        FSETP.LE P0, R23, R19
        MOVI  R7, 25
        ISETP.EQ P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l17, c1_e18
c1_e18:
        BRA   c1_j16, c1_j16
c1_t15:
        HFMA2 R12, R12, R20, R12
        MOVI  R7, 9
        ISETP.GE P1, R1, R7
        @P1 IMAD R18, R20, R23, R21
c1_j16:
c1_j14:
        LD.G2 R25, [R3+25344]
        ST.S  [R4+1152], R22
        BAR   0, 96
        LD.S  R18, [R4+1152]
        BAR   1, 96
        @!P0 BRA c1_t19, c1_j20
        DMUL R24, R22, R22
        IMAX R23, R14, R19
        @P0 BRA c1_t21, c1_j22
        FMUL R19, R23, R12
        BRA   c1_j22, c1_j22
c1_t21:
        ISETP.LE.U P2, R17, R20
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c1_l23:
        ISETP.LT.U P0, R22, R21
        @!P2 DADD R16, R24, R22
        DMUL R24, R18, R24
        @P2 SEL R20, R21, R12, P2
        FADD R14, R20, R18
        FMAX R12, R22, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l23, c1_e24
c1_e24:
c1_j22:
        BRA   c1_j20, c1_j20
c1_t19:
        FADD R19, R22, R19
        IMAX.U R15, R21, R24
        @!P2 BRA c1_t25, c1_j26
        @!P0 BRA c1_t27, c1_j28
        LD.S R22, [R4+1152]
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c1_l29:
        DFMA R18, R24, R22, R24
        SHR R12, R13, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l29, c1_e30
c1_e30:
        BRA   c1_j28, c1_j28
c1_t27:
        DFMA R20, R20, R14, R12
        @P1 HFMA2 R22, R23, R19, R16
        MOVI R13, 0xff800000
        @P1 ST.G2 [R3+38016], R20
        EXIT
        EXIT
        FFMA R19, R12, R17, R14
c1_j28:
        BRA   c1_j26, c1_j26
c1_t25:
        FMUL R18, R22, R16
        LD.G2 R16, [R3+25344]
        LD.G2 R22, [R3+38016]
        MUFU.SQRT R12, R18
c1_j26:
c1_j20:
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
        EXIT
c2_entry:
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
        MOVI  R7, 768
        IADD  R6, R5, R7
        MOVI  R7, 4
        ISETP.GT P0, R1, R7
        MOVI  R7, 24
        ISETP.LT P1, R1, R7
        MOVI  R7, 16
        ISETP.GE P2, R1, R7
        MOVI  R7, 8
        ISETP.GE P3, R1, R7
        FMIN R27, R19, R12
        LD.G2 R16, [R3+0]
        @!P2 BRA c2_t1, c2_j2
        SRA R23, R15, R23
        BRA   c2_j2, c2_j2
c2_t1:
        MOVI  R7, 25
        ISETP.GT P2, R1, R7
c2_j2:
        IMAX R22, R23, R25
        MOVI  R7, 5
        ISETP.NE P3, R1, R7
        FSETP.GT P2, R22, R13
        F2I.U R21, R27
        DMUL R22, R22, R18
        ST.S  [R4+576], R27
        BAR   3, 0
        LD.S  R18, [R4+576]
        BAR   4, 0
        MOVI  R7, 14
        ISETP.LT P2, R1, R7
        IMAX R17, R16, R18
        FMAX R12, R12, R19
        MOVI  R7, 3
        AND   R8, R27, R7
        IADD  R8, R8, R2
c2_l3:
        MOVI  R7, 10
        ISETP.EQ P3, R1, R7
        HMUL2 R17, R19, R14
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        ST.S  [R4+384], R27
        BAR   3, 0
        LD.S  R17, [R4+384]
        BAR   4, 0
        XOR R22, R26, R27
        MOVI R21, 0xaf71e9c0
        FMUL R22, R27, R21
        DMUL R14, R18, R20
        ISETP.GT.U P1, R12, R16
        MOVI  R7, 30
        ISETP.GT P2, R1, R7
        MOVI  R7, 12
        ISETP.LE P0, R1, R7
        FMIN R18, R21, R17
        SHL R12, R13, R12
        MOVI  R7, 0
        ISETP.GE P3, R1, R7
        ISETP.EQ P2, R12, R23
        ST.S  [R4+576], R19
        BAR   4, 0
        LD.S  R15, [R4+576]
        BAR   5, 0
        HFMA2 R21, R13, R14, R22
        @!P2 BRA c2_t5, c2_j6
        @P0 BRA c2_t7, c2_j8
        @!P1 FMUL R18, R21, R17
        IMAX R26, R21, R15
        BRA   c2_j8, c2_j8
c2_t7:
        MOVI  R7, 31
        ISETP.LE P2, R1, R7
        DMUL R24, R24, R26
        MOVI  R7, 6
        ISETP.GT P1, R1, R7
        @P3 LD.G2 R18, [R3+60]
c2_j8:
        BRA   c2_j6, c2_j6
c2_t5:
        @P1 BRA c2_t9, c2_j10
        EXIT
        @!P0 EXIT
        FMUL R24, R21, R26
        @!P3 LD.G2 R13, [R3+20]
        SEL R27, R17, R25, P1
        BRA   c2_j10, c2_j10
c2_t9:
        DFMA R26, R26, R18, R26
        @!P1 SEL R18, R12, R14, P2
c2_j10:
c2_j6:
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
        MOVI  R7, 1024
        IADD  R6, R5, R7
        MOVI  R7, 15
        ISETP.GT P0, R1, R7
        MOVI  R7, 12
        ISETP.GE P1, R1, R7
        MOVI  R7, 18
        ISETP.GT P2, R1, R7
        MOVI  R7, 17
        ISETP.GT P3, R1, R7
        @P0 BRA c3_t1, c3_j2
        SEL R20, R14, R22, P1
        @P1 LD.G2 R26, [R3+8448]
        ST.G2 [R3+25344], R22
        LD.G2 R22, [R3+25344]
        DADD R12, R18, R16
        IMAD R19, R17, R19, R22
        SHL R26, R20, R22
        MUFU.LG2 R13, R23
        BRA   c3_j2, c3_j2
c3_t1:
        LD.S R23, [R4+256]
        LD.S R19, [R4+768]
c3_j2:
        ST.G0 [R3+0], R25
        @P1 XOR R26, R19, R16
        OR R19, R23, R24
        DFMA R22, R26, R12, R20
        @!P3 LD.S R26, [R4+768]
        IMAD R21, R27, R17, R13
        ISETP.NE P0, R13, R17
        HADD2 R18, R24, R16
        ST.S [R4+512], R12
        IMAX R15, R17, R13
        ST.S  [R4+256], R25
        BAR   3, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R13, [R11+256]
        BAR   4, 64
        LD.S R18, [R4+512]
        SHR R25, R25, R21
        DFMA R26, R16, R18, R12
        ST.G2 [R3+8448], R21
        MOVI  R7, 11
        ISETP.GT P1, R1, R7
        XOR R24, R25, R18
        @P1 FMAX R13, R25, R12
        @P2 SEL R17, R18, R21, P3
        FMIN R24, R20, R14
        DMUL R16, R22, R20
        LD.G2 R12, [R3+16896]
        @!P2 BRA c3_t3, c3_j4
        HFMA2 R24, R14, R23, R24
        FMAX R20, R22, R27
        HMUL2 R12, R20, R12
        IMAD R24, R18, R25, R16
        FSETP.LE P0, R21, R20
        @!P2 IMUL R13, R24, R24
        BRA   c3_j4, c3_j4
c3_t3:
        @!P0 BRA c3_t5, c3_j6
        MOVI  R7, 22
        ISETP.NE P2, R1, R7
        LD.S R24, [R4+0]
        FMUL R20, R15, R23
        @P1 SRA R17, R19, R26
        IMUL R16, R23, R25
        BRA   c3_j6, c3_j6
c3_t5:
        IMAD R25, R14, R27, R24
        XOR R27, R15, R20
c3_j6:
c3_j4:
        ST.S  [R4+256], R20
        BAR   0, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R18, [R11+256]
        BAR   1, 64
        MOVI R12, 0xffffffff
        LD.S R21, [R4+512]
        FSETP.GE P0, R27, R22
        @P0 FADD R22, R13, R17
        FMUL R23, R13, R16
        FMAX R20, R20, R27
        MOVI  R7, 22
        ISETP.NE P2, R1, R7
        SRA R25, R27, R27
        FMUL R21, R24, R25
        FMAX R16, R13, R22
        @P0 BRA c3_t7, c3_j8
        ISUB R14, R26, R25
        MOVI  R7, 20
        ISETP.NE P3, R1, R7
        ST.S [R4+0], R26
        @P0 FMIN R13, R17, R22
        @!P3 FMUL R25, R22, R21
        MOVI  R7, 18
        ISETP.GT P3, R1, R7
        AND   R7, R1, R2
        ATOM.S.MIN.U R12, [R6+96], R7
        BRA   c3_j8, c3_j8
c3_t7:
        I2F.U R22, R19
        SEL R15, R15, R15, P0
        ISUB R20, R24, R20
        OR R23, R19, R15
        IMIN.U R13, R27, R26
c3_j8:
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
c4_entry:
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        MOVI  R7, 6
        ISETP.GE P0, R1, R7
        FSETP.LT P1, R32, R22
        FSETP.LE P2, R17, R15
        MOVI  R7, 4
        ISETP.NE P3, R1, R7
        MUFU.RSQ R21, R28
        FMUL R29, R25, R16
        LD.G2 R30, [R3+0]
        ISETP.LE P3, R32, R31
        @!P2 LD.S R14, [R4+384]
        FMIN R16, R13, R26
        ST.S [R4+0], R20
        @!P2 BRA c4_t1, c4_j2
        LD.G2 R13, [R3+0]
        IMIN.U R23, R28, R25
        BRA   c4_j2, c4_j2
c4_t1:
        @!P0 DADD R16, R26, R28
        FSETP.NE P1, R18, R23
        @P2 ISUB R12, R27, R26
c4_j2:
        F2I R30, R20
        @P2 BRA c4_t3, c4_j4
        MUFU.RCP R13, R29
        BRA   c4_j4, c4_j4
c4_t3:
        ISETP.EQ.U P0, R16, R15
        @!P2 BRA c4_t5, c4_j6
        FMIN R18, R22, R24
        ISETP.GE P1, R21, R24
        BRA   c4_j6, c4_j6
c4_t5:
        ATOM.S.ADD R16, [R6+64], R1
        FADD R20, R31, R18
        @P0 XOR R23, R19, R30
        AND R30, R19, R20
        FSETP.NE P0, R17, R13
        @P3 DMUL R14, R12, R16
c4_j6:
c4_j4:
        ST.S  [R4+0], R22
        BAR   3, 0
        LD.S  R32, [R4+0]
        BAR   4, 0
        FFMA R30, R15, R31, R28
        IMUL R19, R19, R19
        DADD R20, R22, R18
        MOVI  R7, 11
        ISETP.LT P3, R1, R7
        @!P0 BRA c4_t7, c4_j8
        FMIN R12, R28, R27
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c4_l9:
        @P2 BRA c4_t11, c4_j12
        LD.G2 R25, [R3+20]
        FMIN R19, R29, R17
        MOVI R13, 0x00000001
        @P0 HMUL2 R18, R22, R26
        BRA   c4_j12, c4_j12
c4_t11:
        @!P3 FMAX R25, R22, R19
c4_j12:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l9, c4_e10
c4_e10:
        BRA   c4_j8, c4_j8
c4_t7:
        IMAD R18, R22, R32, R23
        ISUB R16, R29, R15
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c4_l13:
        ATOM.S.MAX.U R14, [R6+96], R1
        LD.G2 R19, [R3+20]
        MOVI  R7, 5
        ISETP.LT P1, R1, R7
        @P2 HADD2 R24, R33, R16
        I2F.U R23, R19
        FMUL R28, R25, R33
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l13, c4_e14
c4_e14:
c4_j8:
        ST.S  [R4+384], R28
        BAR   6, 32
        LD.S  R27, [R4+384]
        BAR   7, 32
        @P0 SEL R20, R20, R33, P1
        DFMA R14, R12, R30, R20
        LD.G2 R30, [R3+0]
        FADD R16, R29, R21
        @P3 ST.G2 [R3+0], R33
        ST.G2 [R3+0], R26
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c4_l15:
        DFMA R28, R20, R18, R24
        @!P2 EXIT
        @!P1 BRA c4_t17, c4_j18
        MOVI  R7, 19
        ISETP.GE P3, R1, R7
        IMAD R25, R31, R25, R14
        EXIT
        @!P2 EXIT
        BRA   c4_j18, c4_j18
c4_t17:
        EXIT
        EXIT
        FMIN R20, R16, R18
c4_j18:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l15, c4_e16
c4_e16:
        FSETP.NE P3, R14, R22
        DADD R22, R18, R12
        LD.G2 R24, [R3+22]
        @!P3 I2F R32, R26
        DFMA R24, R14, R30, R32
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
        ST.G1 [R11+1536], R24
        ST.G1 [R11+1664], R25
        ST.G1 [R11+1792], R26
        ST.G1 [R11+1920], R27
        ST.G1 [R11+2048], R28
        ST.G1 [R11+2176], R29
        ST.G1 [R11+2304], R30
        ST.G1 [R11+2432], R31
        ST.G1 [R11+2560], R32
        ST.G1 [R11+2688], R33
        EXIT
