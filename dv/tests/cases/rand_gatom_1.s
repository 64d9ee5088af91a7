; random kernels, full-compute, seed 1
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
        FSETP.GT P0, R21, R19
        MOVI  R7, 15
        ISETP.LT P1, R1, R7
        MOVI  R7, 15
        ISETP.GT P2, R1, R7
        MOVI  R7, 19
        ISETP.GT P3, R1, R7
        @!P0 BRA c0_t1, c0_j2
        ST.S [R4+0], R20
        FADD R13, R16, R19
        @!P0 BRA c0_t3, c0_j4
        @P3 MUFU.SQRT R18, R20
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c0_l5:
        LD.S R12, [R4+384]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l5, c0_e6
c0_e6:
        BRA   c0_j4, c0_j4
c0_t3:
        LD.S R17, [R4+128]
        AND R14, R21, R17
        SRA R15, R17, R19
        IMIN R18, R14, R19
        IMAD R15, R19, R16, R18
c0_j4:
        BRA   c0_j2, c0_j2
c0_t1:
        DADD R16, R16, R16
        ISETP.LT P2, R17, R13
        FMUL R19, R17, R16
        SHR R16, R19, R14
        DFMA R12, R14, R18, R16
c0_j2:
        ST.S  [R4+256], R16
        BAR   4, 0
        LD.S  R19, [R4+256]
        BAR   5, 0
        IMAD R20, R15, R21, R12
        MOVI  R7, 27
        ISETP.EQ P3, R1, R7
        SEL R14, R20, R12, P3
        ST.G2 [R3+24], R21
        @!P2 DADD R12, R14, R18
        @!P3 OR R12, R19, R18
        SEL R13, R19, R19, P2
        AND   R7, R1, R2
        ATOM.G3.ADD R16, [R5+32], R7
        ISETP.GE P3, R19, R19
        @P3 BRA c0_t7, c0_j8
        IMAD R21, R17, R14, R19
        ST.S [R4+384], R12
        LD.S R20, [R4+0]
        MOVI  R7, 12
        ISETP.GE P0, R1, R7
        EXIT
        EXIT
        EXIT
        BRA   c0_j8, c0_j8
c0_t7:
        @P3 BRA c0_t9, c0_j10
        DFMA R16, R18, R12, R12
        BRA   c0_j10, c0_j10
c0_t9:
        LD.G2 R12, [R3+24]
        @!P1 ST.G2 [R3+36], R19
        DMUL R14, R20, R16
        MOVI R12, 0x00000001
        EXIT
        LD.G2 R13, [R3+36]
c0_j10:
c0_j8:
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
c1_entry:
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
        FSETP.NE P0, R22, R27
        MOVI  R7, 18
        ISETP.NE P1, R1, R7
        MOVI  R7, 19
        ISETP.NE P2, R1, R7
        MOVI  R7, 3
        ISETP.LT P3, R1, R7
        HADD2 R12, R27, R32
        HFMA2 R34, R21, R34, R32
        AND R27, R16, R15
        @P2 IMAX R20, R17, R12
        LD.G0 R25, [R3+12288]
        DADD R24, R16, R30
        @P3 BRA c1_t1, c1_j2
        FMIN R22, R35, R22
        MOVI  R7, 3
        AND   R8, R34, R7
        IADD  R8, R8, R2
c1_l3:
        HFMA2 R35, R29, R27, R20
        XOR R29, R33, R18
        @!P0 IMAD R23, R33, R24, R31
        ISETP.EQ.U P3, R28, R25
        FSETP.GT P1, R20, R33
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l3, c1_e4
c1_e4:
        BRA   c1_j2, c1_j2
c1_t1:
        DFMA R14, R32, R32, R18
        @!P0 BRA c1_t5, c1_j6
        FMAX R13, R35, R31
        FFMA R12, R31, R16, R35
        ISETP.LE.U P2, R19, R24
        ST.S [R4+1024], R12
        @P3 IMAD R27, R20, R35, R14
        FSETP.LE P2, R19, R18
        LD.S R28, [R4+512]
        BRA   c1_j6, c1_j6
c1_t5:
        @!P1 IMUL R14, R32, R27
        @!P2 ST.G2 [R3+396], R27
        MOVI  R7, 28
        ISETP.GT P2, R1, R7
        @!P3 ATOM.S.ADD R12, [R6+96], R1
        MOVI R34, 0x80000001
        @!P0 IMAD R14, R29, R34, R31
c1_j6:
c1_j2:
        ST.S  [R4+1024], R13
        BAR   3, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R28, [R11+1024]
        BAR   4, 0
        FADD R34, R28, R19
        FMIN R15, R20, R12
        LD.G2 R23, [R3+396]
        @P0 DADD R16, R32, R18
        FMIN R13, R16, R19
        MOVI  R7, 20
        ISETP.EQ P2, R1, R7
        @!P0 BRA c1_t7, c1_j8
        HADD2 R29, R16, R28
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c1_l9:
        I2F.U R23, R24
        @P1 LD.G2 R26, [R3+0]
        ST.G2 [R3+396], R31
        DMUL R14, R32, R26
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l9, c1_e10
c1_e10:
        BRA   c1_j8, c1_j8
c1_t7:
        @P2 ST.G2 [R3+0], R28
        @!P2 ATOM.G3.MIN.U R31, [R5+96], R1
        MOVI  R7, 0
        ISETP.GE P0, R1, R7
        SEL R16, R34, R25, P2
        HFMA2 R23, R15, R24, R32
