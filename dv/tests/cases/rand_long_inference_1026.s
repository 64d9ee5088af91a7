; random kernels, full-inference, seed 1026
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
        MOVI  R7, 768
        IADD  R6, R5, R7
        FSETP.GT P0, R22, R26
        MOVI  R7, 11
        ISETP.GT P1, R1, R7
        FSETP.EQ P2, R16, R18
        MOVI  R7, 9
        ISETP.NE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c0_l1:
        SRA R18, R13, R23
        ISETP.EQ P2, R15, R15
        @P1 SRA R26, R20, R23
        @!P1 LD.G2 R21, [R3+0]
        @!P3 FMUL R20, R13, R12
        LD.G2 R16, [R3+1728]
        @P0 IDP4A.SU R14, R16, R17, R17
        IDP4A R15, R19, R19, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        IDP4A.UU R17, R18, R18, R17
        HMUL2 R21, R24, R21
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c0_l3:
        IMIN.U R18, R14, R17
        FMAX R21, R26, R14
        LD.S R17, [R4+384]
        ST.G2 [R3+1728], R13
        @!P0 FMUL R15, R13, R25
        ISETP.GE P2, R20, R22
        HADD2 R20, R20, R24
        FADD R24, R12, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l3, c0_e4
c0_e4:
        FMIN R19, R25, R15
        MOVI R22, 0xffffffff
        FMUL R18, R19, R20
        @!P0 BRA c0_t5, c0_j6
        @P0 BRA c0_t7, c0_j8
        SEL R15, R12, R21, P2
        BRA   c0_j8, c0_j8
c0_t7:
        ISETP.LT.U P2, R21, R22
        MOVI  R7, 23
        ISETP.EQ P3, R1, R7
        @P2 ATOM.S.CAS R23, [R6+96], R1, R1
        MOVI  R7, 8
        ISETP.GE P0, R1, R7
        XOR R21, R17, R21
        ISETP.GE.U P3, R20, R22
        I2F.U R17, R15
        MOVI R21, 0xff800000
c0_j8:
        BRA   c0_j6, c0_j6
c0_t5:
        FMAX R24, R20, R20
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c0_l9:
        @P1 BRA c0_t11, c0_j12
        MOVI R27, 0x7fc00000
        IDP4A.UU R15, R23, R22, R24
        IMAX R17, R15, R23
        FFMA R18, R21, R25, R15
        ISETP.LT P2, R21, R17
        BRA   c0_j12, c0_j12
c0_t11:
        @P0 FFMA R26, R16, R27, R12
        IDP4A.SU R17, R19, R18, R27
c0_j12:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l9, c0_e10
c0_e10:
c0_j6:
        ST.S  [R4+576], R25
        BAR   4, 0
        LD.S  R26, [R4+576]
        BAR   5, 0
        ISETP.EQ P1, R27, R23
        ATOM.G3.CAS R27, [R5+64], R18, R10
        LD.G2 R16, [R3+1728]
        LD.G2 R14, [R3+1152]
        FMAX R19, R19, R25
        IMAX.U R12, R20, R18
        IDP4A.SU R16, R26, R19, R21
        MOVI  R7, 21
        ISETP.LT P2, R1, R7
        @!P1 BRA c0_t13, c0_j14
        ST.S [R4+576], R24
        IMAX R21, R16, R16
        ATOM.S.MIN.U R16, [R6+32], R24
        LD.S R14, [R4+384]
        @!P0 FMAX R13, R17, R17
        IDP4A.SU R14, R16, R24, R19
        @!P2 IDP4A.UU R14, R22, R18, R14
        BRA   c0_j14, c0_j14
c0_t13:
        @!P2 BRA c0_t15, c0_j16
        FMUL R12, R27, R15
        @P0 BRA c0_t17, c0_j18
        @!P1 ST.S [R4+576], R18
        MUFU.EX2 R20, R25
        AND R12, R27, R22
        LD.G2 R14, [R3+0]
        ATOM.G3.MIN R25, [R5+64], R1
        MOVI  R7, 1
        ISETP.GT P0, R1, R7
        SEL R23, R18, R18, P3
        IDP4A R19, R23, R16, R20
        BRA   c0_j18, c0_j18
c0_t17:
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c0_l19:
        EXIT
        @P1 LD.G2 R24, [R3+1728]
        @P2 ATOM.G3.ADD R23, [R5+0], R1
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l19, c0_e20
c0_e20:
c0_j18:
        BRA   c0_j16, c0_j16
