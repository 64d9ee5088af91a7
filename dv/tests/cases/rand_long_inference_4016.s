; random kernels, full-inference, seed 4016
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
        FSETP.NE P0, R19, R13
        MOVI  R7, 22
        ISETP.LT P1, R1, R7
        MOVI  R7, 19
        ISETP.NE P2, R1, R7
        MOVI  R7, 30
        ISETP.GT P3, R1, R7
        ATOM.S.MIN R33, [R6+32], R17
        IDP4A.US R30, R31, R33, R21
        LD.G2 R24, [R3+0]
        ST.G2 [R3+1600], R17
        ISETP.GT.U P3, R13, R14
        ST.G2 [R3+4800], R17
        MOVI R33, 0x80000001
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c0_l1:
        @!P0 IDP4A.SU R27, R14, R29, R31
        SEL R26, R14, R23, P1
        @P1 BRA c0_t3, c0_j4
        FFMA R28, R30, R25, R12
        ST.G2 [R3+3200], R15
        @!P1 FMUL R31, R16, R27
        BRA   c0_j4, c0_j4
c0_t3:
        IDP4A.UU R33, R32, R31, R23
        LD.S R26, [R4+800]
        @!P0 LD.G2 R33, [R3+4800]
c0_j4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        @P0 IMUL R31, R25, R18
        FADD R30, R18, R30
        ISETP.GE.U P2, R14, R12
        HADD2 R30, R24, R26
        I2F.U R24, R22
        MOVI  R7, 14
        ISETP.EQ P2, R1, R7
        IMAX R28, R33, R17
        ST.S  [R4+0], R13
        BAR   0, 0
        LD.S  R26, [R4+0]
        BAR   1, 0
        @!P1 BRA c0_t5, c0_j6
        @P1 MUFU.RCP R29, R13
        IDP4A.UU R29, R20, R26, R28
        FFMA R27, R14, R30, R20
        @P1 ST.G2 [R3+4800], R13
        BRA   c0_j6, c0_j6
c0_t5:
        ISETP.LT P2, R21, R13
        MOV R15, R19
        @P1 HADD2 R24, R24, R30
        @P0 EXIT
        MOVI  R7, 31
        ISETP.GE P2, R1, R7
        FFMA R30, R27, R29, R24
c0_j6:
        @P0 ISUB R24, R30, R20
        ISETP.EQ P0, R20, R16
        @!P1 FMUL R25, R21, R16
        IDP4A.US R14, R21, R14, R20
        HFMA2 R32, R26, R33, R12
        IMIN.U R27, R28, R30
        FSETP.NE P0, R21, R21
        SHL R18, R21, R16
        @P1 F2I.U R25, R26
        @P2 IMUL R24, R18, R29
        IMUL R18, R14, R18
        @P0 BRA c0_t7, c0_j8
        EXIT
        @!P3 FMUL R32, R30, R12
        ST.G2 [R3+3200], R28
        SHL R26, R17, R23
        LD.G2 R25, [R3+4800]
        BRA   c0_j8, c0_j8
c0_t7:
        HFMA2 R29, R31, R25, R20
        FMUL R22, R18, R21
        MOVI  R7, 9
        ISETP.EQ P2, R1, R7
        LD.G2 R23, [R3+1600]
c0_j8:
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
        ST.G1 [R11+14400], R30
        ST.G1 [R11+15200], R31
        ST.G1 [R11+16000], R32
        ST.G1 [R11+16800], R33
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
        FSETP.GE P0, R15, R14
        FSETP.NE P1, R13, R14
        FSETP.LT P2, R12, R12
        MOVI  R7, 27
        ISETP.GE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l1:
        FMIN R17, R14, R20
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l1, c1_e2
c1_e2:
        MOVI  R7, 20
        ISETP.GT P3, R1, R7
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c1_l3:
        @!P0 BRA c1_t5, c1_j6
        FMIN R14, R12, R14
        FFMA R17, R18, R15, R17
        IMAD R17, R13, R21, R14
        FMIN R18, R21, R20
        MOVI  R7, 15
        ISETP.LE P0, R1, R7
        BRA   c1_j6, c1_j6
