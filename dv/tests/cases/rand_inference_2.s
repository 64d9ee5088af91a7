; random kernels, full-inference, seed 2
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
        MOVI  R7, 1024
        IADD  R6, R5, R7
        FSETP.EQ P0, R20, R26
        MOVI  R7, 9
        ISETP.NE P1, R1, R7
        MOVI  R7, 7
        ISETP.GT P2, R1, R7
        MOVI  R7, 2
        ISETP.GE P3, R1, R7
        @!P0 IDP4A R24, R27, R31, R16
        F2I.U R27, R26
        @!P3 SEL R35, R14, R25, P1
        @P1 FFMA R24, R16, R21, R29
        IDP4A.US R29, R33, R23, R19
        ISETP.EQ.U P2, R26, R28
        @P3 BRA c0_t1, c0_j2
        ATOM.S.MAX.U R18, [R6+0], R1
        ISETP.LT.U P1, R25, R26
        F2I R32, R23
        MOVI  R7, 27
        ISETP.EQ P0, R1, R7
        SRA R19, R24, R12
        @P3 IDP4A.SU R34, R29, R28, R28
        IDP4A.US R19, R15, R21, R35
        @P3 IMIN.U R32, R18, R13
        BRA   c0_j2, c0_j2
c0_t1:
        ST.S [R4+256], R29
        IDP4A.UU R25, R25, R20, R25
        FMUL R12, R31, R26
        ISETP.NE.U P1, R18, R16
c0_j2:
        @!P3 BRA c0_t3, c0_j4
        AND   R7, R1, R2
        @!P3 ATOM.S.AND R30, [R6+96], R7
        IMAX R33, R22, R32
        IMAD R28, R33, R13, R13
        @P1 IDP4A R14, R23, R34, R27
        FMUL R30, R30, R20
        LD.G2 R26, [R3+20]
        @!P2 OR R32, R27, R31
        BRA   c0_j4, c0_j4
c0_t3:
        ATOM.S.EXCH R17, [R6+96], R12
        IDP4A R33, R20, R28, R32
        @P2 ATOM.S.CAS R25, [R6+96], R1, R10
        IDP4A R22, R17, R29, R27
        @!P1 SEL R26, R16, R31, P2
c0_j4:
        ST.S  [R4+0], R28
        BAR   3, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R29, [R11+0]
        BAR   4, 0
        LD.S R16, [R4+512]
        ST.G2 [R3+0], R12
        MUFU.SQRT R32, R30
        IDP4A.US R18, R23, R33, R17
        IDP4A R22, R31, R15, R16
        @!P2 BRA c0_t5, c0_j6
        LD.S R17, [R4+512]
        @!P1 IMIN.U R26, R27, R30
        @P1 BRA c0_t7, c0_j8
        IADD R19, R20, R27
        @!P1 HMUL2 R30, R32, R21
        @!P1 BRA c0_t9, c0_j10
        @P2 MOVI R26, 0xff800000
        @!P2 SRA R27, R21, R28
        @!P1 FADD R14, R16, R23
        FSETP.NE P2, R14, R19
        ISETP.EQ P2, R30, R24
        ISETP.GT.U P2, R32, R18
        BRA   c0_j10, c0_j10
c0_t9:
        IDP4A.US R35, R15, R22, R14
        MUFU.RCP R20, R22
        FSETP.LT P2, R12, R33
        MOV R20, R32
        @!P2 SHR R20, R18, R22
        @!P1 HADD2 R14, R24, R34
        MOVI  R7, 15
        ISETP.LE P1, R1, R7
c0_j10:
        BRA   c0_j8, c0_j8
c0_t7:
        FMUL R18, R13, R33
        @P0 LD.S R19, [R4+256]
        FMAX R35, R26, R27
        SHL R18, R29, R21
        I2F.U R19, R20
        FMAX R23, R23, R28
c0_j8:
        BRA   c0_j6, c0_j6
c0_t5:
        FSETP.NE P2, R31, R30
        @P1 IMAD R35, R15, R31, R32
        IDP4A.SU R22, R34, R22, R34
c0_j6:
        ST.S  [R4+256], R24
        BAR   0, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R29, [R11+256]
        BAR   1, 64
        IDP4A.SU R23, R27, R17, R20
        AND   R7, R1, R2
        ATOM.S.MAX.U R35, [R6+0], R7
        @!P3 FADD R24, R24, R14
        HFMA2 R17, R35, R17, R25
        HFMA2 R14, R25, R16, R32
        HADD2 R23, R33, R23
        @!P3 BRA c0_t11, c0_j12
        IMUL R19, R18, R19
        LD.S R18, [R4+0]
        BRA   c0_j12, c0_j12
c0_t11:
        HFMA2 R19, R28, R30, R19
