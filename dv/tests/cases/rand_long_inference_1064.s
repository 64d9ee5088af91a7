; random kernels, full-inference, seed 1064
c0_entry:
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        FSETP.EQ P0, R14, R20
        FSETP.GT P1, R19, R16
        MOVI  R7, 18
        ISETP.GT P2, R1, R7
        MOVI  R7, 6
        ISETP.NE P3, R1, R7
        @!P0 BRA c0_t1, c0_j2
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c0_l3:
        IADD R13, R14, R21
        HFMA2 R18, R18, R15, R15
        IMAX R20, R18, R17
        MOVI  R7, 2
        ISETP.LT P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l3, c0_e4
c0_e4:
        BRA   c0_j2, c0_j2
c0_t1:
        @!P1 IMAX R17, R13, R17
        LD.S R15, [R4+1536]
        @!P0 BRA c0_t5, c0_j6
        FMUL R13, R15, R21
        AND   R7, R1, R2
        @!P3 ATOM.S.MIN.U R19, [R6+64], R7
        IMAD R21, R20, R19, R20
        IMAD R21, R15, R15, R16
        BRA   c0_j6, c0_j6
c0_t5:
        IMIN.U R18, R12, R16
        ISETP.NE P1, R14, R13
c0_j6:
c0_j2:
        ST.S  [R4+1536], R17
        BAR   4, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R14, [R11+1536]
        BAR   5, 0
        FMIN R17, R18, R20
        IMAX.U R20, R15, R14
        @!P1 FMUL R13, R13, R17
        IDP4A.UU R21, R17, R12, R21
        IDP4A.UU R21, R21, R21, R21
        ISETP.LE.U P0, R12, R16
        FADD R18, R15, R15
        ST.G2 [R3+264], R21
        IDP4A.SU R21, R14, R16, R21
        IMAD R18, R13, R18, R18
        HADD2 R17, R18, R20
        MUFU.EX2 R17, R13
        @P1 IMAX R15, R14, R17
        @!P0 XOR R18, R18, R16
        FSETP.GT P2, R13, R16
        ST.S  [R4+512], R13
        BAR   2, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R19, [R11+512]
        BAR   3, 128
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t7, c0_j8
        FMIN R12, R19, R18
        BRA   c0_j8, c0_j8
c0_t7:
        FADD R20, R12, R13
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t9, c0_j10
        IDP4A R12, R15, R17, R17
        BRA   c0_j10, c0_j10
c0_t9:
        HFMA2 R16, R12, R13, R16
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t11, c0_j12
        @!P0 SHL R15, R14, R20
        BRA   c0_j12, c0_j12
c0_t11:
        F2I.U R15, R14
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t13, c0_j14
        IDP4A.SU R15, R12, R15, R20
        BRA   c0_j14, c0_j14
c0_t13:
        HMUL2 R18, R14, R20
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t15, c0_j16
        @!P1 IDP4A.SU R18, R20, R18, R12
        BRA   c0_j16, c0_j16
c0_t15:
        @P1 MOVI R20, 0x00000000
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t17, c0_j18
        FMAX R14, R21, R14
        BRA   c0_j18, c0_j18
c0_t17:
        @P3 IMUL R16, R20, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t19, c0_j20
        IMUL R12, R18, R16
        BRA   c0_j20, c0_j20
c0_t19:
        FMUL R15, R14, R19
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t21, c0_j22
        SHR R14, R19, R16
        BRA   c0_j22, c0_j22
c0_t21:
        @P2 F2I.U R16, R14
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t23, c0_j24
        @!P3 IDP4A.UU R18, R14, R13, R16
        BRA   c0_j24, c0_j24
c0_t23:
        FMUL R21, R21, R19
        @!P3 IMUL R17, R19, R20
c0_j24:
        FFMA R20, R17, R17, R17
c0_j22:
        ISUB R21, R15, R12
c0_j20:
        AND R19, R15, R20
c0_j18:
        FMIN R19, R21, R20
c0_j16:
        F2I.U R18, R17