c0_t15:
        AND   R7, R1, R2
        ATOM.G3.AND R22, [R5+96], R7
c0_j16:
c0_j14:
        ATOM.S.ADD R24, [R6+64], R1
        @P2 HFMA2 R14, R26, R21, R12
        MOVI R12, 0x3c003c00
        MOV R12, R25
        LD.G2 R19, [R3+1152]
        IMAX R18, R16, R26
        @P0 IMAX R26, R12, R14
        FSETP.GT P2, R27, R13
        FMUL R12, R20, R13
        IDP4A.US R13, R17, R23, R19
        MOVI  R7, 19
        ISETP.GE P3, R1, R7
        ATOM.G3.ADD R14, [R5+96], R1
        @P2 IDP4A R12, R20, R19, R13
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        MOVI  R7, 7
        ISETP.NE P0, R1, R7
        MOVI  R7, 2
        ISETP.GE P1, R1, R7
        FSETP.EQ P2, R20, R19
        MOVI  R7, 2
        ISETP.NE P3, R1, R7
        @P3 FMAX R13, R17, R26
        @P2 IDP4A.SU R25, R24, R19, R24
        @P0 BRA c1_t1, c1_j2
        @P2 I2F R17, R27
        FSETP.GT P0, R26, R14
        BRA   c1_j2, c1_j2
c1_t1:
        @!P0 MOVI R14, 0x5b2969f2
        MOVI R20, 0xffffffff
        ST.S [R4+960], R23
        HMUL2 R24, R20, R25
        MOVI  R7, 24
        ISETP.GE P0, R1, R7
c1_j2:
        ISETP.EQ.U P2, R20, R13
        ATOM.G3.MAX R26, [R5+32], R1
        FADD R14, R14, R27
        @!P1 MOVI R19, 0x80000000
        ATOM.G3.MAX R14, [R5+0], R1
        I2F.U R21, R19
        LD.G2 R15, [R3+12]
        @!P3 IDP4A.UU R19, R13, R18, R22
        @!P1 BRA c1_t3, c1_j4
        ISUB R27, R18, R25
        @P3 FMIN R17, R17, R12
        IDP4A.UU R25, R26, R25, R15
        HADD2 R12, R16, R27
        LD.S R27, [R4+640]
        @P2 ST.G2 [R3+12], R16
        BRA   c1_j4, c1_j4
c1_t3:
        ISUB R15, R23, R22
        FSETP.GT P3, R24, R17
        IDP4A.SU R27, R19, R26, R15
c1_j4:
        ISETP.NE P0, R16, R23
        OR R25, R25, R27
        FSETP.LT P2, R12, R27
        ST.G2 [R3+0], R12
        SRA R23, R16, R25
        ST.S  [R4+640], R13
        BAR   7, 0
        LD.S  R16, [R4+640]
        BAR   0, 0
        AND   R7, R1, R2
        ATOM.G3.MAX.U R22, [R5+64], R7
        FFMA R17, R15, R17, R14
        @P0 BRA c1_t5, c1_j6
        ATOM.G3.OR R13, [R5+64], R1
        FMIN R13, R24, R12
        LD.S R20, [R4+0]
        ISETP.LT P3, R16, R24
        @!P0 BRA c1_t7, c1_j8
        ATOM.G3.CAS R12, [R5+64], R1, R23
        LD.S R22, [R4+0]
        @!P1 BRA c1_t9, c1_j10
        ISETP.EQ.U P0, R26, R25
        AND   R7, R1, R2
        ATOM.G3.MIN.U R16, [R5+64], R7
        OR R25, R21, R24
        MOVI  R7, 25
        ISETP.GT P1, R1, R7
        ISETP.GT.U P1, R13, R25
        BRA   c1_j10, c1_j10
c1_t9:
        ST.G2 [R3+12], R12
        ATOM.G3.XOR R19, [R5+0], R1
        @P1 SRA R15, R13, R14
        FSETP.NE P2, R17, R17
        @!P1 HFMA2 R17, R15, R19, R24
c1_j10:
        BRA   c1_j8, c1_j8
c1_t7:
        @P1 HFMA2 R14, R14, R21, R17
        IDP4A.SU R13, R14, R24, R26
        MOVI R22, 0x7fffffff
        AND   R7, R1, R2
        ATOM.S.MAX R22, [R6+96], R7
        MOVI R19, 0x7c00fc00
c1_j8:
        BRA   c1_j6, c1_j6