c0_j12:
        FMIN R20, R24, R20
        FMAX R26, R30, R14
        SRA R32, R12, R16
        FMAX R17, R20, R21
        MOVI  R7, 6
        ISETP.LT P0, R1, R7
        IADD R14, R23, R31
        IDP4A R15, R19, R14, R33
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l13:
        @P0 EXIT
        FMUL R19, R35, R34
        IDP4A.UU R17, R26, R17, R25
        HFMA2 R27, R15, R26, R24
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l13, c0_e14
c0_e14:
        IMAX R15, R26, R33
        FMAX R19, R27, R33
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
        ST.G1 [R11+5120], R32
        ST.G1 [R11+5376], R33
        ST.G1 [R11+5632], R34
        ST.G1 [R11+5888], R35
        EXIT
c1_entry:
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        MOVI  R7, 21
        ISETP.LT P0, R1, R7
        MOVI  R7, 3
        ISETP.GE P1, R1, R7
        FSETP.NE P2, R30, R19
        MOVI  R7, 30
        ISETP.LT P3, R1, R7
        ST.G2 [R3+12672], R25
        SEL R23, R19, R19, P1
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c1_l1:
        HMUL2 R23, R30, R19
        SHL R15, R15, R25
        IMIN.U R28, R27, R14
        @P1 ST.G2 [R3+8448], R25
        ATOM.S.EXCH R23, [R6+0], R1
        IMIN.U R21, R12, R21
        HADD2 R27, R15, R26
        ISETP.GT P1, R19, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l1, c1_e2
c1_e2:
        IDP4A.US R14, R17, R19, R16
        LD.S R27, [R4+256]
        @P1 LD.G2 R26, [R3+12672]
        SRA R15, R21, R22
        ST.S  [R4+256], R19
        BAR   3, 32
        LD.S  R23, [R4+256]
        BAR   4, 32
        ISETP.LT P0, R29, R26
        @P1 FMAX R15, R23, R30
        XOR R16, R22, R27
        ISETP.LE P3, R20, R29
        FMUL R31, R29, R12
        @!P0 ST.G2 [R3+8448], R30
        FMAX R24, R23, R12
        IMAX R15, R17, R21
        LD.G2 R28, [R3+4226]
        @!P3 FADD R12, R16, R29
        @!P0 BRA c1_t3, c1_j4
        IDP4A.US R15, R14, R23, R23
        BRA   c1_j4, c1_j4
c1_t3:
        @P2 ST.G2 [R3+8448], R19
        FMIN R22, R18, R12
        FMAX R12, R24, R12
c1_j4:
        ISETP.GT.U P1, R13, R13
        FMUL R12, R17, R31
        FMIN R18, R20, R31
        @P3 HADD2 R13, R19, R27
        ST.S  [R4+256], R23
        BAR   7, 0
        LD.S  R30, [R4+256]
        BAR   0, 0
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c1_l5:
        @!P3 BRA c1_t7, c1_j8
        IMAX R29, R26, R23
        FFMA R23, R20, R31, R25
        @P3 MOVI R24, 0x00000001
        FFMA R29, R16, R24, R14
        EXIT
        BRA   c1_j8, c1_j8
c1_t7:
        MOVI R16, 0x16615d99
        IDP4A.US R30, R30, R31, R19
        IMAX.U R25, R21, R24
        LD.G2 R18, [R3+12672]
        @!P3 EXIT
c1_j8:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l5, c1_e6
c1_e6:
        ST.S [R4+0], R19
        ISETP.EQ P0, R25, R21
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
        MOVI  R7, 768
        IADD  R6, R5, R7
        MOVI  R7, 2
        ISETP.NE P0, R1, R7
        MOVI  R7, 14
        ISETP.GE P1, R1, R7
        MOVI  R7, 14
        ISETP.NE P2, R1, R7
        MOVI  R7, 22
        ISETP.GE P3, R1, R7
        @P0 IADD R27, R16, R15
        @!P2 IMAD R27, R21, R18, R23
        AND   R7, R1, R2
        ATOM.S.EXCH R28, [R6+64], R7
        IDP4A R14, R25, R15, R25
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c2_l1:
        FADD R20, R28, R27
        MOVI  R7, 3
        AND   R9, R21, R7
        IADD  R9, R9, R2
c2_l3:
        F2I.U R25, R28
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        IDP4A.US R20, R19, R28, R27
        MOVI  R7, 22
        ISETP.EQ P1, R1, R7
        ST.G0 [R3+0], R17
        LD.S R20, [R4+384]
        ST.S  [R4+192], R18
        BAR   0, 0
        LD.S  R15, [R4+192]
        BAR   1, 0
        IDP4A R28, R20, R25, R22
        ST.G2 [R3+8], R17
        FADD R19, R17, R12
        SHR R15, R18, R16
        I2F R22, R18
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l5:
        LD.G2 R21, [R3+8]
        FMAX R20, R22, R26
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l7:
        IDP4A.SU R19, R26, R18, R16
        @P1 ST.S [R4+192], R29
        FMIN R16, R19, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l7, c2_e8
