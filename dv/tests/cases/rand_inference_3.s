; random kernels, full-inference, seed 3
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        FSETP.LT P0, R15, R20
        MOVI  R7, 4
        ISETP.NE P1, R1, R7
        FSETP.LE P2, R20, R13
        MOVI  R7, 3
        ISETP.GE P3, R1, R7
        FMUL R27, R13, R14
        HFMA2 R20, R18, R23, R23
        @!P0 ST.S [R4+768], R12
        FMIN R13, R14, R16
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c0_l1:
        ISETP.EQ.U P3, R13, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        @P0 MOVI R22, 0x3c003c00
        FFMA R19, R17, R27, R18
        @!P2 BRA c0_t3, c0_j4
        ISUB R23, R17, R17
        SHR R15, R27, R27
        ST.G2 [R3+0], R25
        ST.S [R4+1152], R22
        AND R15, R26, R19
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c0_l5:
        @!P2 ST.S [R4+0], R21
        IMIN.U R23, R21, R18
        @P0 BRA c0_t7, c0_j8
        IMAX.U R15, R21, R26
        ATOM.S.OR R25, [R6+96], R25
        @P3 MUFU.SIN R18, R12
        LD.G2 R14, [R3+1152]
        BRA   c0_j8, c0_j8
c0_t7:
        IDP4A.US R16, R16, R25, R27
c0_j8:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l5, c0_e6
c0_e6:
        BRA   c0_j4, c0_j4
c0_t3:
        @!P0 ATOM.S.ADD R27, [R6+96], R15
        IMUL R14, R26, R14
        SRA R12, R14, R13
c0_j4:
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l9:
        IMIN R12, R21, R22
        ST.G2 [R3+0], R13
        FSETP.GE P1, R22, R23
        SHR R12, R25, R12
        ISETP.GE P0, R27, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l9, c0_e10
c0_e10:
        LD.S R22, [R4+0]
        IADD R26, R21, R25
        ST.S  [R4+768], R14
        BAR   7, 0
        LD.S  R18, [R4+768]
        BAR   0, 0
        FFMA R21, R27, R20, R17
        IDP4A.UU R12, R24, R27, R16
        @P3 SEL R22, R13, R16, P0
        ISETP.GE P2, R19, R24
        @P0 ATOM.S.EXCH R14, [R6+32], R1
        LD.G2 R25, [R3+2304]
        I2F R25, R24
        ISETP.GT P2, R12, R24
        IDP4A.US R17, R17, R27, R25
        FMAX R15, R16, R23
        ST.G2 [R3+1152], R13
        @!P0 I2F.U R26, R20
        FADD R18, R27, R16
        @P1 BRA c0_t11, c0_j12
        IADD R25, R14, R27
        FMUL R27, R17, R17
        IDP4A.US R17, R16, R14, R24
        MOVI  R7, 3
        AND   R8, R27, R7
        IADD  R8, R8, R2
c0_l13:
        @!P2 BRA c0_t15, c0_j16
        MOVI  R7, 3
        AND   R9, R23, R7
        IADD  R9, R9, R2
c0_l17:
        @!P0 F2I R12, R26
        OR R18, R15, R20
        ATOM.S.OR R19, [R6+0], R1
        IDP4A.SU R16, R19, R18, R26
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c0_l17, c0_e18
c0_e18:
        BRA   c0_j16, c0_j16
c0_t15:
        @!P0 MOVI R20, 0x80000000
        @!P0 BRA c0_t19, c0_j20
        AND R17, R12, R18
        EXIT
        BRA   c0_j20, c0_j20
c0_t19:
        IDP4A.UU R20, R18, R25, R22
        IMAX R21, R22, R19
c0_j20:
c0_j16:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l13, c0_e14
c0_e14:
        BRA   c0_j12, c0_j12
c0_t11:
        ST.S [R4+384], R13
        @P2 IDP4A R24, R25, R24, R17
