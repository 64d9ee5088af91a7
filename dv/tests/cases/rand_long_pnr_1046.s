; random kernels, pnr-compute, seed 1046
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
        MOVI  R7, 528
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
        ISETP.LT P0, R1, R7
        FSETP.NE P1, R20, R17
        FSETP.LT P2, R32, R20
        MOVI  R7, 8
        ISETP.GT P3, R1, R7
        SHR R30, R17, R27
        LD.S R17, [R4+768]
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c0_l1:
        FMAX R23, R15, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        FMUL R18, R33, R14
        @!P0 XOR R13, R17, R19
        MOVI  R7, 1
        ISETP.GE P3, R1, R7
        @!P3 ATOM.G3.XOR R17, [R5+32], R1
        @!P1 FMAX R20, R16, R30
        ISETP.GT P1, R33, R29
        @P1 DFMA R16, R30, R24, R24
        @P3 HMUL2 R22, R33, R30
        ST.S  [R4+1152], R27
        BAR   2, 0
        LD.S  R30, [R4+1152]
        BAR   3, 0
        FADD R30, R15, R12
        DADD R22, R24, R20
        LD.S R18, [R4+768]
        SRA R14, R25, R33
        AND R30, R19, R32
        FMUL R33, R17, R25
        @!P0 BRA c0_t3, c0_j4
        AND   R7, R1, R2
        ATOM.G3.MIN R25, [R5+64], R7
        LD.S R29, [R4+384]
        @P0 IADD R22, R30, R25
        @!P3 HMUL2 R22, R27, R19
        @P3 SEL R12, R32, R29, P0
        @!P0 DADD R32, R24, R26
        SEL R19, R16, R12, P0
        @P1 ST.S [R4+1152], R30
        BRA   c0_j4, c0_j4
c0_t3:
        MOV R20, R26
        LD.S R19, [R4+768]
c0_j4:
        ST.S  [R4+0], R33
        BAR   1, 96
        LD.S  R18, [R4+0]
        BAR   2, 96
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t5, c0_j6
        IMIN R29, R25, R24
        BRA   c0_j6, c0_j6
c0_t5:
        @!P0 FFMA R19, R29, R16, R20
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t7, c0_j8
        FMAX R16, R12, R17
        BRA   c0_j8, c0_j8
c0_t7:
        @P0 XOR R30, R31, R24
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t9, c0_j10
        IMAX.U R23, R17, R13
        BRA   c0_j10, c0_j10
c0_t9:
        I2F.U R27, R32
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t11, c0_j12
        @!P3 IMAD R13, R13, R24, R16
        BRA   c0_j12, c0_j12
c0_t11:
        SHL R25, R24, R18
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t13, c0_j14
        @!P1 F2I.U R29, R26
        BRA   c0_j14, c0_j14
c0_t13:
        DFMA R26, R24, R30, R30
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t15, c0_j16
        IMAX R19, R17, R19
        BRA   c0_j16, c0_j16
c0_t15:
        DADD R12, R26, R32
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t17, c0_j18
        @!P0 FADD R19, R18, R21
        BRA   c0_j18, c0_j18
c0_t17:
        HFMA2 R23, R14, R23, R19
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t19, c0_j20
        @!P0 I2F R27, R29
        BRA   c0_j20, c0_j20
c0_t19:
        MOVI R31, 0x80000001
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t21, c0_j22
        MOVI R16, 0x3c003c00
        BRA   c0_j22, c0_j22
c0_t21:
        @!P1 MUFU.COS R25, R29
        HFMA2 R13, R23, R22, R16
c0_j22:
        @!P2 DMUL R18, R28, R26
c0_j20:
        SHL R26, R33, R31
c0_j18:
        @!P2 FMUL R14, R18, R19
c0_j16:
        FFMA R14, R19, R21, R31
c0_j14:
        SHR R21, R18, R13
c0_j12:
        FMAX R28, R15, R16
c0_j10:
        FFMA R26, R20, R22, R30
c0_j8:
        @P0 SHR R23, R16, R20
c0_j6:
        ISETP.GT.U P3, R26, R12
        F2I R31, R32
        @P3 BRA c0_t23, c0_j24
        DFMA R14, R24, R30, R28
        BRA   c0_j24, c0_j24
c0_t23:
        SRA R27, R23, R30
        @P2 ST.S [R4+768], R13
        DADD R24, R16, R28
        AND   R7, R1, R2
        ATOM.S.EXCH R24, [R6+64], R7
        @P1 BRA c0_t25, c0_j26
        EXIT
        @P0 SEL R15, R33, R17, P3
        MUFU.SQRT R23, R12
        DADD R30, R12, R32
        BRA   c0_j26, c0_j26
c0_t25:
        LD.G2 R12, [R3+264]
        @P3 LD.S R16, [R4+0]
        @P3 ATOM.S.XOR R33, [R6+64], R28
c0_j26:
c0_j24:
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
        ST.G1 [R11+6912], R30
        ST.G1 [R11+7296], R31
        ST.G1 [R11+7680], R32
        ST.G1 [R11+8064], R33
        EXIT