c2_e8:
        ST.S  [R4+384], R19
        BAR   0, 0
        LD.S  R17, [R4+384]
        BAR   1, 0
        @!P1 ST.S [R4+384], R26
        IDP4A R23, R25, R18, R27
        IDP4A.UU R16, R21, R19, R29
        @P0 ST.G2 [R3+24], R22
        IDP4A.US R28, R17, R22, R17
        @P1 HFMA2 R27, R22, R25, R16
        @P2 HADD2 R18, R25, R24
        ST.G2 [R3+8], R25
        @!P2 BRA c2_t9, c2_j10
        @P3 BRA c2_t11, c2_j12
        I2F.U R12, R27
        @!P0 SEL R27, R26, R13, P3
        ISETP.GE.U P2, R26, R14
        MOVI  R7, 15
        ISETP.NE P3, R1, R7
        BRA   c2_j12, c2_j12
c2_t11:
        @P2 ST.S [R4+0], R28
        EXIT
        EXIT
        @P2 SHL R25, R27, R21
        MOVI  R7, 5
        ISETP.LT P2, R1, R7
c2_j12:
        BRA   c2_j10, c2_j10
c2_t9:
        @P3 BRA c2_t13, c2_j14
        MOVI  R7, 20
        ISETP.EQ P0, R1, R7
        @P1 LD.G2 R24, [R3+24]
        LD.G2 R26, [R3+8]
        BRA   c2_j14, c2_j14
c2_t13:
        @P0 OR R17, R15, R18
c2_j14:
c2_j10:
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
        FSETP.NE P0, R20, R22
        FSETP.NE P1, R15, R22
        MOVI  R7, 26
        ISETP.GT P2, R1, R7
        MOVI  R7, 13
        ISETP.GT P3, R1, R7
        MOVI  R7, 9
        ISETP.LT P2, R1, R7
        HMUL2 R13, R14, R23
        I2F R13, R18
        IDP4A R18, R21, R13, R13
        IMAX.U R16, R16, R15
        ISETP.NE.U P2, R18, R17
        @!P3 BRA c3_t1, c3_j2
        HMUL2 R13, R20, R17
        LD.G2 R23, [R3+576]
        OR R18, R16, R17
        MOVI  R7, 27
        ISETP.LE P2, R1, R7
        LD.S R19, [R4+192]
        BRA   c3_j2, c3_j2
c3_t1:
        IDP4A.UU R16, R12, R20, R19
        MOVI R23, 0x7c00fc00
        FMAX R18, R18, R17
        MOVI  R7, 27
        ISETP.LT P0, R1, R7
c3_j2:
        ST.S  [R4+192], R19
        BAR   6, 0
        LD.S  R21, [R4+192]
        BAR   7, 0
        @P3 HMUL2 R20, R15, R23
        @!P0 BRA c3_t3, c3_j4
        @P1 BRA c3_t5, c3_j6
        LD.G2 R12, [R3+0]
        @P2 HFMA2 R15, R23, R12, R17
        LD.G2 R21, [R3+0]
        BRA   c3_j6, c3_j6
c3_t5:
        IDP4A R14, R12, R21, R15
        ISETP.NE P1, R16, R14
        IDP4A.UU R22, R16, R19, R16
        @P0 HFMA2 R17, R12, R23, R15
c3_j6:
        BRA   c3_j4, c3_j4
c3_t3:
        IMAX R17, R18, R16
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c3_l7:
        FFMA R15, R17, R13, R23
        IDP4A.US R17, R14, R15, R19
        ISETP.NE.U P1, R17, R12
        FSETP.LE P1, R15, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l7, c3_e8
c3_e8:
c3_j4:
        ST.S  [R4+576], R18
        BAR   3, 0
        LD.S  R20, [R4+576]
        BAR   4, 0
        SHL R22, R16, R23
        FMAX R13, R23, R12
        MOVI  R7, 3
        ISETP.NE P3, R1, R7
        I2F.U R17, R19
        SRA R17, R16, R16
        @!P3 FADD R13, R21, R22
        @!P2 IDP4A.US R23, R13, R18, R16
        FMAX R13, R17, R15
        IMUL R23, R19, R14
        ISETP.LE P3, R18, R19
        MUFU.COS R12, R14
        ST.G2 [R3+192], R22
        LD.G2 R13, [R3+192]
        FSETP.LE P0, R23, R18
        ST.S  [R4+384], R16
        BAR   7, 0
        LD.S  R20, [R4+384]
        BAR   0, 0
        @P1 IMAD R16, R12, R20, R20
        FMUL R14, R22, R21
        SEL R16, R21, R23, P2
        @!P2 IMAX R17, R22, R20
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c3_l9:
        EXIT
        FMIN R15, R22, R15
        EXIT
        IDP4A.SU R18, R19, R17, R17
        @P3 EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l9, c3_e10
c3_e10:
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