c0_j12:
        LD.G2 R13, [R3+3456]
        AND   R7, R1, R2
        ATOM.S.MIN.U R26, [R6+96], R7
        LD.G2 R20, [R3+0]
        LD.G2 R14, [R3+3456]
        ISETP.LT.U P2, R12, R15
        @!P0 FMUL R26, R15, R16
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        MOVI  R7, 16
        ISETP.GT P0, R1, R7
        FSETP.GE P1, R21, R14
        FSETP.EQ P2, R17, R14
        MOVI  R7, 20
        ISETP.NE P3, R1, R7
        FMIN R15, R18, R23
        FADD R17, R12, R18
        HADD2 R14, R20, R22
        LD.G2 R18, [R3+60]
        @!P2 FFMA R17, R12, R12, R21
        MOVI  R7, 10
        ISETP.LE P1, R1, R7
        HADD2 R18, R16, R16
        FSETP.EQ P0, R22, R19
        FFMA R15, R13, R23, R13
        FFMA R23, R12, R23, R14
        IDP4A.SU R14, R12, R15, R13
        @P1 FMIN R17, R23, R19
        @!P3 IADD R19, R17, R23
        IMUL R22, R16, R20
        @P1 ST.S [R4+1600], R14
        IDP4A.UU R23, R18, R14, R13
        IMIN R17, R19, R12
        @P1 ST.S [R4+800], R20
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c1_l1:
        ISETP.EQ.U P0, R15, R15
        ST.S [R4+1600], R23
        IMAD R16, R14, R17, R13
        MOVI  R7, 20
        ISETP.EQ P2, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l1, c1_e2
c1_e2:
        ST.S  [R4+800], R15
        BAR   5, 0
        LD.S  R13, [R4+800]
        BAR   6, 0
        IADD R14, R14, R16
        IMAD R12, R12, R18, R20
        @P0 LD.G2 R20, [R3+60]
        ISETP.GE P0, R14, R15
        FMIN R12, R18, R15
        FMAX R15, R17, R20
        @P2 BRA c1_t3, c1_j4
        HFMA2 R15, R15, R16, R16
        @P2 BRA c1_t5, c1_j6
        @!P3 BRA c1_t7, c1_j8
        FMUL R15, R20, R23
        BRA   c1_j8, c1_j8
c1_t7:
        SEL R23, R18, R14, P0
c1_j8:
        AND   R7, R1, R2
        ATOM.S.MIN.U R13, [R6+0], R7
        FSETP.GT P1, R23, R20
        BRA   c1_j6, c1_j6
c1_t5:
        ST.G2 [R3+0], R16
        LD.G2 R13, [R3+20]
        @P1 BRA c1_t9, c1_j10
        IDP4A.SU R18, R15, R13, R18
        MOVI  R7, 30
        ISETP.LE P3, R1, R7
        MOVI R21, 0x7fc00000
        @P0 LD.S R15, [R4+800]
        @!P2 IDP4A R23, R15, R22, R15
        BRA   c1_j10, c1_j10
c1_t9:
        MOVI  R7, 6
        ISETP.LT P0, R1, R7
        FADD R17, R12, R17
        HMUL2 R21, R23, R18
c1_j10:
c1_j6:
        BRA   c1_j4, c1_j4
c1_t3:
        ST.S [R4+0], R12
        ST.G2 [R3+0], R23
        FMAX R12, R20, R18
        IDP4A.US R13, R23, R16, R14
        @!P3 IMIN R22, R14, R13
c1_j4:
        ST.S  [R4+2400], R20
        BAR   3, 0
        LD.S  R13, [R4+2400]
        BAR   4, 0
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c1_l11:
        MOVI  R7, 3
        AND   R9, R20, R7
        IADD  R9, R9, R2