c1_t5:
        SHR R20, R17, R18
        ST.S [R4+1600], R13
        LD.G2 R19, [R3+7200]
        LD.G2 R20, [R3+2400]
        IDP4A.UU R16, R20, R18, R21
        @P0 BRA c1_t7, c1_j8
        @!P1 BRA c1_t9, c1_j10
        ISETP.GT.U P3, R14, R13
        IDP4A.US R20, R19, R13, R13
        AND   R7, R1, R2
        ATOM.S.ADD R18, [R6+32], R7
        IDP4A.US R19, R16, R17, R14
        BRA   c1_j10, c1_j10
c1_t9:
        AND R18, R19, R16
        SHR R21, R20, R21
        @!P0 IDP4A.UU R19, R12, R13, R20
c1_j10:
        BRA   c1_j8, c1_j8
c1_t7:
        IMIN.U R21, R15, R12
        IADD R18, R17, R20
        IDP4A R12, R14, R14, R13
        HMUL2 R16, R13, R16
        IDP4A R16, R18, R17, R15
        ST.S [R4+1600], R17
        IDP4A.SU R16, R12, R19, R15
c1_j8:
c1_j6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l3, c1_e4
c1_e4:
        FADD R20, R14, R18
        MOVI  R7, 2
        ISETP.LE P0, R1, R7
        @P1 ST.G2 [R3+0], R21
        ST.G2 [R3+4800], R15
        IDP4A.US R19, R12, R13, R18
        LD.S R17, [R4+0]
        ST.S  [R4+2400], R19
        BAR   1, 0
        LD.S  R18, [R4+2400]
        BAR   2, 0
        @!P2 ST.G2 [R3+2400], R20
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c1_l11:
        HMUL2 R17, R19, R15
        @!P2 BRA c1_t13, c1_j14
        @!P1 ST.S [R4+800], R18
        EXIT
        @P0 BRA c1_t15, c1_j16
        FMAX R16, R17, R19
        @P1 HFMA2 R21, R21, R12, R18
        @!P2 MOVI R15, 0xff800000
        MOVI  R7, 10
        ISETP.LT P1, R1, R7
        EXIT
        IDP4A R21, R15, R20, R15
        @!P0 IMAX R20, R19, R15
        IMAD R16, R16, R16, R14
        BRA   c1_j16, c1_j16
c1_t15:
        HFMA2 R19, R19, R18, R19
        @!P3 LD.G2 R21, [R3+0]
        @!P2 IDP4A R19, R21, R13, R17
c1_j16:
        BRA   c1_j14, c1_j14
c1_t13:
        @P0 SRA R18, R17, R21
        I2F.U R18, R16
        FMIN R21, R17, R20
        SEL R21, R20, R17, P3
        I2F.U R16, R18
c1_j14:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        HFMA2 R19, R13, R16, R15
        @!P2 BRA c1_t17, c1_j18
        IDP4A.UU R18, R14, R16, R13
        FADD R17, R19, R12
        IDP4A R18, R21, R20, R12
        ST.G2 [R3+7200], R15
        FFMA R20, R17, R17, R19
        IMAD R21, R13, R12, R20
        LD.S R20, [R4+0]
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c1_l19:
        IDP4A.US R17, R19, R13, R21
        SEL R16, R20, R20, P1
        @P0 SHR R18, R20, R21
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l19, c1_e20
c1_e20:
        BRA   c1_j18, c1_j18
c1_t17:
        @P2 BRA c1_t21, c1_j22
        XOR R15, R15, R14
        @P0 ATOM.S.EXCH R16, [R6+0], R18
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c1_l23:
        FMUL R19, R14, R14
        MOVI  R7, 31
        ISETP.GE P1, R1, R7
        FMIN R18, R15, R19
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l23, c1_e24
c1_e24:
        BRA   c1_j22, c1_j22
