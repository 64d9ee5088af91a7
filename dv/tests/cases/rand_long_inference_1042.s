; random kernels, full-inference, seed 1042
c0_entry:
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R11, SR_WARPID
        MOVI  R2, 1
        MOVI  R10, 0
        MOVI  R7, 96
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
        LD.G0 R34, [R3+88]
        LD.G0 R35, [R3+92]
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
        MOVI  R7, 11
        ISETP.LT P0, R1, R7
        MOVI  R7, 29
        ISETP.LT P1, R1, R7
        MOVI  R7, 23
        ISETP.GE P2, R1, R7
        MOVI  R7, 18
        ISETP.LT P3, R1, R7
        @!P1 BRA c0_t1, c0_j2
        AND   R7, R1, R2
        ATOM.S.CAS R30, [R6+0], R7, R20
        ATOM.S.XOR R34, [R6+0], R15
        @!P2 BRA c0_t3, c0_j4
        @P3 IMAD R26, R15, R25, R17
        FSETP.GT P0, R18, R16
        FADD R21, R22, R30
        @P0 BRA c0_t5, c0_j6
        FSETP.GT P0, R21, R17
        HFMA2 R35, R27, R31, R27
        HFMA2 R12, R13, R27, R30
        @P3 HADD2 R29, R14, R29
        ATOM.G3.MAX R20, [R5+32], R25
        HMUL2 R22, R23, R27
        BRA   c0_j6, c0_j6
c0_t5:
        ST.S [R4+384], R33
        FFMA R16, R30, R14, R19
        I2F R27, R25
c0_j6:
        BRA   c0_j4, c0_j4
c0_t3:
        @!P0 IADD R19, R30, R13
        ATOM.G3.CAS R30, [R5+96], R35, R10
        IMIN R16, R29, R30
        SHR R30, R28, R18
        LD.G2 R29, [R3+768]
c0_j4:
        BRA   c0_j2, c0_j2
c0_t1:
        IMAX R22, R29, R28
        @P1 MOVI R15, 0xff800000
        IDP4A R30, R32, R14, R26
        @!P1 ATOM.G3.AND R26, [R5+32], R29
        @!P2 ATOM.G3.OR R30, [R5+96], R23
        @!P3 BRA c0_t7, c0_j8
        LD.S R22, [R4+192]
        BRA   c0_j8, c0_j8
c0_t7:
        IDP4A.US R35, R29, R34, R15
        @!P1 BRA c0_t9, c0_j10
        ATOM.G3.AND R22, [R5+32], R35
        FMAX R30, R27, R34
        ISETP.LT P3, R13, R16
        BRA   c0_j10, c0_j10
c0_t9:
        @P0 FADD R26, R30, R29
        ISETP.GT.U P0, R20, R12
        SRA R13, R19, R16
        @!P2 ATOM.G3.MIN.U R28, [R5+64], R1
        @!P0 FFMA R30, R27, R35, R13
        IDP4A.US R33, R17, R12, R23
c0_j10:
c0_j8:
c0_j2:
        ST.S  [R4+192], R34
        BAR   1, 0
        LD.S  R21, [R4+192]
        BAR   2, 0
        FFMA R20, R27, R23, R23
        F2I.U R25, R31
        @P0 BRA c0_t11, c0_j12
        ST.G2 [R3+1152], R19
        HFMA2 R19, R16, R16, R33
        BRA   c0_j12, c0_j12
c0_t11:
        ATOM.G3.XOR R12, [R5+96], R31
        FFMA R30, R30, R30, R35
        MOVI  R7, 7
        ISETP.LE P2, R1, R7
        FSETP.LE P3, R35, R24
        IADD R14, R13, R21
c0_j12:
        MOVI  R7, 3
        AND   R8, R24, R7
        IADD  R8, R8, R2
c0_l13:
        LD.S R27, [R4+0]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l13, c0_e14
c0_e14:
        IADD R26, R27, R12
        @!P3 ST.S [R4+576], R22
        FMUL R28, R24, R34
        ISETP.EQ P3, R20, R14
        ISETP.LT.U P2, R20, R13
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
        ST.G1 [R11+3072], R28
        ST.G1 [R11+3264], R29
        ST.G1 [R11+3456], R30
        ST.G1 [R11+3648], R31
        ST.G1 [R11+3840], R32
        ST.G1 [R11+4032], R33
        ST.G1 [R11+4224], R34
        ST.G1 [R11+4416], R35
        EXIT