c1_l13:
        HMUL2 R19, R23, R20
        IMAX.U R13, R12, R15
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c1_l13, c1_e14
c1_e14:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        ST.G2 [R3+0], R21
        @!P1 LD.G2 R17, [R3+0]
        @P2 XOR R19, R17, R20
        HADD2 R15, R12, R12
        @P3 IDP4A.SU R12, R14, R16, R20
        SRA R12, R17, R23
        SEL R17, R23, R22, P0
        ST.S [R4+2400], R13
        HMUL2 R20, R21, R19
        IDP4A.UU R12, R22, R15, R18
        ISETP.EQ.U P2, R12, R21
        MOVI  R7, 6
        ISETP.LT P0, R1, R7
        XOR R23, R17, R16
        ST.S  [R4+0], R19
        BAR   5, 0
        LD.S  R14, [R4+0]
        BAR   6, 0
        SHR R22, R15, R14
        ATOM.S.MAX.U R18, [R6+64], R1
        MOVI  R7, 0
        ISETP.LT P1, R1, R7
        AND R22, R21, R14
        IMAD R17, R21, R13, R18
        FMUL R12, R14, R18
        MOVI  R7, 9
        ISETP.NE P2, R1, R7
        ISETP.GE P3, R23, R18
        @P0 ST.S [R4+2400], R22
        FFMA R23, R19, R14, R16
        LD.G2 R13, [R3+0]
        @!P2 FMAX R19, R15, R17
        SHR R19, R17, R19
        FFMA R21, R17, R15, R20
        LD.G2 R21, [R3+20]
        LD.G2 R12, [R3+40]
        @!P2 ST.S [R4+0], R14
        @P0 ATOM.S.AND R23, [R6+64], R15
        FMUL R12, R21, R15
        IMAX.U R22, R14, R21
        ST.S [R4+2400], R19
        @!P3 IMUL R12, R14, R14
        IDP4A.UU R17, R21, R15, R18
        FMUL R19, R21, R21
        IDP4A.UU R23, R23, R15, R15
        AND   R7, R1, R2
        ATOM.S.CAS R13, [R6+64], R7, R20
        FMIN R22, R21, R17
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
        FSETP.LE P0, R17, R24
        FSETP.GE P1, R24, R12
        MOVI  R7, 2
        ISETP.GT P2, R1, R7
        MOVI  R7, 22
        ISETP.NE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c2_l1:
        FFMA R18, R17, R27, R24
        @P2 FADD R18, R17, R16
        MOVI  R7, 3
        AND   R9, R21, R7
        IADD  R9, R9, R2
c2_l3:
        IADD R15, R15, R12
        MOVI  R7, 3
        ISETP.LT P3, R1, R7
        MOVI  R7, 29
        ISETP.LT P3, R1, R7
        SEL R16, R22, R17, P1
        FMAX R22, R24, R15
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        @!P0 IMAD R23, R21, R25, R23
        HFMA2 R21, R24, R27, R19
        MOVI  R7, 30
        ISETP.NE P2, R1, R7
        FMUL R17, R21, R21
        ST.G2 [R3+0], R19
        FADD R27, R25, R23
        ST.S  [R4+1152], R27
        BAR   6, 0
        LD.S  R27, [R4+1152]
        BAR   7, 0
        ISETP.LE P0, R22, R24
        MOVI  R7, 3
        AND   R8, R26, R7
        IADD  R8, R8, R2
c2_l5:
        IMAD R26, R21, R18, R20
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        HMUL2 R15, R21, R16
        FMAX R18, R12, R18
        MOVI  R7, 0
        ISETP.NE P3, R1, R7
        HMUL2 R16, R22, R13
        SEL R24, R25, R19, P0
        IDP4A.SU R15, R21, R19, R19
        @!P1 BRA c2_t7, c2_j8
        HADD2 R15, R25, R27
        @!P3 BRA c2_t9, c2_j10
        FFMA R27, R16, R24, R27
        MOVI  R7, 14
        ISETP.LT P0, R1, R7
        @P3 IMUL R21, R22, R12
        IDP4A R24, R18, R17, R17
        IMUL R17, R24, R18
        BRA   c2_j10, c2_j10
c2_t9:
        @P1 MOVI R19, 0x7fc00000
        IDP4A.US R27, R13, R19, R25
        ISETP.GT.U P1, R16, R12
        FMUL R17, R24, R20
        @!P3 FFMA R19, R21, R13, R14
c2_j10:
        BRA   c2_j8, c2_j8