c1_t5:
        ATOM.G3.ADD R12, [R5+32], R1
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c1_l11:
        @P2 BRA c1_t13, c1_j14
        LD.S R18, [R4+0]
        BRA   c1_j14, c1_j14
c1_t13:
        @P3 BRA c1_t15, c1_j16
        SRA R12, R22, R17
        IDP4A.UU R13, R17, R23, R21
        ST.S [R4+640], R20
        FSETP.LE P3, R18, R26
        BRA   c1_j16, c1_j16
c1_t15:
        SHL R23, R22, R18
        HFMA2 R13, R12, R14, R16
        IDP4A.US R18, R26, R19, R20
c1_j16:
c1_j14:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
c1_j6:
        ST.S  [R4+960], R16
        BAR   3, 0
        LD.S  R14, [R4+960]
        BAR   4, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t17, c1_j18
        IADD R24, R14, R17
        BRA   c1_j18, c1_j18
c1_t17:
        @!P3 IDP4A.US R13, R20, R25, R25
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t19, c1_j20
        @!P2 FMIN R21, R20, R21
        BRA   c1_j20, c1_j20
c1_t19:
        FMUL R22, R19, R16
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t21, c1_j22
        HADD2 R14, R13, R22
        BRA   c1_j22, c1_j22
c1_t21:
        FMAX R23, R27, R16
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t23, c1_j24
        HFMA2 R13, R20, R20, R23
        BRA   c1_j24, c1_j24
c1_t23:
        HMUL2 R21, R16, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t25, c1_j26
        @!P0 FMUL R13, R23, R24
        BRA   c1_j26, c1_j26
c1_t25:
        @P1 IDP4A.UU R23, R16, R12, R16
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t27, c1_j28
        @!P0 IDP4A.SU R19, R22, R26, R16
        BRA   c1_j28, c1_j28
c1_t27:
        MOVI R14, 0x7c00fc00
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t29, c1_j30
        IDP4A R21, R24, R23, R25
        BRA   c1_j30, c1_j30
c1_t29:
        @!P0 HFMA2 R12, R18, R16, R15
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t31, c1_j32
        IDP4A.UU R20, R19, R15, R13
        BRA   c1_j32, c1_j32
c1_t31:
        IDP4A R12, R17, R25, R26
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t33, c1_j34
        @P0 F2I.U R25, R12
        BRA   c1_j34, c1_j34
c1_t33:
        MUFU.RCP R14, R22
        ST.G1 [R10+0], R2
        FMUL R19, R20, R22
c1_j34:
        @P3 SHR R12, R25, R21
c1_j32:
        HADD2 R20, R27, R20
c1_j30:
        FMUL R16, R14, R16
c1_j28:
        @P3 FMAX R18, R12, R19
c1_j26:
        FADD R18, R17, R27
c1_j24:
        IDP4A.SU R17, R27, R13, R16
c1_j22:
        FADD R12, R24, R18
c1_j20:
        FMUL R26, R21, R27
c1_j18:
        OR R12, R25, R20
        FADD R25, R25, R17
        ST.S [R4+640], R17
        @!P0 MOV R12, R17
        IDP4A R15, R17, R26, R24
        ISETP.LE.U P2, R12, R26
        HFMA2 R23, R15, R23, R22
        IDP4A.SU R25, R20, R24, R26
        ISETP.NE P3, R17, R22
        ATOM.S.EXCH R12, [R6+96], R24
        IMAD R19, R14, R13, R23
        ISETP.NE.U P0, R12, R20
        @!P3 IDP4A.SU R23, R13, R23, R24
        LD.G2 R24, [R3+8]
        @!P3 IMIN.U R15, R21, R12
        IADD R15, R25, R26
        @P2 HADD2 R27, R21, R21
        LD.G2 R13, [R3+4]
        I2F.U R18, R20
        @P0 IMIN R22, R15, R24
        @P0 HFMA2 R22, R14, R12, R19
        FADD R16, R23, R12
        HMUL2 R21, R20, R20
        IMIN R17, R15, R18
        @!P3 FMUL R24, R24, R14
        ST.S [R4+960], R15
        IDP4A.SU R19, R20, R24, R22
        AND   R7, R1, R2
        ATOM.G3.XOR R25, [R5+64], R7
        FMUL R22, R19, R24
        FSETP.NE P2, R14, R19
        IMUL R12, R18, R23
        MOVI  R7, 15
        ISETP.GE P0, R1, R7
        AND   R7, R1, R2
        ATOM.S.OR R22, [R6+0], R7
        FSETP.GT P1, R12, R20
        MOVI  R7, 17
        ISETP.EQ P1, R1, R7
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
c2_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 40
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        FSETP.GE P0, R17, R19
        FSETP.NE P1, R16, R16
        MOVI  R7, 14
        ISETP.NE P2, R1, R7
        MOVI  R7, 12
        ISETP.LT P3, R1, R7
        MOVI R18, 0xffffffff
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c2_l1:
        ISETP.EQ.U P1, R20, R13
        IDP4A.UU R15, R15, R21, R17
        @!P1 FFMA R20, R19, R18, R15
        IMAD R21, R16, R18, R15
        MOVI  R7, 3
        AND   R9, R14, R7
        IADD  R9, R9, R2