c1_t21:
        MOVI  R7, 14
        ISETP.EQ P3, R1, R7
        FMAX R16, R20, R17
c1_j22:
c1_j18:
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        MOVI  R7, 6
        ISETP.LT P0, R1, R7
        FSETP.EQ P1, R19, R19
        MOVI  R7, 5
        ISETP.NE P2, R1, R7
        MOVI  R7, 5
        ISETP.LT P3, R1, R7
        IMIN R24, R16, R18
        LD.G2 R20, [R3+0]
        @P1 BRA c2_t1, c2_j2
        IMAD R26, R18, R26, R17
        IMAD R20, R13, R15, R13
        ST.S [R4+512], R20
        LD.S R23, [R4+0]
        XOR R24, R15, R23
        ST.G2 [R3+0], R23
        @P3 MOVI R18, 0xe816ae10
        ISUB R20, R24, R23
        BRA   c2_j2, c2_j2
c2_t1:
        FMUL R17, R19, R14
        IMAX.U R25, R17, R17
        IMIN R27, R20, R21
c2_j2:
        IDP4A.US R26, R24, R16, R26
        SEL R24, R16, R26, P3
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c2_l3:
        LD.G2 R20, [R3+60]
        @P1 HFMA2 R27, R16, R25, R19
        LD.G2 R24, [R3+40]
        BRA   0x7ff0, 0x7ff0
        MOVI  R7, 1
        ISETP.GE P1, R1, R7
        ST.G2 [R3+60], R18
        SEL R23, R25, R13, P0
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        @!P1 HFMA2 R26, R27, R27, R12
        @P3 F2I R23, R26
        MOVI  R7, 3
        ISETP.LT P1, R1, R7
        ST.G2 [R3+20], R18
        @!P0 IDP4A.US R22, R21, R26, R12
        ST.S  [R4+1024], R15
        BAR   2, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R25, [R11+1024]
        BAR   3, 0
        ISETP.LT P1, R18, R14
        @P0 IDP4A R23, R21, R21, R17
        IDP4A R26, R25, R24, R12
        ISETP.LE P1, R18, R19
        LD.S R24, [R4+512]
        LD.G2 R21, [R3+40]
        @P0 BRA c2_t5, c2_j6
        IDP4A.US R26, R15, R20, R19
        MOVI  R7, 23
        ISETP.LT P1, R1, R7
        I2F.U R24, R22
        ST.S [R4+1024], R22
        ST.G2 [R3+40], R15
        FMIN R16, R13, R16
        ATOM.S.ADD R24, [R6+32], R16
        @!P0 FMUL R25, R25, R19
        BRA   c2_j6, c2_j6
c2_t5:
        IDP4A.SU R27, R26, R18, R22
        FFMA R25, R24, R23, R19
c2_j6:
        MOVI  R7, 18
        ISETP.NE P2, R1, R7
        ATOM.S.OR R27, [R6+96], R1
        MOVI R24, 0x7fc00000
        @P3 BRA c2_t7, c2_j8
        @P1 LD.G2 R21, [R3+40]
        LD.S R23, [R4+512]
        @P3 ST.G2 [R3+60], R18
        @P2 ST.G2 [R3+40], R26
        BRA   c2_j8, c2_j8
c2_t7:
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c2_l9:
        @!P2 SHL R25, R15, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l9, c2_e10
c2_e10:
c2_j8:
        FSETP.EQ P3, R16, R12
        ST.S  [R4+0], R22
        BAR   0, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+0]
        BAR   1, 128
        @!P2 BRA c2_t11, c2_j12
        LD.G2 R24, [R3+40]
        BRA   c2_j12, c2_j12
c2_t11:
        IDP4A.SU R26, R16, R26, R17
        IDP4A.US R24, R24, R19, R26
        HADD2 R23, R14, R16
        @P3 LD.G2 R23, [R3+20]
        EXIT
        @!P2 HMUL2 R25, R14, R21
        @!P2 BRA c2_t13, c2_j14
        @!P2 BRA c2_t15, c2_j16
        @!P0 FMUL R25, R13, R25
        IMAX R23, R25, R17
        MOVI R27, 0x3c003c00
        BRA   c2_j16, c2_j16