c2_t7:
        MOVI  R7, 23
        ISETP.EQ P3, R1, R7
        IDP4A.UU R22, R12, R20, R26
        MUFU.SIN R23, R17
        MOV R13, R13
        @!P3 MOVI R13, 0x7c00fc00
        FMUL R15, R20, R25
        ISETP.GE.U P3, R14, R26
        @!P3 SEL R15, R19, R13, P1
c2_j8:
        ST.S  [R4+0], R23
        BAR   6, 96
        LD.S  R24, [R4+0]
        BAR   7, 96
        MUFU.COS R16, R13
        IDP4A.UU R16, R15, R16, R27
        FMAX R22, R13, R20
        ST.G2 [R3+0], R19
        AND   R7, R1, R2
        @!P3 ATOM.S.MIN.U R21, [R6+96], R7
        MOVI  R7, 6
        ISETP.GE P0, R1, R7
        @P3 LD.G2 R16, [R3+38016]
        MOVI  R7, 20
        ISETP.LE P1, R1, R7
        AND   R7, R1, R2
        ATOM.S.CAS R24, [R6+64], R7, R1
        @P0 BRA c2_t11, c2_j12
        F2I.U R23, R17
        @!P2 BRA c2_t13, c2_j14
        MOVI  R7, 9
        ISETP.LE P2, R1, R7
        IDP4A.US R26, R24, R20, R21
        F2I R25, R16
        MOVI  R7, 1
        ISETP.NE P3, R1, R7
        MOVI  R7, 16
        ISETP.GE P0, R1, R7
        BRA   c2_j14, c2_j14
c2_t13:
        @!P1 BRA c2_t15, c2_j16
        MOVI  R7, 5
        ISETP.GT P0, R1, R7
        HFMA2 R21, R25, R14, R14
        SHL R19, R12, R22
        BRA   c2_j16, c2_j16
c2_t15:
        ST.G2 [R3+38016], R16
        MOVI  R7, 2
        ISETP.LT P2, R1, R7
        FSETP.EQ P0, R22, R15
        @P1 LD.G2 R13, [R3+12672]
        F2I R12, R15
        @P0 XOR R27, R26, R16
c2_j16:
c2_j14:
        BRA   c2_j12, c2_j12
c2_t11:
        ST.G2 [R3+25344], R27
        ST.G2 [R3+38016], R22
        MOVI R16, 0xff800000
        @P2 BRA c2_t17, c2_j18
        ISUB R19, R21, R22
        F2I.U R16, R22
        MOVI  R7, 9
        ISETP.GE P2, R1, R7
        ISETP.LE P2, R18, R23
        BRA   c2_j18, c2_j18
c2_t17:
        IMAX.U R15, R17, R14
        MOVI  R7, 24
        ISETP.EQ P1, R1, R7
        IDP4A.UU R17, R26, R27, R15
c2_j18:
c2_j12:
        ST.S  [R4+0], R16
        BAR   3, 0
        LD.S  R15, [R4+0]
        BAR   4, 0
        IMUL R19, R19, R12
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        IMAX R14, R19, R18
        FADD R20, R27, R12
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l19:
        @P0 IMIN.U R12, R14, R23
        @P2 FADD R22, R13, R12
        IDP4A.US R21, R14, R17, R14
        @!P1 FADD R27, R23, R15
        MOVI  R7, 14
        ISETP.EQ P3, R1, R7
        LD.G2 R17, [R3+12672]
        IDP4A.US R25, R17, R12, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l19, c2_e20
c2_e20:
        LD.G2 R19, [R3+25344]
        @P2 IDP4A.SU R20, R12, R24, R21
        HMUL2 R15, R25, R21
        @!P1 XOR R13, R20, R25
        SRA R20, R23, R12
        HADD2 R18, R23, R22
        MOVI  R7, 9
        ISETP.LE P2, R1, R7
        @P2 LD.G2 R20, [R3+12672]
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
        EXIT