c2_l3:
        XOR R19, R19, R13
        IMIN.U R18, R16, R17
        ISETP.LT P2, R14, R17
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        LD.G2 R14, [R3+12]
        ST.G2 [R3+4], R14
        @P0 BRA c2_t5, c2_j6
        MOVI  R7, 20
        ISETP.GT P2, R1, R7
        ST.S [R4+1600], R17
        AND R20, R17, R12
        FMAX R16, R15, R21
        MUFU.SQRT R19, R13
        MOVI R20, 0x3c003c00
        BRA   c2_j6, c2_j6
c2_t5:
        IMAX.U R16, R20, R21
        IMIN R18, R20, R18
        MOVI  R7, 27
        ISETP.GE P3, R1, R7
        AND R17, R21, R14
        MOVI  R7, 17
        ISETP.GE P3, R1, R7
        @!P0 IDP4A.UU R19, R16, R13, R19
c2_j6:
        ST.S  [R4+2400], R14
        BAR   6, 0
        LD.S  R21, [R4+2400]
        BAR   7, 0
        LD.G2 R20, [R3+4]
        @!P3 SEL R14, R17, R14, P0
        ATOM.G3.MIN.U R15, [R5+0], R1
        FMAX R21, R17, R20
        HADD2 R19, R20, R14
        F2I R20, R19
        AND   R7, R1, R2
        ATOM.S.EXCH R12, [R6+0], R7
        IMIN R17, R15, R17
        @P0 BRA c2_t7, c2_j8
        @!P1 BRA c2_t9, c2_j10
        AND   R7, R1, R2
        @!P0 ATOM.G3.CAS R14, [R5+64], R7, R17
        FSETP.LE P2, R14, R17
        MOVI  R7, 18
        ISETP.LT P0, R1, R7
        ISUB R21, R14, R19
        @P0 IDP4A.SU R16, R18, R20, R12
        FMIN R20, R17, R13
        MOVI  R7, 23
        ISETP.LE P3, R1, R7
        FMAX R17, R19, R16
        BRA   c2_j10, c2_j10
c2_t9:
        @P2 BRA c2_t11, c2_j12
        MUFU.RCP R13, R18
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l13:
        MOV R14, R21
        ST.S [R4+800], R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
        BRA   c2_j12, c2_j12
c2_t11:
        IDP4A.US R14, R12, R18, R19
        IMAD R16, R20, R19, R20
        @!P2 IDP4A.UU R18, R16, R13, R14
        @!P2 F2I R16, R12
        ISETP.NE P3, R12, R16
        I2F R19, R16
        FMIN R19, R14, R12
c2_j12:
c2_j10:
        BRA   c2_j8, c2_j8
c2_t7:
        LD.G2 R16, [R3+8]
        @P1 SHR R20, R15, R16
        FMUL R12, R13, R18
        @P1 BRA c2_t15, c2_j16
        HMUL2 R17, R18, R13
        AND   R7, R1, R2
        ATOM.G3.MAX.U R21, [R5+96], R7
        FADD R13, R21, R15
        SEL R21, R19, R15, P1
        ISETP.NE.U P0, R20, R13
        FMIN R17, R12, R14
        BRA   c2_j16, c2_j16
c2_t15:
        @P2 BRA c2_t17, c2_j18
        FSETP.GE P0, R21, R18
        ISETP.LE P0, R12, R17
        IMAD R13, R18, R13, R17
        AND   R7, R1, R2
        ATOM.G3.MIN.U R15, [R5+32], R7
        ISETP.EQ.U P1, R19, R13
        SEL R14, R19, R20, P2
        BRA   c2_j18, c2_j18
c2_t17:
        FADD R21, R19, R15
        FMUL R14, R15, R13