c2_t15:
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l17:
        FADD R24, R26, R12
        IMAX R23, R24, R26
        IDP4A.UU R14, R16, R17, R18
        @!P1 FMUL R21, R24, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l17, c2_e18
c2_e18:
c2_j16:
        BRA   c2_j14, c2_j14
c2_t13:
        F2I.U R19, R14
        IMUL R22, R12, R25
        IMIN.U R26, R26, R15
        SEL R27, R26, R13, P1
        ST.G2 [R3+60], R20
        FMUL R21, R21, R16
        ST.G2 [R3+0], R12
        HADD2 R21, R27, R25
c2_j14:
c2_j12:
        MOVI  R7, 2
        ISETP.GE P1, R1, R7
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
        MOVI  R7, 768
        IADD  R6, R5, R7
        MOVI  R7, 21
        ISETP.GE P0, R1, R7
        FSETP.LT P1, R17, R17
        MOVI  R7, 15
        ISETP.GT P2, R1, R7
        MOVI  R7, 29
        ISETP.GT P3, R1, R7
        @!P1 IMAX R26, R14, R22
        FSETP.EQ P0, R12, R12
        @P2 IMAX R22, R13, R16
        IDP4A.UU R27, R18, R23, R22
        @P2 BRA c3_t1, c3_j2
        LD.G2 R23, [R3+0]
        SHL R24, R18, R15
        IMAD R23, R20, R26, R24
        HFMA2 R26, R23, R23, R13
        BRA   c3_j2, c3_j2
c3_t1:
        @!P2 BRA c3_t3, c3_j4
        @!P0 BRA c3_t5, c3_j6
        FADD R15, R18, R13
        @!P2 FMIN R21, R27, R22
        BRA   c3_j6, c3_j6
c3_t5:
        HFMA2 R24, R17, R25, R13
        IMAD R27, R17, R18, R13
        @P1 MOVI R12, 0xffffffff
        MOVI  R7, 28
        ISETP.GE P2, R1, R7
        LD.G2 R23, [R3+4]
        MOVI R14, 0x00000001
        @P2 MOVI R15, 0x7fc00000
        @P1 I2F R15, R17
c3_j6:
        BRA   c3_j4, c3_j4
c3_t3:
        @P3 BRA c3_t7, c3_j8
        @!P2 IDP4A.UU R22, R18, R26, R20
        ST.S [R4+576], R17
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c3_l9:
        ST.G2 [R3+4], R20
        ST.G2 [R3+8], R22
        ST.G2 [R3+0], R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l9, c3_e10
c3_e10:
        BRA   c3_j8, c3_j8
c3_t7:
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c3_l11:
        SEL R26, R15, R24, P2
        SHR R22, R19, R26
        SHR R26, R18, R17
        HMUL2 R22, R24, R18
        MOVI  R7, 8
        ISETP.LE P3, R1, R7
        @!P1 MOVI R12, 0xffffffff
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l11, c3_e12
c3_e12:
c3_j8:
c3_j4:
c3_j2:
        ST.S  [R4+0], R19
        BAR   5, 0
        LD.S  R22, [R4+0]
        BAR   6, 0
        @!P3 BRA c3_t13, c3_j14
        LD.G2 R21, [R3+4]
        @!P1 ST.G2 [R3+4], R22
        @!P2 BRA c3_t15, c3_j16
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c3_l17:
        @!P2 BRA c3_t19, c3_j20
        MOVI  R7, 7
        ISETP.NE P2, R1, R7
        SEL R14, R19, R16, P0
        AND   R7, R1, R2
        ATOM.S.EXCH R25, [R6+64], R7
        @P3 IDP4A.US R24, R22, R21, R20
        BRA   c3_j20, c3_j20