c1_entry:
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        FSETP.LE P0, R18, R19
        FSETP.LE P1, R21, R20
        MOVI  R7, 7
        ISETP.GE P2, R1, R7
        MOVI  R7, 14
        ISETP.NE P3, R1, R7
        MOVI R14, 0x3c003c00
        FFMA R12, R19, R15, R20
        XOR R17, R17, R19
        FFMA R19, R21, R15, R15
        @P1 BRA c1_t1, c1_j2
        IDP4A.SU R20, R21, R19, R14
        AND   R7, R1, R2
        ATOM.S.OR R21, [R6+64], R7
        @!P2 ST.S [R4+1024], R16
        ISETP.LT P0, R15, R17
        HMUL2 R21, R20, R20
        I2F.U R16, R18
        FMAX R19, R14, R16
        ISETP.LE P3, R17, R19
        BRA   c1_j2, c1_j2
c1_t1:
        LD.G2 R13, [R3+0]
        IMAD R17, R17, R15, R17
c1_j2:
        LD.G2 R16, [R3+0]
        @P2 IDP4A.SU R17, R15, R15, R12
        HADD2 R21, R14, R16
        ST.S  [R4+1536], R15
        BAR   6, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R14, [R11+1536]
        BAR   7, 0
        IDP4A R13, R16, R18, R15
        ATOM.G3.MAX.U R12, [R5+32], R21
        IDP4A.SU R12, R19, R20, R13
        @!P0 FADD R16, R21, R16
        IMAD R19, R14, R20, R12
        IMAX R13, R15, R21
        FMUL R15, R19, R16
        MUFU.SIN R14, R20
        ST.G2 [R3+0], R12
        ATOM.G3.MIN R15, [R5+32], R19
        @!P0 F2I.U R21, R12
        IMIN R20, R16, R18
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c1_l3:
        @!P2 IMAX.U R16, R18, R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l3, c1_e4
c1_e4:
        ST.S  [R4+1024], R21
        BAR   4, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R20, [R11+1024]
        BAR   5, 128
        ST.S [R4+1024], R14
        @!P1 BRA c1_t5, c1_j6
        IMAD R18, R16, R12, R18
        @P0 ATOM.S.MIN R20, [R6+64], R19
        IMUL R12, R19, R13
        @!P2 FMAX R16, R14, R16
        ISETP.LT P1, R18, R18
        BRA   c1_j6, c1_j6
c1_t5:
        MUFU.SQRT R13, R21
c1_j6:
        FSETP.NE P2, R21, R14
        SHR R18, R18, R18
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c1_l7:
        FMIN R19, R18, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l7, c1_e8
c1_e8:
        FMIN R18, R17, R15
        ST.S  [R4+1024], R18
        BAR   7, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R16, [R11+1024]
        BAR   0, 128
        IMAD R20, R21, R16, R13
        ISETP.LE P2, R14, R12
        @P2 BRA c1_t9, c1_j10
        SRA R20, R21, R19
        BRA   c1_j10, c1_j10
c1_t9:
        AND   R7, R1, R2
        ATOM.G3.MAX R14, [R5+96], R7
        AND   R7, R1, R2
        @P3 ATOM.G3.CAS R17, [R5+96], R7, R10
        AND   R7, R1, R2
        ATOM.S.EXCH R17, [R6+64], R7
        FMIN R19, R15, R19
        @!P0 XOR R19, R12, R14
        FMUL R13, R13, R12
        EXIT
        EXIT
c1_j10:
        FMIN R19, R15, R15
        IDP4A.UU R20, R21, R21, R19
        FMAX R21, R12, R13
        @P2 LD.G2 R12, [R3+4]
        ISETP.GT.U P3, R12, R20
        IADD R20, R19, R19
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
c2_entry:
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        FSETP.LT P0, R28, R13
        FSETP.LT P1, R16, R21
        FSETP.LT P2, R17, R27
        MOVI  R7, 10
        ISETP.GT P3, R1, R7
        MUFU.SIN R13, R21
        FFMA R20, R24, R20, R22
        FMUL R20, R28, R25
        @P2 BRA c2_t1, c2_j2
        AND   R7, R1, R2
        ATOM.G3.CAS R29, [R5+64], R7, R1
        @P0 BRA c2_t3, c2_j4
        ATOM.G3.MAX R26, [R5+32], R17
        AND   R7, R1, R2
        ATOM.G3.AND R29, [R5+0], R7
        HMUL2 R24, R14, R18
        @!P0 BRA c2_t5, c2_j6
        @!P3 ATOM.G3.XOR R23, [R5+96], R1
        @P1 LD.S R16, [R4+384]
        OR R23, R12, R26
        HFMA2 R14, R24, R22, R27
        FMUL R28, R24, R26
        IMAD R16, R24, R15, R18
        MOVI  R7, 8
        ISETP.EQ P3, R1, R7
        BRA   c2_j6, c2_j6
c2_t5:
        IMIN R29, R17, R12
        FMUL R24, R18, R28
c2_j6:
        BRA   c2_j4, c2_j4
c2_t3:
        SEL R16, R23, R19, P3
        @!P1 BRA c2_t7, c2_j8
        LD.G2 R29, [R3+24]
        ISETP.LE.U P3, R13, R19
        BRA   c2_j8, c2_j8