c2_j18:
c2_j16:
c2_j8:
        ST.S  [R4+2400], R14
        BAR   7, 0
        LD.S  R13, [R4+2400]
        BAR   0, 0
        FADD R15, R15, R21
        ATOM.S.ADD R19, [R6+32], R18
        MOVI R19, 0xff800000
        IDP4A.UU R16, R17, R20, R20
        LD.S R15, [R4+1600]
        F2I.U R19, R16
        HFMA2 R16, R18, R20, R13
        IDP4A.US R15, R16, R18, R12
        HADD2 R13, R18, R17
        @!P0 ST.S [R4+800], R12
        MOVI  R7, 9
        ISETP.EQ P1, R1, R7
        ISETP.EQ P2, R14, R19
        MOVI R17, 0x7f800000
        FADD R21, R18, R16
        HFMA2 R13, R20, R16, R21
        @!P3 BRA c2_t19, c2_j20
        @P1 FADD R20, R17, R15
        MOVI  R7, 31
        ISETP.GE P1, R1, R7
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l21:
        @!P2 LD.G2 R13, [R3+4]
        ISETP.GE P3, R15, R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l21, c2_e22
c2_e22:
        BRA   c2_j20, c2_j20
c2_t19:
        @P3 SHL R20, R12, R21
        SEL R20, R14, R19, P3
        ATOM.G3.ADD R18, [R5+32], R1
        LD.G2 R16, [R3+0]
c2_j20:
        ST.S  [R4+0], R16
        BAR   6, 0
        LD.S  R14, [R4+0]
        BAR   7, 0
        FMUL R15, R20, R18
        @P0 LD.S R21, [R4+800]
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l23:
        @P2 BRA c2_t25, c2_j26
        FFMA R13, R13, R20, R20
        ISETP.GT P1, R12, R12
        ST.G2 [R3+0], R19
        BRA   c2_j26, c2_j26
c2_t25:
        IDP4A.UU R17, R21, R12, R19
        @P3 FADD R17, R20, R13
        @!P1 HMUL2 R14, R18, R12
        MOVI  R7, 3
        AND   R9, R16, R7
        IADD  R9, R9, R2
c2_l27:
        IDP4A R21, R13, R15, R20
        SHL R20, R15, R19
        EXIT
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l27, c2_e28
c2_e28:
c2_j26:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l23, c2_e24
c2_e24:
        SRA R19, R17, R12
        ISETP.EQ.U P3, R18, R13
        IADD R13, R16, R16
        MOVI  R7, 7
        ISETP.GT P3, R1, R7
        FMIN R15, R18, R15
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
        EXIT
c3_entry:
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
        MOVI  R7, 1
        ISETP.NE P0, R1, R7
        MOVI  R7, 16
        ISETP.LT P1, R1, R7
        MOVI  R7, 22
        ISETP.GT P2, R1, R7
        MOVI  R7, 10
        ISETP.GT P3, R1, R7
        LD.G2 R18, [R3+3840]
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c3_l1:
        @P1 ST.S [R4+512], R15
        MOVI R30, 0x29704052
        ISETP.LT.U P1, R31, R16
        ATOM.S.MAX R25, [R6+96], R1
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l1, c3_e2
c3_e2:
        @!P3 HMUL2 R21, R24, R26
        IMAD R29, R22, R30, R31
        ISETP.GT P3, R27, R29
        LD.S R24, [R4+0]
        ISETP.GE.U P3, R20, R23
        ST.S [R4+768], R21
        FMUL R17, R22, R28
        MOVI  R7, 28
        ISETP.GE P0, R1, R7
        IDP4A.UU R30, R21, R19, R26
        MOVI  R7, 1
        ISETP.LT P1, R1, R7
        I2F.U R15, R12
        @!P2 BRA c3_t3, c3_j4
        ST.G2 [R3+2560], R14
        BRA   c3_j4, c3_j4
c3_t3:
        FADD R20, R26, R13
        @!P1 F2I.U R26, R28
        @P0 IDP4A R24, R21, R22, R12
        MOVI  R7, 22
        ISETP.LT P3, R1, R7
        IMUL R22, R27, R15
        FMIN R20, R23, R13
