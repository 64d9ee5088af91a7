; random kernels, full-inference, seed 1010
c0_entry:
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        FSETP.LT P0, R14, R13
        FSETP.LT P1, R23, R24
        FSETP.GT P2, R22, R26
        MOVI  R7, 12
        ISETP.GT P3, R1, R7
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c0_l1:
        IDP4A.US R15, R13, R12, R15
        IDP4A.SU R17, R23, R20, R22
        @P2 FMAX R26, R13, R27
        @P3 BRA c0_t3, c0_j4
        @!P0 BRA c0_t5, c0_j6
        FMAX R16, R12, R25
        @!P3 FMAX R27, R27, R26
        IDP4A R21, R12, R19, R18
        @!P0 FMAX R15, R24, R23
        SHR R14, R19, R18
        BRA   c0_j6, c0_j6
c0_t5:
        ISETP.NE.U P1, R23, R16
        LD.G2 R27, [R3+4800]
        SEL R25, R18, R14, P1
        MOVI  R7, 0
        ISETP.LE P3, R1, R7
        @!P0 LD.S R23, [R4+0]
        ST.S [R4+960], R20
c0_j6:
        BRA   c0_j4, c0_j4
c0_t3:
        ISETP.LE P0, R20, R13
        @P0 BRA c0_t7, c0_j8
        @!P1 BRA c0_t9, c0_j10
        ISETP.LE.U P1, R27, R13
        BRA   c0_j10, c0_j10
c0_t9:
        @P2 LD.G2 R17, [R3+0]
        ATOM.G3.ADD R19, [R5+0], R1
        AND   R7, R1, R2
        ATOM.G3.MAX R18, [R5+96], R7
        MOVI  R7, 2
        ISETP.LT P2, R1, R7
        MOVI  R7, 1
        ISETP.LT P1, R1, R7
c0_j10:
        BRA   c0_j8, c0_j8
c0_t7:
        IDP4A.UU R27, R15, R27, R24
        ST.G2 [R3+3200], R15
        IDP4A.US R23, R26, R20, R22
        FMIN R26, R15, R27
        ISETP.GT.U P0, R12, R25
        MOVI  R7, 9
        ISETP.EQ P0, R1, R7
        MOVI  R7, 18
        ISETP.LT P1, R1, R7
c0_j8:
c0_j4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        ST.S  [R4+640], R27
        BAR   5, 0
        LD.S  R19, [R4+640]
        BAR   6, 0
        IDP4A.UU R24, R25, R14, R25
        LD.G2 R15, [R3+4800]
        FMUL R16, R16, R23
        HADD2 R23, R17, R21
        @P0 BRA c0_t11, c0_j12
        LD.G2 R15, [R3+3200]
        LD.S R25, [R4+320]
        ISETP.GE P0, R12, R15
        HADD2 R18, R13, R16
        MOVI  R7, 16
        ISETP.NE P3, R1, R7
        IMAX.U R12, R15, R27
        @P1 IDP4A R16, R23, R22, R17
        ATOM.G3.MIN R20, [R5+64], R26
        BRA   c0_j12, c0_j12
c0_t11:
        SHL R16, R26, R15
        @P3 BRA c0_t13, c0_j14
        SEL R15, R17, R14, P3
        MOVI  R7, 8
        ISETP.EQ P1, R1, R7
        @!P2 BRA c0_t15, c0_j16
        MOVI  R7, 15
        ISETP.LT P1, R1, R7
        IMAX R12, R25, R21
        ISETP.GE P3, R12, R18
        @P3 FMAX R25, R24, R14
        ATOM.G3.ADD R26, [R5+64], R1
        BRA   c0_j16, c0_j16
c0_t15:
        IMIN R19, R21, R17
        IDP4A.UU R27, R26, R20, R17
        ST.G2 [R3+3200], R25
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c0_l17:
        @P3 HMUL2 R16, R24, R23
        FMUL R23, R21, R25
        IDP4A R13, R23, R25, R15
        LD.G2 R20, [R3+3200]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l17, c0_e18