c1_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 32
        IMUL  R3, R0, R7
        LD.G0 R12, [R3+0]
        LD.G0 R13, [R3+4]
        LD.G0 R14, [R3+8]
        LD.G0 R15, [R3+12]
        LD.G0 R16, [R3+16]
        LD.G0 R17, [R3+20]
        LD.G0 R18, [R3+24]
        LD.G0 R19, [R3+28]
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
        MOVI  R7, 2
        ISETP.NE P0, R1, R7
        FSETP.GT P1, R12, R16
        FSETP.GT P2, R14, R17
        MOVI  R7, 6
        ISETP.GE P3, R1, R7
        @!P0 BRA c1_t1, c1_j2
        ATOM.G3.MAX.U R15, [R5+64], R1
        DFMA R12, R12, R14, R12
        I2F.U R17, R12
        @!P1 MUFU.SIN R12, R12
        @!P0 SHL R19, R16, R19
        ISETP.EQ.U P2, R13, R19
        BRA   c1_j2, c1_j2
c1_t1:
        AND R17, R13, R18
        @!P2 FFMA R15, R19, R18, R19
        SEL R19, R12, R19, P2
        @!P0 I2F R18, R16
        @P2 FMIN R16, R18, R18
        @!P0 LD.S R18, [R4+384]
c1_j2:
        @!P1 BRA c1_t3, c1_j4
        ST.S [R4+0], R18
        @P1 HADD2 R14, R14, R13
        @P1 SEL R15, R15, R15, P2
        FSETP.GT P1, R14, R14
        ISETP.LE P0, R17, R18
        ATOM.S.AND R17, [R6+64], R15
        DFMA R16, R12, R16, R18
        BRA   c1_j4, c1_j4
c1_t3:
        I2F R18, R12
        IMIN.U R16, R14, R12
        LD.S R14, [R4+192]
        LD.G2 R17, [R3+192]
c1_j4:
        ST.S  [R4+0], R17
        BAR   6, 0
        LD.S  R17, [R4+0]
        BAR   7, 0
        F2I R16, R12
        FMUL R19, R15, R19
        FMIN R13, R18, R18
        @!P2 HMUL2 R12, R16, R13
        DMUL R16, R12, R14
        FSETP.EQ P1, R17, R13
        ISETP.LT P0, R13, R18
        @!P2 BRA c1_t5, c1_j6
        DFMA R14, R18, R18, R12
        FMIN R15, R17, R15
        BRA   c1_j6, c1_j6
c1_t5:
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c1_l7:
        MOVI  R7, 17
        ISETP.GT P1, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l7, c1_e8
c1_e8:
c1_j6:
        MOVI  R7, 18
        ISETP.GE P2, R1, R7
        ISETP.LT P0, R15, R15
        FADD R13, R12, R18
        @!P0 DFMA R12, R18, R18, R16
        FFMA R12, R15, R16, R14
        ISETP.GE P3, R15, R17
        ST.S  [R4+576], R14
        BAR   2, 0
        LD.S  R17, [R4+576]
        BAR   3, 0
        IMIN.U R16, R17, R13
        @P3 BRA c1_t9, c1_j10
        MOVI  R7, 0
        ISETP.NE P3, R1, R7
        LD.G2 R19, [R3+192]
        LD.G2 R13, [R3+384]
        AND   R7, R1, R2
        @!P1 ATOM.G3.MIN.U R14, [R5+96], R7
        @!P0 BRA c1_t11, c1_j12
        LD.G2 R15, [R3+576]
        @P0 DFMA R14, R18, R14, R14
        ST.S [R4+0], R19
        FMIN R18, R12, R19
        IMIN.U R12, R15, R17
        ATOM.S.MIN.U R19, [R6+0], R1
        @P1 DFMA R14, R16, R16, R12
        BRA   c1_j12, c1_j12
c1_t11:
        IMAX R17, R19, R16
        LD.G2 R13, [R3+192]
c1_j12:
        BRA   c1_j10, c1_j10
c1_t9:
        XOR R12, R15, R15
        SRA R15, R12, R12
        @P1 SEL R18, R12, R16, P0
c1_j10:
        FMAX R15, R12, R16
        @P0 IMAX R12, R14, R15
        @P3 SRA R16, R14, R14
        ST.S  [R4+576], R12
        BAR   6, 0
        LD.S  R12, [R4+576]
        BAR   7, 0
        @P1 MUFU.LG2 R19, R14
        @!P1 MOVI R18, 0x1ff70aa3
        HMUL2 R18, R19, R18
        LD.S R17, [R4+192]
        IMAD R12, R18, R14, R14
        LD.G2 R15, [R3+384]
        FFMA R17, R16, R18, R12
        ATOM.G3.XOR R15, [R5+96], R17
        @P0 BRA c1_t13, c1_j14
        SRA R15, R18, R13
        EXIT
        DFMA R14, R18, R18, R16
        EXIT
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l15:
        @P2 HADD2 R17, R19, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l15, c1_e16