c3_entry:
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        FSETP.EQ P0, R22, R17
        MOVI  R7, 28
        ISETP.GT P1, R1, R7
        MOVI  R7, 6
        ISETP.GE P2, R1, R7
        MOVI  R7, 12
        ISETP.LT P3, R1, R7
        @!P3 BRA c3_t1, c3_j2
        FMAX R21, R20, R20
        @!P3 IMAX.U R23, R12, R22
        @P1 HADD2 R17, R16, R20
        IADD  R27, R12, R12
        FMAX R17, R14, R15
        BRA   c3_j2, c3_j2
c3_t1:
        AND R20, R16, R19
        @!P1 BRA c3_t3, c3_j4
        @P0 MOVI R14, 0x80000000
        FSETP.NE P3, R20, R18
        XOR R23, R15, R23
        IDP4A.SU R22, R22, R12, R12
        BRA   c3_j4, c3_j4
c3_t3:
        IMAX R23, R14, R15
c3_j4:
c3_j2:
        MOVI  R7, 0
        ISETP.GE P2, R1, R7
        OR R22, R17, R14
        FADD R17, R16, R21
        ST.S  [R4+384], R22
        BAR   7, 0
        LD.S  R19, [R4+384]
        BAR   0, 0
        @!P3 IMIN R13, R23, R22
        IMAD R23, R16, R14, R17
        @P1 BRA c3_t5, c3_j6
        F2I.U R20, R16
        IDP4A.US R13, R20, R23, R15
        FADD R14, R13, R21
        BRA   c3_j6, c3_j6
c3_t5:
        ST.S [R4+384], R18
        HADD2 R21, R20, R18
        SEL R20, R15, R12, P0
        HADD2 R12, R17, R21
        ST.G2 [R3+0], R12
        ST.G2 [R3+0], R19
        ATOM.S.MIN.U R23, [R6+96], R21
        IDP4A.UU R13, R13, R13, R14
c3_j6:
        FMAX R18, R17, R21
        IDP4A R19, R13, R18, R18
        FMIN R19, R12, R15
        ST.S  [R4+0], R22
        BAR   5, 0
        LD.S  R19, [R4+0]
        BAR   6, 0
        HADD2 R18, R13, R19
        HADD2 R23, R22, R19
        @!P3 IDP4A.SU R18, R19, R18, R17
        SHL R22, R16, R14
        IDP4A.US R13, R16, R20, R13
        @P1 BRA c3_t7, c3_j8
        AND   R7, R1, R2
        ATOM.S.XOR R21, [R6+0], R7
        @P2 MOVI R15, 0xffffffff
        BRA   c3_j8, c3_j8
c3_t7:
        IMIN R23, R16, R17
c3_j8:
        ISETP.NE.U P0, R16, R18
        FMIN R13, R12, R18
        IMAD R21, R21, R12, R17
        OR R14, R14, R13
        ISETP.EQ.U P3, R14, R15
        ISETP.GT P3, R13, R17
        HADD2 R14, R19, R14
        @!P3 SRA R14, R23, R12
        ST.S  [R4+0], R21
        BAR   1, 96
        LD.S  R22, [R4+0]
        BAR   2, 96
        IDP4A R12, R19, R17, R22
        @!P0 BRA c3_t9, c3_j10
        @P0 BRA c3_t11, c3_j12
        ATOM.S.MIN R22, [R6+0], R1
        @!P1 BRA c3_t13, c3_j14
        @P2 EXIT
        BRA   c3_j14, c3_j14
c3_t13:
        AND R14, R18, R21
        EXIT
        EXIT
        HFMA2 R13, R21, R16, R15
        ST.G2 [R3+36], R18
c3_j14:
        BRA   c3_j12, c3_j12
c3_t11:
        @P1 BRA c3_t15, c3_j16
        IMUL R13, R17, R21
        EXIT
        MOVI  R7, 13
        ISETP.LE P2, R1, R7
        BRA   c3_j16, c3_j16
c3_t15:
        IDP4A.US R16, R21, R15, R20
        @P0 MOV R18, R20
c3_j16:
c3_j12:
        BRA   c3_j10, c3_j10
c3_t9:
        IMAX.U R23, R23, R20
