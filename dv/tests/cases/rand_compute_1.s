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
        ST.G2 [R3+12], R19
        IMAX.U R13, R18, R16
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
        @!P2 ATOM.S.ADD R12, [R6+32], R26
        IMAD R35, R12, R32, R24
        @P3 DMUL R34, R28, R26
        DMUL R32, R34, R30
c1_j8:
        ST.S  [R4+0], R29
        BAR   4, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+0]
        BAR   5, 0
        ST.G2 [R3+0], R20
        ST.G2 [R3+0], R19
        @!P2 F2I R22, R14
        MOVI  R7, 3
        AND   R8, R32, R7
        IADD  R8, R8, R2
c1_l11:
        FFMA R27, R31, R24, R27
        FMIN R12, R14, R19
        MOVI  R7, 20
        ISETP.EQ P0, R1, R7
        IADD R24, R15, R29
        DMUL R14, R16, R14
        FSETP.LE P2, R31, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        MOVI  R7, 21
        ISETP.GE P3, R1, R7
        FFMA R34, R29, R33, R27
        ISETP.NE P3, R35, R31
        IMAX R15, R22, R26
        @!P1 SEL R21, R15, R31, P1
        MOVI  R7, 26
        ISETP.LT P1, R1, R7
        @P1 HFMA2 R23, R24, R17, R32
        ST.S  [R4+512], R25
        BAR   1, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R15, [R11+512]
        BAR   2, 0
        @P1 BRA c1_t13, c1_j14
        DMUL R24, R18, R16
        BRA   c1_j14, c1_j14
c1_t13:
        DFMA R12, R30, R12, R20
        @!P3 FADD R32, R21, R14
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c1_l15:
        ISETP.GT P3, R16, R12
        EXIT
        XOR R30, R20, R28
        @!P3 FFMA R35, R14, R23, R27
        DFMA R28, R28, R20, R28
        @P1 FMUL R23, R14, R34
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l15, c1_e16
c1_e16:
c1_j14:
        HFMA2 R32, R26, R16, R15
        FSETP.LE P2, R25, R27
        ISETP.GE P0, R35, R16
        MOVI  R7, 30
        ISETP.LE P3, R1, R7
        @P1 DADD R14, R32, R12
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
        MOVI  R7, 26
        ISETP.LT P0, R1, R7
        MOVI  R7, 18
        ISETP.NE P1, R1, R7
        FSETP.LE P2, R20, R17
        MOVI  R7, 3
        ISETP.LT P3, R1, R7
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l1:
        @!P3 FMUL R16, R18, R20
        HFMA2 R20, R24, R20, R23
        MOVI  R7, 31
        ISETP.NE P0, R1, R7
        FMIN R21, R23, R25
        MOVI  R7, 3
        AND   R9, R13, R7
        IADD  R9, R9, R2
c2_l3:
        @P3 DMUL R14, R14, R20
        FMUL R22, R17, R21
        LD.G2 R13, [R3+8448]
        FSETP.NE P3, R12, R16
        IMIN R16, R19, R14
        ISETP.LE.U P2, R16, R15
        DFMA R22, R24, R18, R18
        MOVI R12, 0x00000001
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        XOR R17, R19, R16
        @!P3 SEL R13, R25, R17, P2
        @P2 BRA c2_t5, c2_j6
        LD.S R21, [R4+0]
        @!P3 BRA c2_t7, c2_j8
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l9:
        ISETP.GE P3, R24, R14
        FSETP.GT P2, R24, R22
        DADD R14, R16, R18
        DADD R20, R12, R14
        ST.G2 [R3+0], R20
        ISETP.NE.U P0, R15, R20
        ISETP.NE P3, R20, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l9, c2_e10
c2_e10:
        BRA   c2_j8, c2_j8