c0_e18:
c0_j16:
        BRA   c0_j14, c0_j14
c0_t13:
        IMAD R18, R25, R19, R27
        @!P3 HMUL2 R18, R27, R26
        FMIN R25, R26, R26
        FADD R21, R17, R13
        IDP4A.SU R25, R26, R25, R19
        @!P0 LD.G2 R18, [R3+0]
c0_j14:
c0_j12:
        ST.S  [R4+320], R19
        BAR   7, 0
        LD.S  R26, [R4+320]
        BAR   0, 0
        @!P2 IDP4A.SU R22, R18, R24, R24
        XOR R18, R13, R15
        FMIN R22, R20, R23
        SHL R18, R14, R13
        IMAX R22, R23, R24
        @!P2 ST.S [R4+640], R12
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c0_l19:
        EXIT
        SHL R21, R25, R25
        @!P1 SHL R23, R23, R23
        ATOM.G3.XOR R18, [R5+64], R1
        ATOM.G3.MAX R14, [R5+96], R22
        FFMA R12, R12, R25, R21
        @!P3 IADD R17, R12, R27
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l19, c0_e20
c0_e20:
        SEL R17, R20, R26, P3
        @P1 ATOM.S.EXCH R16, [R6+0], R13
        @P0 BRA c0_t21, c0_j22
        @!P3 IDP4A.SU R13, R26, R21, R27
        FSETP.GE P1, R20, R22
        IMAX.U R15, R16, R22
        @P1 BRA c0_t23, c0_j24
        @!P3 F2I.U R25, R18
        ISETP.GE.U P2, R17, R14
        OR R15, R14, R20
        OR R23, R13, R24
        MOVI  R7, 9
        ISETP.EQ P2, R1, R7
        HFMA2 R24, R19, R19, R27
        BRA   c0_j24, c0_j24
c0_t23:
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l25:
        LD.S R18, [R4+0]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l25, c0_e26
c0_e26:
c0_j24:
        BRA   c0_j22, c0_j22
c0_t21:
        XOR R16, R21, R22
        @!P3 LD.G2 R25, [R3+3200]
        @!P3 IMAX.U R24, R19, R24
c0_j22:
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
        EXIT
c1_entry:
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
        MOVI  R7, 2
        ISETP.GT P0, R1, R7
        FSETP.GE P1, R20, R16
        FSETP.GE P2, R19, R24
        MOVI  R7, 18
        ISETP.GT P3, R1, R7
        MOVI  R7, 3
        ISETP.GE P3, R1, R7
        ST.G2 [R3+0], R15
        @!P1 BRA c1_t1, c1_j2
        SHL R13, R16, R27
        BRA   c1_j2, c1_j2
c1_t1:
        @P2 IMAX R19, R17, R32
        IMIN.U R32, R26, R19
        ISETP.GT P1, R15, R16
        SEL R31, R32, R18, P1
        ATOM.G3.MIN R14, [R5+0], R1
        ISETP.GT P2, R26, R16
        FMAX R32, R14, R23
        MOVI  R7, 0
        ISETP.EQ P2, R1, R7
c1_j2:
        IDP4A R27, R33, R33, R13
        IDP4A.UU R25, R30, R25, R14
        ST.S  [R4+384], R23
        BAR   3, 96
        LD.S  R26, [R4+384]
        BAR   4, 96
        @P1 BRA c1_t3, c1_j4
        MOVI R24, 0x80000000
        @P3 IDP4A.UU R30, R19, R21, R33
        FSETP.LE P3, R13, R21
        MOV R30, R29
        I2F R32, R32
        FADD R16, R30, R20
        ISETP.NE.U P2, R22, R25
        BRA   c1_j4, c1_j4
c1_t3:
        LD.G2 R25, [R3+24]
        IMAX R22, R15, R31
        FMUL R13, R28, R18
        @P3 HADD2 R13, R18, R15
        HADD2 R16, R15, R30
        ATOM.G3.OR R33, [R5+64], R1
        SEL R12, R19, R30, P0