c1_e16:
        BRA   c1_j14, c1_j14
c1_t13:
        ATOM.G3.CAS R19, [R5+64], R1, R1
        @!P1 MOV R16, R19
c1_j14:
        LD.S R13, [R4+576]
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
        EXIT
c2_entry:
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        FSETP.LE P0, R27, R30
        FSETP.LT P1, R29, R23
        FSETP.EQ P2, R32, R17
        MOVI  R7, 17
        ISETP.GT P3, R1, R7
        LD.G2 R28, [R3+3200]
        AND R22, R13, R17
        DMUL R14, R30, R16
        IMAX.U R14, R33, R13
        @P1 BRA c2_t1, c2_j2
        @P2 SEL R21, R19, R25, P1
        FMUL R12, R15, R23
        DADD R26, R22, R16
        FMAX R32, R13, R16
        MOVI  R7, 13
        ISETP.GT P3, R1, R7
        BRA   c2_j2, c2_j2
c2_t1:
        ST.S [R4+640], R19
        DFMA R16, R30, R18, R16
        ST.G2 [R3+3200], R21
        @P3 BRA c2_t3, c2_j4
        F2I R16, R19
        AND   R7, R1, R2
        @P2 ATOM.G3.EXCH R28, [R5+96], R7
        @P2 FMUL R25, R26, R19
        ATOM.G3.MAX.U R23, [R5+64], R1
        FSETP.GE P3, R23, R28
        BRA   c2_j4, c2_j4
c2_t3:
        DMUL R20, R32, R24
        DMUL R18, R14, R18
        FFMA R26, R21, R29, R13
        MOVI  R7, 6
        ISETP.GE P0, R1, R7
c2_j4:
c2_j2:
        ST.S  [R4+320], R27
        BAR   3, 0
        LD.S  R15, [R4+320]
        BAR   4, 0
        LD.G2 R14, [R3+4800]
        AND   R7, R1, R2
        ATOM.G3.MIN.U R21, [R5+96], R7
        IMIN.U R18, R13, R12
        IADD R12, R15, R23
        IMIN R17, R19, R33
        ATOM.S.OR R26, [R6+64], R29
        ATOM.G3.MAX R27, [R5+64], R27
        ST.G2 [R3+0], R26
        FFMA R13, R14, R24, R29
        ISETP.NE P3, R23, R32
        IMUL R33, R16, R28
        DFMA R30, R32, R20, R14
        @!P0 IMUL R15, R22, R21
        MOVI  R7, 3
        AND   R8, R27, R7
        IADD  R8, R8, R2
c2_l5:
        ISETP.GT.U P0, R16, R26
        ISETP.GE.U P2, R32, R17
        IMIN R18, R26, R25
        ISETP.LT P1, R31, R28
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        @!P0 DMUL R30, R20, R30
        LD.S R14, [R4+960]
        ST.S  [R4+0], R21
        BAR   4, 0
        LD.S  R13, [R4+0]
        BAR   5, 0
        @!P3 BRA c2_t7, c2_j8
        ISETP.LT P2, R27, R26
        @!P3 FFMA R31, R19, R26, R32
        DADD R20, R24, R24
        DADD R30, R30, R16
        I2F R20, R25
        @!P2 HFMA2 R13, R13, R14, R27
        DFMA R20, R16, R22, R14
        FMIN R29, R17, R13
        BRA   c2_j8, c2_j8
c2_t7:
        @P3 BRA c2_t9, c2_j10
        @P2 DMUL R30, R26, R14
        BRA   c2_j10, c2_j10
c2_t9:
        @!P2 IMAD R12, R33, R27, R20
        MOVI  R7, 13
        ISETP.LE P1, R1, R7
        FMUL R25, R32, R15
        DADD R24, R26, R20
c2_j10:
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l11:
        @P2 EXIT
        HMUL2 R33, R27, R25
        AND R15, R18, R20
        DFMA R14, R26, R26, R24
        @P0 FMUL R18, R26, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l11, c2_e12
c2_e12:
c2_j8:
        MOVI  R7, 2
        SHL   R11, R0, R7
        ST.G1 [R11+0], R12
        ST.G1 [R11+320], R13
        ST.G1 [R11+640], R14
        ST.G1 [R11+960], R15
        ST.G1 [R11+1280], R16
        ST.G1 [R11+1600], R17
        ST.G1 [R11+1920], R18
        ST.G1 [R11+2240], R19
        ST.G1 [R11+2560], R20
        ST.G1 [R11+2880], R21
        ST.G1 [R11+3200], R22
        ST.G1 [R11+3520], R23
        ST.G1 [R11+3840], R24
        ST.G1 [R11+4160], R25
        ST.G1 [R11+4480], R26
        ST.G1 [R11+4800], R27
        ST.G1 [R11+5120], R28
        ST.G1 [R11+5440], R29
        ST.G1 [R11+5760], R30
        ST.G1 [R11+6080], R31
        ST.G1 [R11+6400], R32
        ST.G1 [R11+6720], R33
        EXIT