c0_j14:
        FFMA R13, R18, R14, R13
c0_j12:
        FADD R14, R14, R14
c0_j10:
        IDP4A.SU R14, R13, R20, R20
c0_j8:
        IMIN.U R12, R14, R21
        @P2 LD.S R16, [R4+1536]
        ST.S [R4+0], R19
        IMIN.U R14, R18, R20
        @P3 BRA c0_t25, c0_j26
        @P1 BRA c0_t27, c0_j28
        FMUL R16, R14, R14
        @!P3 EXIT
        FFMA R14, R21, R18, R21
        FMUL R13, R18, R16
        EXIT
        BRA   c0_j28, c0_j28
c0_t27:
        FMUL R13, R15, R16
        FMAX R21, R13, R15
        IDP4A.UU R15, R17, R16, R16
        ST.S [R4+512], R21
c0_j28:
        BRA   c0_j26, c0_j26
c0_t25:
        @P0 BRA c0_t29, c0_j30
        EXIT
        MOVI R16, 0x3c003c00
        @!P1 IDP4A.UU R15, R18, R13, R19
        ATOM.S.MIN.U R21, [R6+0], R21
        BRA   c0_j30, c0_j30
c0_t29:
        FMIN R14, R18, R12
        @!P0 LD.S R16, [R4+1536]
        EXIT
        EXIT
        @P3 FMUL R21, R14, R21
c0_j30:
c0_j26:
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
        MOVI  R7, 1024
        IADD  R6, R5, R7
        MOVI  R7, 20
        ISETP.GT P0, R1, R7
        MOVI  R7, 20
        ISETP.GE P1, R1, R7
        FSETP.GE P2, R19, R15
        MOVI  R7, 27
        ISETP.LT P3, R1, R7
        ATOM.S.MAX R16, [R6+96], R1
        @!P1 BRA c1_t1, c1_j2
        MOVI R16, 0x3c003c00
        BRA   c1_j2, c1_j2
c1_t1:
        LD.S R13, [R4+256]
c1_j2:
        ST.G2 [R3+0], R19
        MUFU.COS R12, R14
        IDP4A.US R18, R15, R16, R19
        @P2 BRA c1_t3, c1_j4
        @P0 IMAD R14, R14, R13, R15
        @P0 FMIN R13, R16, R12
        MUFU.SIN R13, R14
        FMAX R13, R17, R19
        FADD R13, R13, R17
        @P2 I2F R19, R17
        HADD2 R12, R12, R18
        ATOM.S.OR R13, [R6+32], R17
        BRA   c1_j4, c1_j4
c1_t3:
        IDP4A.SU R18, R14, R12, R13
        MOVI  R7, 5
        ISETP.NE P2, R1, R7
        IDP4A.SU R13, R18, R14, R17
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l5:
        ISUB R16, R16, R18
        IDP4A R16, R16, R12, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l5, c1_e6
c1_e6:
c1_j4:
        ST.S  [R4+0], R12
        BAR   6, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R17, [R11+0]
        BAR   7, 0
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c1_l7:
        MUFU.RSQ R13, R13
        AND   R7, R1, R2
        ATOM.S.AND R16, [R6+96], R7
        IMAD R12, R19, R15, R14
        IDP4A.SU R17, R14, R15, R19
        @P1 ST.G2 [R3+0], R14
        FMAX R15, R16, R18
        LD.G2 R14, [R3+0]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l7, c1_e8
c1_e8:
        MOVI  R7, 28
        ISETP.LT P1, R1, R7
        HFMA2 R14, R15, R14, R16
        FMAX R14, R17, R15
        ISETP.LT.U P0, R14, R18
        MOVI  R7, 16
        ISETP.EQ P3, R1, R7
        I2F.U R13, R19
        ISETP.GE P3, R13, R14
        LD.S R17, [R4+512]
        ST.G2 [R3+256], R16
        ST.S  [R4+768], R18
        BAR   5, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R14, [R11+768]
        BAR   6, 0
        LD.G2 R15, [R3+768]
        @!P1 LD.G2 R12, [R3+512]
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c1_l9:
        @P1 FMAX R15, R18, R13
        ATOM.S.MIN.U R13, [R6+64], R17
        @P1 BRA c1_t11, c1_j12
        LD.G2 R15, [R3+0]
        EXIT
        EXIT
        BRA   c1_j12, c1_j12