c1_j8:
        ST.S  [R4+0], R29
        BAR   4, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+0]
        BAR   5, 0
        ATOM.G3.AND R30, [R5+64], R1
        @!P1 BRA c1_t11, c1_j12
        @P1 IMAD R32, R22, R28, R26
        HMUL2 R27, R28, R21
        AND   R7, R1, R2
        ATOM.G3.MAX R29, [R5+32], R7
        IMUL R23, R23, R12
        BRA   c1_j12, c1_j12
c1_t11:
        IMAX.U R34, R34, R23
        @!P3 DMUL R12, R22, R26
        F2I.U R18, R19
        DMUL R30, R26, R34
        DFMA R26, R14, R14, R28
        @!P3 IMUL R30, R31, R21
        FADD R23, R18, R21
c1_j12:
        @P3 FFMA R31, R28, R32, R30
        HADD2 R33, R18, R29
        @P1 LD.G2 R25, [R3+132]
        MOVI  R7, 12
        ISETP.EQ P2, R1, R7
        IMAX.U R12, R34, R28
        @P2 IMUL R16, R25, R30
        ISUB R16, R35, R14
        DFMA R22, R34, R12, R26
        ST.S  [R4+512], R30
        BAR   0, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R32, [R11+512]
        BAR   1, 0
        @P2 HADD2 R32, R24, R14
        IMAD R23, R27, R29, R22
        FMIN R28, R35, R25
        AND   R7, R1, R2
        ATOM.G3.AND R21, [R5+0], R7
        DMUL R16, R14, R18
        @!P2 BRA c1_t13, c1_j14
        FMIN R35, R21, R32
        IMAD R35, R16, R18, R16
        LD.S R24, [R4+1536]
        @P1 DADD R14, R32, R12
        EXIT
        DMUL R34, R24, R28
        EXIT
        FSETP.LE P2, R14, R12
        BRA   c1_j14, c1_j14
c1_t13:
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l15:
        @!P3 FMUL R21, R25, R29
        HFMA2 R29, R29, R34, R17
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l15, c1_e16
c1_e16:
c1_j14:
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
        ST.G1 [R11+11264], R34
        ST.G1 [R11+11776], R35
        EXIT
c2_entry:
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
        FSETP.NE P0, R18, R13
        MOVI  R7, 3
        ISETP.LT P1, R1, R7
        MOVI  R7, 28
        ISETP.GT P2, R1, R7
        MOVI  R7, 13
        ISETP.GE P3, R1, R7
        @!P1 HMUL2 R21, R19, R16
        HADD2 R13, R16, R14
        @P0 HMUL2 R22, R14, R16
        IMAD R15, R18, R25, R22
        @!P2 BRA c2_t1, c2_j2
        MOVI  R7, 28
        ISETP.LT P2, R1, R7
        DFMA R24, R24, R16, R16
        IMIN.U R18, R20, R17
        IMAD R21, R13, R12, R19
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l3:
        @P2 BRA c2_t5, c2_j6
        LD.S R21, [R4+0]
        MOVI  R7, 27
        ISETP.NE P0, R1, R7
        BRA   c2_j6, c2_j6
c2_t5:
        ATOM.G3.MIN R13, [R5+96], R1
        I2F.U R24, R22
c2_j6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        BRA   c2_j2, c2_j2
c2_t1:
        MUFU.SQRT R17, R15
        MOVI  R7, 9
        ISETP.EQ P2, R1, R7
        MOVI  R7, 23
        ISETP.LT P2, R1, R7
        LD.G2 R13, [R3+0]
        ISETP.EQ P3, R13, R25
        ISETP.LE P0, R23, R25
c2_j2:
        MOVI R12, 0x669e8024
        HFMA2 R17, R12, R22, R14
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c2_l7:
        DADD R24, R18, R24
        ISETP.EQ P2, R18, R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l7, c2_e8
c2_e8:
        ST.S  [R4+1536], R14
        BAR   5, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+1536]
        BAR   6, 0
        IMAD R21, R16, R21, R24
        AND   R7, R1, R2
        ATOM.G3.EXCH R24, [R5+64], R7
        DFMA R20, R22, R18, R12
        FMIN R19, R12, R23
        ATOM.G3.XOR R23, [R5+32], R1
        ST.S [R4+1024], R24
        FMUL R13, R22, R15
        ST.S [R4+1024], R20
        AND   R7, R1, R2
        ATOM.G3.MIN.U R25, [R5+0], R7
        @!P3 BRA c2_t9, c2_j10
        @!P2 HMUL2 R14, R25, R13
        BRA   c2_j10, c2_j10
c2_t9:
        MOVI  R7, 3
        AND   R8, R25, R7
        IADD  R8, R8, R2
c2_l11:
        ATOM.G3.EXCH R17, [R5+32], R1
        @!P2 IMAX.U R15, R21, R20
        DMUL R20, R18, R14
        MOVI  R7, 2
        ISETP.LT P3, R1, R7
        ISUB R20, R25, R17
        LD.G2 R22, [R3+0]
        ATOM.G3.MIN R19, [R5+0], R17
        ISETP.LT P3, R19, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l11, c2_e12
c2_e12:
c2_j10:
        @!P1 BRA c2_t13, c2_j14
        SEL R13, R19, R24, P2
        FMIN R24, R20, R16
        ST.S [R4+0], R19
        SEL R21, R24, R16, P0
        BRA   c2_j14, c2_j14
c2_t13:
        MOVI R18, 0xffffffff
        DFMA R16, R20, R18, R18
c2_j14:
        ISETP.NE.U P0, R16, R20
        MOVI  R7, 1
        ISETP.NE P2, R1, R7
        ISETP.LT P3, R18, R14
        ATOM.S.MAX R22, [R6+96], R15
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
        EXIT