c3_t19:
        @!P1 IDP4A.UU R27, R20, R13, R18
        MOVI  R7, 2
        ISETP.EQ P2, R1, R7
        FADD R26, R17, R25
        @P0 FFMA R24, R26, R18, R20
        @P0 ST.G2 [R3+0], R16
        MOVI  R7, 3
        ISETP.GT P3, R1, R7
c3_j20:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l17, c3_e18
c3_e18:
        BRA   c3_j16, c3_j16
c3_t15:
        IDP4A.UU R22, R26, R16, R19
        @P2 SEL R14, R13, R18, P1
        IDP4A.UU R24, R14, R13, R19
        @P0 BRA c3_t21, c3_j22
        FFMA R22, R17, R22, R24
        HADD2 R22, R12, R27
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l23:
        I2F R12, R12
        LD.G2 R24, [R3+12]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l23, c3_e24
c3_e24:
        BRA   c3_j22, c3_j22
c3_t21:
        IMAD R25, R13, R23, R26
        IMAD R25, R15, R12, R23
        SHR R18, R18, R13
        IMAD R23, R12, R25, R26
        IDP4A.US R24, R27, R18, R12
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c3_l25:
        ISETP.GE.U P1, R17, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l25, c3_e26
c3_e26:
c3_j22:
c3_j16:
        BRA   c3_j14, c3_j14
c3_t13:
        @P3 BRA c3_t27, c3_j28
        MOVI  R7, 8
        ISETP.LT P0, R1, R7
        @!P3 BRA c3_t29, c3_j30
        HADD2 R25, R12, R17
        BRA   c3_j30, c3_j30
c3_t29:
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c3_l31:
        IMAX.U R24, R26, R24
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l31, c3_e32
c3_e32:
c3_j30:
        BRA   c3_j28, c3_j28
c3_t27:
        FSETP.GE P2, R15, R19
        @!P0 BRA c3_t33, c3_j34
        MOVI  R7, 7
        ISETP.GT P1, R1, R7
        ST.G2 [R3+8], R22
        MOVI R14, 0xb99273bd
        XOR R27, R17, R22
        LD.S R22, [R4+0]
        FFMA R20, R17, R24, R18
        @P2 FMUL R27, R23, R13
        FMUL R23, R26, R26
        BRA   c3_j34, c3_j34
c3_t33:
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l35:
        ST.S [R4+192], R13
        MOVI  R7, 0
        ISETP.EQ P1, R1, R7
        ST.S [R4+384], R21
        @P2 LD.G2 R25, [R3+8]
        IDP4A.SU R24, R27, R24, R24
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l35, c3_e36
c3_e36:
c3_j34:
c3_j28:
c3_j14:
        ST.S  [R4+192], R24
        BAR   5, 0
        LD.S  R25, [R4+192]
        BAR   6, 0
        @P0 HADD2 R24, R22, R16
        IDP4A.US R25, R18, R21, R16
        HFMA2 R21, R27, R20, R21
        FFMA R22, R21, R14, R21
        FADD R20, R12, R17
        @!P2 ST.G2 [R3+0], R27
        SHR R22, R23, R19
        MOVI  R7, 19
        ISETP.GT P1, R1, R7
        HFMA2 R26, R25, R23, R22
        MUFU.SQRT R26, R16
        I2F.U R26, R26
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c3_l37:
        FMUL R24, R22, R27
        FMUL R21, R27, R26
        EXIT
        @!P3 LD.G2 R22, [R3+0]
        FSETP.GE P0, R16, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l37, c3_e38
c3_e38:
        FSETP.LT P0, R13, R16
        MOV R24, R22
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l39:
        @P0 XOR R26, R16, R20
        F2I R24, R22
        IDP4A R27, R18, R25, R13
        ST.G2 [R3+0], R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l39, c3_e40
c3_e40:
        MOVI  R7, 6
        ISETP.GE P1, R1, R7
        FSETP.NE P1, R18, R18
        LD.S R21, [R4+576]
        @!P2 ST.G2 [R3+4], R25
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