c1_t11:
        OR R12, R14, R16
        IMAX.U R19, R12, R16
        AND   R7, R1, R2
        ATOM.S.EXCH R12, [R6+64], R7
c1_j12:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l9, c1_e10
c1_e10:
        FMIN R19, R12, R15
        FSETP.GT P0, R13, R16
        HFMA2 R19, R18, R16, R15
        FMUL R19, R15, R14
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
        MOVI  R7, 23
        ISETP.GE P0, R1, R7
        FSETP.NE P1, R14, R19
        MOVI  R7, 15
        ISETP.NE P2, R1, R7
        MOVI  R7, 11
        ISETP.LT P3, R1, R7
        @P3 BRA c2_t1, c2_j2
        IDP4A R21, R12, R14, R20
        IDP4A.SU R19, R18, R18, R13
        MUFU.EX2 R17, R20
        HFMA2 R12, R13, R17, R18
        HFMA2 R12, R12, R15, R19
        IDP4A.UU R20, R12, R20, R13
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l3:
        @P1 BRA c2_t5, c2_j6
        IDP4A.UU R18, R20, R12, R15
        LD.G2 R21, [R3+0]
        IDP4A.SU R15, R20, R15, R14
        MOVI  R7, 11
        ISETP.GT P2, R1, R7
        BRA   c2_j6, c2_j6
c2_t5:
        MOVI  R7, 3
        AND   R9, R12, R7
        IADD  R9, R9, R2
c2_l7:
        ISETP.EQ P2, R21, R19
        HADD2 R14, R14, R13
        IADD R15, R13, R15
        IDP4A.SU R14, R16, R18, R18
        FFMA R12, R20, R12, R14
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l7, c2_e8
c2_e8:
c2_j6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        BRA   c2_j2, c2_j2
c2_t1:
        @!P1 BRA c2_t9, c2_j10
        I2F R14, R13
        SEL R20, R16, R19, P0
        BRA   c2_j10, c2_j10
c2_t9:
        SEL R13, R13, R15, P3
        MOVI R17, 0x00000001
c2_j10:
c2_j2:
        IDP4A R17, R15, R20, R18
        MOVI R12, 0x80000000
        FSETP.EQ P3, R21, R20
        ISETP.GT.U P0, R17, R19
        ST.S [R4+256], R21
        ST.G2 [R3+0], R13
        MOV R20, R17
        IMIN.U R21, R14, R13
        SEL R13, R16, R13, P2
        LD.G2 R17, [R3+512]
        HADD2 R14, R17, R21
        ST.G2 [R3+256], R12
        MOVI  R7, 14
        ISETP.LE P0, R1, R7
        MOVI  R7, 24
        ISETP.LE P1, R1, R7
        @!P2 IMIN.U R18, R20, R12
        MOVI  R7, 10
        ISETP.LE P1, R1, R7
        ISETP.LE P3, R20, R16
        SHR R15, R14, R12
        @P3 LD.S R21, [R4+384]
        ST.S  [R4+0], R14
        BAR   5, 32
        LD.S  R13, [R4+0]
        BAR   6, 32
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t11, c2_j12
        MOV R19, R17
        BRA   c2_j12, c2_j12
c2_t11:
        FMIN R17, R17, R17
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t13, c2_j14
        FMUL R19, R21, R14
        BRA   c2_j14, c2_j14
c2_t13:
        @P3 FMIN R20, R19, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t15, c2_j16
        @!P1 FFMA R20, R12, R15, R12
        BRA   c2_j16, c2_j16
c2_t15:
        @P3 IDP4A.SU R20, R17, R17, R17
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t17, c2_j18
        @P1 IMUL R17, R15, R18
        BRA   c2_j18, c2_j18