c3_j4:
        @!P0 LD.G2 R20, [R3+3840]
        IDP4A.US R28, R31, R20, R18
        ST.S  [R4+768], R16
        BAR   7, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R31, [R11+768]
        BAR   0, 0
        @P2 FMUL R22, R22, R16
        HADD2 R26, R18, R27
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c3_l5:
        IMIN.U R19, R30, R27
        IMAD R24, R22, R17, R31
        @!P0 IMAD R31, R24, R29, R24
        F2I.U R24, R23
        AND R19, R29, R23
        IDP4A R12, R12, R17, R30
        F2I.U R29, R13
        HFMA2 R13, R28, R23, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l5, c3_e6
c3_e6:
        LD.S R13, [R4+768]
        @!P0 HADD2 R30, R25, R29
        ISETP.EQ.U P1, R27, R22
        @P3 IDP4A.UU R16, R25, R12, R22
        XOR R13, R18, R19
        LD.G2 R24, [R3+3840]
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l7:
        EXIT
        FMUL R29, R24, R15
        FSETP.GE P2, R20, R15
        IADD R28, R31, R19
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l7, c3_e8
c3_e8:
        @!P1 SHL R16, R20, R23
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
        ST.G1 [R11+4096], R28
        ST.G1 [R11+4352], R29
        ST.G1 [R11+4608], R30
        ST.G1 [R11+4864], R31
        EXIT
c4_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 40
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        MOVI  R7, 19
        ISETP.GE P0, R1, R7
        FSETP.GT P1, R14, R12
        FSETP.GE P2, R15, R13
        MOVI  R7, 18
        ISETP.GE P3, R1, R7
        F2I R12, R12
        FMUL R12, R12, R13
        @!P3 IADD R14, R13, R21
        IDP4A.US R15, R14, R18, R18
        IDP4A.US R16, R13, R14, R15
        LD.S R16, [R4+800]
        @P2 I2F.U R19, R16
        FSETP.LE P1, R13, R20
        IDP4A.UU R18, R19, R17, R20
        IDP4A R12, R17, R13, R18
        @P3 MUFU.EX2 R20, R14
        @P1 LD.G2 R16, [R3+0]
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c4_l1:
        ISUB R17, R15, R21
        ATOM.G3.ADD R16, [R5+96], R14
        IDP4A.US R21, R19, R20, R15
        IDP4A.SU R13, R14, R19, R19
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l1, c4_e2
c4_e2:
        ST.S  [R4+2400], R15
        BAR   2, 0
        LD.S  R18, [R4+2400]
        BAR   3, 0
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c4_l3:
        MOVI  R7, 3
        AND   R9, R17, R7
        IADD  R9, R9, R2
c4_l5:
        @!P2 ST.S [R4+0], R14
        AND R21, R12, R17
        @!P1 FADD R16, R17, R14
        MOVI  R7, 12
        ISETP.LT P2, R1, R7
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c4_l5, c4_e6
c4_e6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l3, c4_e4
c4_e4:
        MOVI  R7, 15
        ISETP.GT P0, R1, R7
        ISETP.GT.U P3, R14, R17
        MOVI  R7, 2
        ISETP.EQ P0, R1, R7
        @!P2 HFMA2 R17, R19, R20, R12
        FSETP.EQ P1, R19, R17
        @P2 HADD2 R15, R17, R21
        ST.S  [R4+2400], R12
        BAR   7, 0
        LD.S  R16, [R4+2400]
        BAR   0, 0
        HMUL2 R12, R19, R19
        @!P1 HFMA2 R15, R16, R16, R19
        ST.S [R4+2400], R20
        FMIN R16, R13, R12
        ST.S [R4+2400], R12
        OR R20, R20, R20
        MOVI R14, 0x5a9741e9
        @!P0 FFMA R18, R12, R21, R13
        @P3 SHR R21, R12, R17
        IDP4A.US R13, R13, R16, R12
        MOVI  R7, 22
        ISETP.LT P2, R1, R7
        @!P0 BRA c4_t7, c4_j8
        I2F.U R12, R13
        @!P1 BRA c4_t9, c4_j10
        FMIN R15, R17, R16
        MOVI  R7, 14
        ISETP.GT P2, R1, R7
        @!P2 HADD2 R14, R18, R13
        FSETP.GT P3, R17, R21
        @!P3 IMIN R13, R12, R13
        BRA   c4_j10, c4_j10
c4_t9:
        EXIT
        IDP4A.UU R12, R16, R15, R17
c4_j10:
        BRA   c4_j8, c4_j8
c4_t7:
        EXIT
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c4_l11:
        MOVI  R7, 24
        ISETP.GT P0, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l11, c4_e12
c4_e12:
c4_j8:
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
        EXIT