c3_j10:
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
        FSETP.NE P0, R20, R17
        MOVI  R7, 24
        ISETP.GE P1, R1, R7
        FSETP.EQ P2, R30, R32
        MOVI  R7, 1
        ISETP.LT P3, R1, R7
        AND R26, R26, R30
        @!P2 IMIN.U R30, R15, R28
        @!P1 BRA c4_t1, c4_j2
        SHR R17, R19, R24
        @!P3 IMAD R15, R19, R16, R23
        @!P3 LD.S R28, [R4+1152]
        @P0 IDP4A.SU R16, R18, R29, R31
        BRA   c4_j2, c4_j2
c4_t1:
        FMAX R16, R20, R26
        SEL R24, R17, R22, P0
        @!P0 BRA c4_t3, c4_j4
        @P2 FMIN R17, R12, R29
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c4_l5:
        I2F.U R22, R22
        @P2 ST.G2 [R3+24], R17
        ISETP.LT.U P0, R16, R28
        @!P3 SHL R22, R14, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l5, c4_e6
c4_e6:
        BRA   c4_j4, c4_j4
c4_t3:
        @P2 FMUL R28, R12, R24
        SHR R18, R16, R28
        @!P3 BRA c4_t7, c4_j8
        IMAD R13, R24, R21, R19
        FSETP.LE P1, R28, R29
        @!P1 ST.G2 [R3+36], R33
        MUFU.SQRT R12, R26
        BRA   c4_j8, c4_j8
c4_t7:
        @!P0 LD.G2 R13, [R3+12]
c4_j8:
c4_j4:
c4_j2:
        ST.S  [R4+384], R22
        BAR   3, 96
        LD.S  R17, [R4+384]
        BAR   4, 96
        LD.G2 R20, [R3+36]
        @P1 ST.S [R4+0], R21
        LD.G2 R16, [R3+12]
        @P3 OR R31, R31, R25
        MOV R26, R22
        ST.G2 [R3+24], R19
        @P1 IADD R25, R12, R12
        @!P1 HFMA2 R29, R18, R33, R33
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c4_l9:
        IMIN R32, R16, R24
        IDP4A.US R13, R27, R23, R26
        FADD R15, R27, R30
        MOVI  R7, 3
        AND   R9, R24, R7
        IADD  R9, R9, R2
c4_l11:
        IDP4A.UU R13, R28, R26, R25
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c4_l11, c4_e12
c4_e12:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l9, c4_e10
c4_e10:
        ISETP.LE.U P2, R24, R23
        FMIN R30, R21, R27
        @!P2 IDP4A.SU R25, R30, R12, R19
        FMUL R25, R26, R17
        ATOM.S.MIN.U R26, [R6+64], R27
        ST.S  [R4+1152], R16
        BAR   4, 0
        LD.S  R18, [R4+1152]
        BAR   5, 0
        AND   R7, R1, R2
        ATOM.S.AND R19, [R6+96], R7
        IDP4A.US R20, R15, R14, R25
        ISUB R32, R25, R23
        @P2 SHR R27, R18, R22
        MOVI R22, 0x80000001
        @!P1 BRA c4_t13, c4_j14
        IMIN R16, R19, R16
        MOVI  R7, 0
        ISETP.GE P0, R1, R7
        HMUL2 R33, R26, R20
        @P1 BRA c4_t15, c4_j16
        HADD2 R20, R13, R32
        XOR R30, R31, R31
        BRA   c4_j16, c4_j16
c4_t15:
        IDP4A.US R24, R23, R13, R14
        @P3 BRA c4_t17, c4_j18
        ST.S [R4+768], R16
        FADD R30, R14, R23
        ST.S [R4+768], R26
        BRA   c4_j18, c4_j18
c4_t17:
        IMAX.U R33, R13, R29
        ISETP.LE P2, R27, R16
        EXIT
        ST.G2 [R3+36], R14
        LD.G2 R15, [R3+36]
        @!P3 ATOM.S.AND R12, [R6+96], R1
c4_j18:
c4_j16:
        BRA   c4_j14, c4_j14
c4_t13:
        @P1 ST.S [R4+768], R23
        @P3 IDP4A.SU R30, R14, R30, R32
        @P2 IMIN.U R24, R21, R26
c4_j14:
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