c2_t17:
        @!P2 HMUL2 R14, R14, R13
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t19, c2_j20
        @P0 HFMA2 R15, R17, R13, R15
        BRA   c2_j20, c2_j20
c2_t19:
        @!P2 IDP4A R13, R13, R13, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t21, c2_j22
        @P3 IDP4A.US R19, R12, R19, R19
        BRA   c2_j22, c2_j22
c2_t21:
        @P1 MUFU.SIN R15, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t23, c2_j24
        FMAX R13, R16, R20
        BRA   c2_j24, c2_j24
c2_t23:
        OR R16, R14, R16
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t25, c2_j26
        IDP4A.UU R15, R16, R20, R15
        BRA   c2_j26, c2_j26
c2_t25:
        FADD R14, R17, R20
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t27, c2_j28
        @P0 MUFU.SIN R20, R19
        BRA   c2_j28, c2_j28
c2_t27:
        @!P3 IMIN R14, R12, R17
        ST.G1 [R10+0], R2
        FADD R15, R14, R16
c2_j28:
        SEL R17, R18, R15, P2
c2_j26:
        IADD R13, R17, R20
c2_j24:
        HFMA2 R13, R19, R14, R19
c2_j22:
        IADD R20, R16, R14
c2_j20:
        IDP4A R12, R20, R14, R15
c2_j18:
        FFMA R15, R21, R21, R19
c2_j16:
        IDP4A.SU R17, R20, R18, R16
c2_j14:
        SEL R21, R15, R14, P2
c2_j12:
        ST.G2 [R3+512], R13
        IDP4A R21, R15, R15, R19
        MOVI  R7, 6
        ISETP.LE P0, R1, R7
        FMIN R17, R14, R16
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l29:
        IDP4A.US R14, R19, R14, R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l29, c2_e30
c2_e30:
        @P3 IMAX.U R19, R20, R18
        FADD R13, R15, R13
        ISETP.LT P1, R18, R19
        @P2 BRA c2_t31, c2_j32
        @!P1 BRA c2_t33, c2_j34
        IDP4A R16, R19, R16, R19
        FMUL R12, R20, R20
        HADD2 R19, R19, R21
        FSETP.LT P3, R16, R19
        IDP4A.US R20, R12, R15, R18
        IMAX R19, R21, R16
        MOVI  R7, 28
        ISETP.LE P2, R1, R7
        @P2 BRA c2_t35, c2_j36
        MOVI  R7, 1
        ISETP.GE P1, R1, R7
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c2_l37:
        HFMA2 R18, R12, R15, R19
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l37, c2_e38
c2_e38:
        BRA   c2_j36, c2_j36
c2_t35:
        FMIN R18, R21, R19
        @P2 HFMA2 R17, R17, R18, R16
        MOVI R19, 0x7fffffff
        HADD2 R13, R21, R21
        @!P2 SHL R15, R15, R12
        @P3 HMUL2 R21, R15, R21
c2_j36:
        BRA   c2_j34, c2_j34
c2_t33:
        @P1 IDP4A R14, R13, R12, R14
        OR R12, R14, R20
        @P2 F2I R17, R13
        @!P0 LD.S R17, [R4+384]
        IDP4A.US R21, R20, R13, R15
        LD.S R17, [R4+256]
        FADD R12, R15, R19
        @!P3 BRA c2_t39, c2_j40
        @P2 FADD R16, R15, R14
        SHL R14, R18, R13
        IDP4A R15, R17, R21, R15
        IMIN.U R15, R21, R20
        @!P3 MOVI R18, 0xff800000
        BRA   c2_j40, c2_j40
c2_t39:
        HADD2 R13, R16, R12
        LD.G2 R12, [R3+256]
        EXIT
        MOV R21, R17
c2_j40:
c2_j34:
        BRA   c2_j32, c2_j32
c2_t31:
        ST.G2 [R3+0], R14
c2_j32:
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
        EXIT