c2_t7:
        SHR R23, R13, R24
        @!P1 IDP4A.SU R22, R24, R12, R23
        FMUL R20, R18, R25
        ISETP.LT.U P0, R26, R25
c2_j8:
c2_j4:
        BRA   c2_j2, c2_j2
c2_t1:
        @P1 BRA c2_t9, c2_j10
        IMAX R25, R24, R27
        XOR R20, R17, R12
        MOVI  R7, 31
        ISETP.LT P1, R1, R7
        ST.S [R4+256], R24
        LD.G2 R25, [R3+0]
        ATOM.G3.EXCH R21, [R5+96], R1
        BRA   c2_j10, c2_j10
c2_t9:
        @P0 ATOM.S.MIN.U R23, [R6+32], R1
        IDP4A R22, R19, R28, R12
        IDP4A.US R21, R29, R27, R12
        @P3 MOVI R24, 0x80000000
        ST.S [R4+128], R28
        SHL R18, R17, R22
        SEL R13, R15, R25, P0
        MOVI  R7, 3
        AND   R8, R25, R7
        IADD  R8, R8, R2
c2_l11:
        SEL R28, R27, R27, P1
        FSETP.GT P2, R21, R23
        ST.S [R4+128], R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l11, c2_e12
c2_e12:
c2_j10:
c2_j2:
        ST.S  [R4+256], R20
        BAR   2, 32
        LD.S  R21, [R4+256]
        BAR   3, 32
        FMUL R29, R19, R21
        @P2 BRA c2_t13, c2_j14
        IMAX.U R25, R28, R12
        LD.G2 R16, [R3+0]
        FSETP.EQ P3, R19, R17
        BRA   c2_j14, c2_j14
c2_t13:
        ST.G2 [R3+24], R19
        @P0 BRA c2_t15, c2_j16
        @P3 IDP4A R28, R23, R12, R21
        @!P2 HMUL2 R28, R22, R20
        FSETP.LE P3, R24, R13
        IDP4A.SU R22, R14, R26, R27
        FADD R15, R22, R24
        @!P1 IDP4A.US R14, R19, R15, R15
        BRA   c2_j16, c2_j16
c2_t15:
        IDP4A.US R12, R19, R18, R29
        IDP4A.US R17, R21, R24, R14
c2_j16:
c2_j14:
        @!P2 FMAX R26, R16, R28
        LD.G2 R15, [R3+24]
        FFMA R16, R23, R22, R29
        @!P1 SRA R28, R18, R29
        ISETP.GT.U P1, R22, R20
        MOVI R20, 0xffffffff
        LD.G2 R26, [R3+24]
        AND   R7, R1, R2
        ATOM.G3.MIN.U R14, [R5+0], R7
        IADD R21, R26, R28
        @P3 SHR R14, R15, R16
        @P3 IDP4A.UU R18, R26, R20, R15
        IDP4A.UU R13, R28, R25, R24
        @!P1 LD.S R23, [R4+256]
        MOVI  R7, 27
        ISETP.LE P1, R1, R7
        ATOM.G3.XOR R14, [R5+0], R1
        LD.G2 R16, [R3+8]
        IMAX R23, R18, R18
        ST.S  [R4+128], R27
        BAR   7, 32
        LD.S  R12, [R4+128]
        BAR   0, 32
        ATOM.G3.MAX R21, [R5+64], R1
        ATOM.G3.OR R21, [R5+0], R1
        ATOM.G3.EXCH R22, [R5+0], R1
        ATOM.G3.OR R24, [R5+32], R1
        LD.G2 R12, [R3+0]
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c2_l17:
        EXIT
        SHL R21, R24, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l17, c2_e18
c2_e18:
        @!P2 HFMA2 R29, R23, R12, R22
        FMAX R28, R16, R15
        FSETP.EQ P0, R26, R28
        IDP4A.UU R14, R23, R13, R13
        AND R20, R21, R16
        IMAD R15, R25, R18, R21
        MOV R13, R24
        SRA R16, R27, R27
        LD.G2 R14, [R3+16]
        IDP4A R19, R18, R14, R13
        FMUL R25, R26, R15
        AND   R7, R1, R2
        @!P1 ATOM.S.MIN.U R19, [R6+32], R7
        LD.G2 R23, [R3+0]
        @P0 BRA c2_t19, c2_j20
        @P0 ATOM.G3.OR R23, [R5+32], R1
        MOVI R12, 0x00000001
        BRA   c2_j20, c2_j20
c2_t19:
        LD.G2 R15, [R3+16]
        @P3 FADD R28, R22, R18
        MOVI  R7, 17
        ISETP.LT P1, R1, R7
        IDP4A.SU R26, R27, R25, R27
        MOVI  R7, 15
        ISETP.GE P2, R1, R7
        I2F R23, R17
        ISETP.LE.U P2, R13, R16
        OR R21, R27, R26
c2_j20:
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
        EXIT