c1_j4:
        ST.S  [R4+0], R28
        BAR   4, 96
        LD.S  R16, [R4+0]
        BAR   5, 96
        MOVI  R7, 29
        ISETP.EQ P1, R1, R7
        FFMA R18, R32, R25, R16
        @!P0 ATOM.G3.MIN R27, [R5+0], R1
        @P2 BRA c1_t5, c1_j6
        HADD2 R28, R19, R18
        LD.G2 R32, [R3+24]
        BRA   c1_j6, c1_j6
c1_t5:
        IADD R20, R24, R27
        IADD R31, R27, R21
        AND R23, R13, R32
        ATOM.G3.MAX.U R22, [R5+96], R1
        IDP4A R13, R25, R16, R25
        EXIT
        @P3 HADD2 R12, R14, R22
c1_j6:
        ST.S [R4+384], R25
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
c2_entry:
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
        FSETP.GE P0, R15, R16
        FSETP.EQ P1, R17, R19
        FSETP.LT P2, R14, R14
        MOVI  R7, 20
        ISETP.NE P3, R1, R7
        @!P1 BRA c2_t1, c2_j2
        @!P1 BRA c2_t3, c2_j4
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c2_l5:
        IMAX R12, R16, R17
        AND   R7, R1, R2
        @P2 ATOM.S.ADD R15, [R6+32], R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        BRA   c2_j4, c2_j4
c2_t3:
        @P2 BRA c2_t7, c2_j8
        @!P2 FMAX R14, R13, R16
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c2_l9:
        F2I.U R13, R17
        IDP4A.UU R17, R19, R16, R12
        @!P2 IDP4A.US R18, R17, R14, R19
        @P1 FMIN R15, R15, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l9, c2_e10
c2_e10:
        BRA   c2_j8, c2_j8
c2_t7:
        @P2 ST.S [R4+384], R15
        IMIN R19, R12, R16
c2_j8:
c2_j4:
        BRA   c2_j2, c2_j2
c2_t1:
        @!P2 IDP4A.SU R13, R18, R16, R12
        @!P1 BRA c2_t11, c2_j12
        IDP4A R13, R17, R14, R12
        AND   R7, R1, R2
        ATOM.G3.MIN R14, [R5+64], R7
        ISETP.GT.U P3, R16, R19
        IDP4A R17, R17, R19, R12
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l13:
        @!P1 FMUL R12, R19, R14
        SEL R12, R14, R15, P2
        ISETP.EQ.U P2, R18, R16
        IMAX.U R19, R19, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
        BRA   c2_j12, c2_j12
c2_t11:
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c2_l15:
        F2I.U R17, R13
        I2F.U R16, R16
        MOVI R14, 0xff800000
        @!P0 F2I.U R13, R19
        LD.G2 R13, [R3+40]
        LD.G2 R13, [R3+20]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l15, c2_e16
c2_e16:
c2_j12:
c2_j2:
        ST.S  [R4+384], R14
        BAR   0, 0
        LD.S  R14, [R4+384]
        BAR   1, 0
        @P2 FFMA R12, R16, R12, R18
        HMUL2 R18, R19, R15
        IMUL R19, R13, R17
        HMUL2 R17, R16, R18
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c2_l17:
        LD.G2 R14, [R3+40]
        MOVI  R7, 3
        AND   R9, R18, R7
        IADD  R9, R9, R2
c2_l19:
        ATOM.G3.MIN R12, [R5+0], R14
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l19, c2_e20
c2_e20:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l17, c2_e18
c2_e18:
        FMUL R16, R13, R15
        @P2 ST.G2 [R3+60], R17
        @!P1 BRA c2_t21, c2_j22
        HFMA2 R15, R17, R18, R13
        LD.S R13, [R4+384]
        BRA   c2_j22, c2_j22
c2_t21:
        FSETP.GE P2, R19, R14
        IADD R12, R19, R13
        @P2 BRA c2_t23, c2_j24
        @!P2 SEL R17, R13, R19, P0
        BRA   c2_j24, c2_j24