c2_t7:
        @P0 BRA c2_t11, c2_j12
        IMAX.U R19, R21, R23
        ST.G2 [R3+8448], R19
        @!P1 LD.S R24, [R4+256]
        @!P2 ATOM.S.EXCH R14, [R6+96], R1
        FMUL R21, R16, R21
        FMAX R15, R17, R25
        FMAX R16, R18, R22
        BRA   c2_j12, c2_j12
c2_t11:
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l13:
        ISETP.EQ.U P2, R21, R16
        MOVI  R7, 31
        ISETP.NE P2, R1, R7
        MOVI  R7, 22
        ISETP.GT P2, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
c2_j12:
c2_j8:
        BRA   c2_j6, c2_j6
c2_t5:
        @P1 BRA c2_t15, c2_j16
        FMIN R20, R16, R15
        DFMA R16, R20, R24, R22
        BRA   c2_j16, c2_j16
c2_t15:
        @!P0 FFMA R17, R13, R18, R12
        @!P2 HMUL2 R14, R25, R13
        AND   R7, R1, R2
        ATOM.S.OR R24, [R6+64], R7
c2_j16:
        @!P1 BRA c2_t17, c2_j18
        @P1 BRA c2_t19, c2_j20
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l21:
        @P2 ATOM.S.AND R25, [R6+96], R1
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l21, c2_e22
c2_e22:
        BRA   c2_j20, c2_j20
c2_t19:
        FADD R24, R13, R13
        DMUL R24, R16, R18
        IMAD R23, R21, R17, R13
c2_j20:
        BRA   c2_j18, c2_j18
c2_t17:
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l23:
        ISETP.LT P3, R19, R15
        MOVI  R7, 9
        ISETP.GT P1, R1, R7
        SEL R13, R19, R24, P2
        FMIN R24, R20, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l23, c2_e24
c2_e24:
c2_j18:
c2_j6:
        ST.S  [R4+512], R19
        BAR   1, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+512]
        BAR   2, 0
        @P2 IMIN.U R13, R24, R13
        MOVI R18, 0xffffffff
        DFMA R16, R20, R18, R18
        @P1 BRA c2_t25, c2_j26
        @P3 ST.G2 [R3+0], R24
        MOVI  R7, 16
        ISETP.LE P2, R1, R7
        @!P2 LD.G2 R12, [R3+16896]
        @!P1 FMUL R16, R15, R24
        BRA   c2_j26, c2_j26
c2_t25:
        ST.G2 [R3+25344], R14
        SRA R20, R17, R12
        @P0 BRA c2_t27, c2_j28
        @!P1 BRA c2_t29, c2_j30
        DMUL R12, R20, R24
        MOVI  R7, 28
        ISETP.GT P1, R1, R7
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l31:
        FMIN R14, R16, R13
        MOVI  R7, 8
        ISETP.LE P2, R1, R7
        DFMA R12, R18, R18, R16
        EXIT
        FMIN R25, R23, R23
        FSETP.NE P0, R15, R13
        @P3 DMUL R20, R22, R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l31, c2_e32
c2_e32:
        BRA   c2_j30, c2_j30
c2_t29:
        FFMA R15, R17, R18, R20
c2_j30:
        BRA   c2_j28, c2_j28
c2_t27:
        @!P0 BRA c2_t33, c2_j34
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l35:
        FMUL R12, R21, R17
        IADD R14, R25, R17
        AND   R7, R1, R2
        ATOM.S.CAS R25, [R6+0], R7, R1
        HFMA2 R19, R17, R22, R17
        DADD R12, R22, R14
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P2 LD.G2 R19, [R3+0]
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l35, c2_e36
c2_e36:
        BRA   c2_j34, c2_j34
c2_t33:
        LD.S R22, [R4+256]
        ST.S [R4+0], R19
        MOVI  R7, 22
        ISETP.GE P3, R1, R7
c2_j34:
c2_j28:
c2_j26:
        MOVI  R7, 11
        ISETP.GE P0, R1, R7
        IMAX.U R13, R24, R13
        ATOM.S.EXCH R18, [R6+0], R1
        IMUL R16, R17, R19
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
        EXIT