c2_t23:
        IMAD R14, R15, R13, R19
        EXIT
c2_j24:
c2_j22:
        @!P3 IMAX R15, R14, R17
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
        EXIT
c3_entry:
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        FSETP.LT P0, R13, R27
        MOVI  R7, 4
        ISETP.NE P1, R1, R7
        MOVI  R7, 18
        ISETP.GE P2, R1, R7
        MOVI  R7, 6
        ISETP.LT P3, R1, R7
        @!P1 IDP4A R13, R18, R24, R24
        @!P0 IDP4A.SU R27, R14, R21, R20
        @!P3 BRA c3_t1, c3_j2
        LD.G2 R21, [R3+4000]
        AND   R7, R1, R2
        ATOM.S.AND R27, [R6+64], R7
        IDP4A.UU R14, R23, R24, R23
        IMAD R16, R23, R15, R22
        LD.G2 R28, [R3+12000]
        BRA   c3_j2, c3_j2
c3_t1:
        MOVI  R7, 15
        ISETP.GE P1, R1, R7
c3_j2:
        ISETP.LT.U P2, R23, R23
        ISETP.LE.U P3, R22, R23
        SHL R23, R21, R26
        MOVI  R7, 24
        ISETP.LT P1, R1, R7
        ST.S  [R4+800], R24
        BAR   0, 0
        LD.S  R24, [R4+800]
        BAR   1, 0
        FADD R12, R13, R25
        IDP4A.UU R28, R18, R29, R17
        @!P3 IMAD R17, R21, R25, R24
        FMUL R17, R20, R15
        @!P2 HADD2 R17, R19, R18
        LD.S R23, [R4+800]
        @P2 LD.S R19, [R4+800]
        SEL R14, R29, R14, P2
        FFMA R26, R21, R21, R28
        ISETP.LT.U P3, R23, R20
        SHR R15, R21, R27
        @P3 OR R15, R14, R26
        HMUL2 R23, R21, R29
        ATOM.G3.MIN R16, [R5+32], R25
        ST.S  [R4+2400], R13
        BAR   2, 0
        LD.S  R28, [R4+2400]
        BAR   3, 0
        @P0 ST.G2 [R3+0], R14
        HMUL2 R21, R26, R21
        @P2 BRA c3_t3, c3_j4
        IMAD R27, R26, R18, R17
        BRA   c3_j4, c3_j4
c3_t3:
        HFMA2 R12, R20, R19, R26
        F2I.U R18, R19
c3_j4:
        I2F.U R22, R21
        IMIN R23, R24, R22
        MOVI  R7, 16
        ISETP.LT P0, R1, R7
        @P2 FMUL R14, R19, R14
        @P0 IMIN.U R15, R12, R22
        ISETP.NE P0, R12, R16
        @P3 LD.G2 R15, [R3+0]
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
        EXIT
c4_entry:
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        MOVI  R7, 14
        ISETP.GT P0, R1, R7
        MOVI  R7, 18
        ISETP.LT P1, R1, R7
        MOVI  R7, 18
        ISETP.NE P2, R1, R7
        MOVI  R7, 12
        ISETP.NE P3, R1, R7
        @P0 BRA c4_t1, c4_j2
        ST.S [R4+960], R23
        MOVI  R7, 25
        ISETP.GT P1, R1, R7
        BRA   c4_j2, c4_j2
c4_t1:
        @P0 BRA c4_t3, c4_j4
        @P3 FADD R20, R21, R19
        @P0 AND R16, R21, R18
        FSETP.GE P1, R25, R22
        BRA   c4_j4, c4_j4
c4_t3:
        @!P0 IMAX R19, R13, R13
c4_j4:
        ISETP.NE P2, R16, R16
c4_j2:
        @P2 IDP4A.SU R24, R13, R17, R17
        @!P1 MOVI R17, 0xff800000
        SHL R20, R19, R21
        IMIN R17, R17, R20
        AND   R7, R1, R2
        ATOM.S.XOR R24, [R6+32], R7
        ST.S [R4+960], R17
        MOVI  R7, 3
        AND   R8, R25, R7
        IADD  R8, R8, R2
c4_l5:
        ST.G2 [R3+20], R12
        MOVI  R7, 23
        ISETP.GE P2, R1, R7
        MOVI  R7, 28
        ISETP.NE P1, R1, R7
        @P0 BRA c4_t7, c4_j8
        IMUL R18, R12, R25
        IMAX.U R16, R16, R22
        BRA   c4_j8, c4_j8
c4_t7:
        LD.G2 R25, [R3+40]
c4_j8:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l5, c4_e6
c4_e6:
        ISUB R23, R14, R14
        @!P2 MOVI R21, 0x00000001
        MOVI  R7, 8
        ISETP.LE P1, R1, R7
        @!P1 BRA c4_t9, c4_j10
        MOVI  R7, 7
        ISETP.GE P1, R1, R7
        @P3 LD.G2 R12, [R3+20]
        BRA   c4_j10, c4_j10
c4_t9:
        ATOM.S.AND R21, [R6+0], R1
c4_j10:
        LD.S R20, [R4+320]
        @P1 IADD R24, R23, R23
        @P1 FMAX R14, R14, R23
        IMIN.U R14, R13, R19
        ATOM.G3.AND R21, [R5+0], R25
        MOVI R24, 0x7c00fc00
        @!P2 ST.S [R4+960], R21
        @P1 SEL R22, R22, R25, P2
        IMAX.U R16, R13, R16
        OR R19, R17, R16
        ST.S  [R4+320], R18
        BAR   1, 0
        LD.S  R24, [R4+320]
        BAR   2, 0
        MOVI  R7, 31
        ISETP.LE P0, R1, R7
        IMIN R23, R23, R14
        FSETP.EQ P0, R22, R23
        FFMA R20, R24, R12, R22
        MUFU.EX2 R15, R14
        HADD2 R25, R22, R13
        FADD R21, R22, R19
        @!P3 LD.S R20, [R4+320]
        @P0 HFMA2 R16, R15, R18, R15
        @!P3 ST.S [R4+960], R20
        AND   R7, R1, R2
        ATOM.G3.CAS R18, [R5+64], R7, R1
        MOVI  R7, 28
        ISETP.NE P1, R1, R7
        IADD R24, R12, R17
        @P2 BRA c4_t11, c4_j12
        LD.G2 R20, [R3+0]
        HMUL2 R13, R17, R19
        ATOM.S.OR R24, [R6+32], R1
        BRA   c4_j12, c4_j12
c4_t11:
        @!P1 IMIN R25, R23, R14
        F2I.U R15, R14
        MOVI  R7, 31
        ISETP.NE P1, R1, R7
        IDP4A.US R15, R19, R23, R23
        IDP4A.UU R12, R19, R20, R18
        ISETP.GT P1, R14, R12
        @P0 BRA c4_t13, c4_j14
        MOVI  R7, 29
        ISETP.GE P0, R1, R7
        IMUL R15, R19, R25
        BRA   c4_j14, c4_j14
c4_t13:
        @!P1 BRA c4_t15, c4_j16
        ISETP.LT P3, R18, R23
        MOVI  R7, 30
        ISETP.LE P2, R1, R7
        F2I.U R20, R13
        @P2 ST.S [R4+320], R13
        MUFU.COS R23, R17
        OR R20, R12, R15
        IADD R16, R12, R20
        @!P3 ST.S [R4+960], R20
        BRA   c4_j16, c4_j16
c4_t15:
        AND R18, R22, R24
        @P3 IMAD R18, R21, R22, R20
c4_j16:
c4_j14:
c4_j12:
        @!P2 IMAX R21, R14, R19
        ST.G2 [R3+60], R19
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c4_l17:
        AND   R7, R1, R2
        ATOM.G3.CAS R19, [R5+32], R7, R12
        IMAD R12, R14, R24, R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l17, c4_e18
c4_e18:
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
        EXIT
