; random kernels, full-inference, seed 1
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        MOVI  R7, 8
        ISETP.GE P0, R1, R7
        FSETP.NE P1, R27, R20
        FSETP.EQ P2, R17, R20
        MOVI  R7, 25
        ISETP.LT P3, R1, R7
        HFMA2 R12, R26, R16, R25
        MOVI  R7, 16
        ISETP.GT P3, R1, R7
        MOVI  R7, 0
        ISETP.NE P1, R1, R7
        MOVI R23, 0x00000000
        FADD R26, R28, R16
        I2F R31, R24
        IDP4A.US R24, R28, R26, R20
        @P0 BRA c0_t1, c0_j2
        MOVI  R7, 1
        ISETP.GE P0, R1, R7
        ST.G2 [R3+0], R30
        @P0 ST.S [R4+0], R31
        BRA   c0_j2, c0_j2
c0_t1:
        ATOM.S.MIN R21, [R6+64], R1
        @P3 HADD2 R29, R23, R27
        FADD R32, R20, R13
        ST.G2 [R3+0], R26
c0_j2:
        IMAX R27, R27, R13
        ST.S [R4+1152], R34
        LD.G2 R19, [R3+20]
        MOVI  R7, 14
        ISETP.GE P2, R1, R7
        MOVI  R7, 2
        ISETP.GE P0, R1, R7
        ISUB R32, R21, R28
        ISETP.NE P3, R16, R26
        HMUL2 R33, R32, R24
        FSETP.LT P0, R20, R34
        ST.S  [R4+384], R31
        BAR   1, 96
        LD.S  R18, [R4+384]
        BAR   2, 96
        IMAD R25, R12, R26, R33
        HFMA2 R16, R30, R16, R31
        SHR R24, R35, R33
        ISETP.LE P1, R21, R26
        IDP4A R33, R26, R25, R19
        @P0 BRA c0_t3, c0_j4
        ST.S [R4+768], R27
        HADD2 R23, R34, R13
        MOVI  R7, 11
        ISETP.EQ P1, R1, R7
        ATOM.S.CAS R27, [R6+0], R34, R22
        IDP4A R21, R15, R28, R32
        FMAX R18, R27, R17
        BRA   c0_j4, c0_j4
c0_t3:
        HMUL2 R25, R24, R30
        LD.G2 R30, [R3+0]
        ST.G2 [R3+40], R12
        @P3 IDP4A.UU R31, R27, R13, R31
        LD.G2 R34, [R3+20]
        IDP4A.UU R18, R23, R25, R33
c0_j4:
        HMUL2 R26, R14, R21
        MOVI  R7, 24
        ISETP.LE P1, R1, R7
        ISETP.LT P3, R22, R35
        @P3 MOVI R14, 0xff800000
        IDP4A.US R23, R34, R18, R23
        MOVI  R7, 1
        ISETP.EQ P1, R1, R7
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
        ST.G1 [R11+8448], R34
        ST.G1 [R11+8832], R35
        EXIT
c1_entry:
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        MOVI  R7, 25
        ISETP.GT P0, R1, R7
        FSETP.EQ P1, R23, R22
        FSETP.LT P2, R16, R14
        MOVI  R7, 8
        ISETP.GE P3, R1, R7
        @!P3 FMAX R15, R15, R18
        FSETP.LT P3, R25, R16
        @P0 FFMA R13, R13, R21, R14
        LD.S R12, [R4+512]
        @!P1 AND R23, R19, R21
        LD.S R17, [R4+512]
        @P2 SHR R20, R25, R18
        @!P3 LD.G2 R13, [R3+7680]
        FSETP.NE P3, R14, R13
        IDP4A R17, R16, R24, R22
        HFMA2 R14, R22, R17, R17
        @!P3 IDP4A.UU R17, R14, R12, R13
        @P0 BRA c1_t1, c1_j2
        IMAD R17, R15, R21, R17
        MOVI  R7, 3
        AND   R8, R25, R7
        IADD  R8, R8, R2
c1_l3:
        IMAX.U R15, R13, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l3, c1_e4
c1_e4:
        BRA   c1_j2, c1_j2
c1_t1:
        @!P1 BRA c1_t5, c1_j6
        @!P3 IDP4A R18, R21, R14, R22
        IMIN.U R25, R22, R20
        BRA   c1_j6, c1_j6
c1_t5:
        @P3 BRA c1_t7, c1_j8
        HMUL2 R23, R25, R22
        IMIN.U R19, R24, R17
        ISETP.EQ.U P2, R17, R24
        BRA   c1_j8, c1_j8
c1_t7:
        ST.S [R4+0], R23
        LD.G2 R22, [R3+2562]
        SEL R16, R16, R16, P2
        ISETP.NE P3, R21, R12
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c1_l9:
        MUFU.COS R16, R16
        @!P2 IDP4A.US R21, R16, R23, R20
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l9, c1_e10
c1_e10:
c1_j8:
c1_j6:
c1_j2:
        @!P1 SHR R17, R21, R23
        HMUL2 R17, R17, R18
        @P1 FMUL R18, R20, R21
        ST.G2 [R3+7680], R20
        @!P0 IDP4A.UU R21, R16, R13, R24
        IMAD R12, R17, R12, R14
        ATOM.S.CAS R23, [R6+96], R1, R10
        IMIN R23, R17, R20
        F2I.U R18, R24
        FMUL R13, R15, R23
        I2F.U R17, R24
        FMUL R23, R16, R22
        @!P2 SEL R16, R20, R23, P3
        @!P2 FFMA R20, R16, R21, R15
        ISETP.NE.U P1, R24, R16
        ST.S  [R4+512], R12
        BAR   5, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R12, [R11+512]
        BAR   6, 128
        FMUL R22, R17, R18
        FSETP.GE P1, R25, R25
        IMAD R20, R12, R23, R12
        MOVI  R7, 14
        ISETP.NE P1, R1, R7
        @!P1 BRA c1_t11, c1_j12
        @!P3 BRA c1_t13, c1_j14
        HFMA2 R13, R23, R18, R15
        AND   R7, R1, R2
        ATOM.S.AND R24, [R6+64], R7
        IMIN R13, R12, R25
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c1_l15:
        @P2 FMAX R19, R23, R24
        @!P0 BRA c1_t17, c1_j18
        HADD2 R20, R16, R22
        EXIT
        IDP4A.US R25, R14, R19, R24
        @P2 EXIT
        FMIN R23, R20, R20
        FFMA R16, R17, R15, R16
        FMAX R20, R17, R19
        @!P2 FMAX R19, R18, R12
        BRA   c1_j18, c1_j18
c1_t17:
        FSETP.LT P1, R25, R12
        EXIT
        EXIT
        @!P1 IDP4A.SU R19, R20, R24, R23
        FMIN R23, R12, R15
        FMAX R15, R17, R12
        EXIT
        IDP4A R20, R12, R24, R16
c1_j18:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l15, c1_e16
c1_e16:
        BRA   c1_j14, c1_j14
c1_t13:
        @!P1 IDP4A.US R15, R20, R19, R17
        IMAX.U R18, R13, R19
c1_j14:
        BRA   c1_j12, c1_j12
c1_t11:
        FMAX R17, R18, R23
        @!P0 ST.G2 [R3+2560], R12
c1_j12:
        LD.G2 R23, [R3+0]
        FMAX R16, R19, R16
        ST.S [R4+1536], R18
        @P3 IADD R20, R12, R13
        ST.G2 [R3+2560], R16
        FADD R18, R19, R22
        HFMA2 R14, R16, R14, R19
        SRA R18, R12, R15
        @!P1 I2F.U R20, R22
        AND R13, R22, R15
        @P3 MOVI R20, 0x7c00fc00
        MOVI  R7, 9
        ISETP.GT P2, R1, R7
        MOVI  R7, 16
        ISETP.EQ P1, R1, R7
        SEL R13, R16, R20, P0
        FSETP.NE P0, R15, R25
        I2F R23, R24
        IDP4A.UU R23, R23, R24, R25
        ISETP.LT.U P2, R13, R19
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
c2_entry:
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        FSETP.GE P0, R13, R32
        FSETP.LT P1, R19, R15
        MOVI  R7, 24
        ISETP.GT P2, R1, R7
        MOVI  R7, 13
        ISETP.GE P3, R1, R7
        @P2 BRA c2_t1, c2_j2
        IMAX.U R31, R16, R20
        @!P0 BRA c2_t3, c2_j4
        @!P1 SEL R29, R18, R15, P1
        IDP4A.UU R21, R17, R28, R32
        ATOM.S.MIN R15, [R6+0], R1
        MUFU.RCP R16, R27
        @P0 BRA c2_t5, c2_j6
        IMUL R22, R17, R16
        IDP4A.SU R25, R28, R21, R35
        FMAX R33, R28, R21
        MOVI  R7, 18
        ISETP.NE P0, R1, R7
        MOVI  R7, 3
        AND   R8, R31, R7
        IADD  R8, R8, R2
c2_l7:
        MOVI  R7, 22
        ISETP.GT P1, R1, R7
        FMIN R13, R13, R22
        FMAX R15, R25, R27
        MOVI  R7, 1
        ISETP.LE P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l7, c2_e8
c2_e8:
        BRA   c2_j6, c2_j6
c2_t5:
        IDP4A.US R26, R13, R30, R16
        LD.S R22, [R4+768]
c2_j6:
        BRA   c2_j4, c2_j4
c2_t3:
        ISUB R31, R23, R30
        @!P1 IDP4A.SU R18, R19, R29, R21
        FMAX R31, R23, R17
        HADD2 R22, R29, R23
        IMIN.U R14, R17, R28
c2_j4:
        BRA   c2_j2, c2_j2
c2_t1:
        @!P2 ST.S [R4+0], R27
        FMIN R14, R30, R26
        @P2 F2I.U R31, R33
        MOVI  R7, 3
        AND   R8, R27, R7
        IADD  R8, R8, R2
c2_l9:
        FMUL R24, R32, R29
        MOVI  R7, 3
        AND   R9, R26, R7
        IADD  R9, R9, R2
c2_l11:
        LD.G2 R28, [R3+0]
        ST.S [R4+0], R34
        FFMA R20, R34, R15, R22
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l11, c2_e12
c2_e12:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l9, c2_e10
c2_e10:
c2_j2:
        ST.S  [R4+0], R14
        BAR   1, 0
        LD.S  R27, [R4+0]
        BAR   2, 0
        FSETP.LT P0, R17, R23
        MOVI  R7, 3
        AND   R8, R32, R7
        IADD  R8, R8, R2
c2_l13:
        IDP4A.UU R14, R16, R18, R24
        FFMA R17, R28, R30, R35
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
        HMUL2 R18, R16, R28
        FSETP.LE P1, R23, R23
        @!P1 I2F.U R26, R33
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c2_l15:
        LD.G2 R16, [R3+8]
        SEL R26, R23, R31, P2
        ISETP.LE.U P2, R17, R33
        @P2 ST.G2 [R3+16], R27
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l15, c2_e16
c2_e16:
        @P1 BRA c2_t17, c2_j18
        @P1 BRA c2_t19, c2_j20
        SEL R14, R31, R32, P3
        LD.S R23, [R4+384]
        FSETP.GE P2, R15, R13
        IMAD R22, R24, R33, R27
        ST.G2 [R3+0], R22
        BRA   c2_j20, c2_j20
c2_t19:
        @!P1 MUFU.LG2 R28, R23
        ISUB R34, R35, R17
        FADD R14, R17, R30
        @!P0 BRA c2_t21, c2_j22
        IMIN R15, R20, R16
        BRA   c2_j22, c2_j22
c2_t21:
        ISUB R16, R18, R25
        FSETP.EQ P0, R29, R31
c2_j22:
c2_j20:
        BRA   c2_j18, c2_j18
c2_t17:
        @!P2 BRA c2_t23, c2_j24
        @P2 FMUL R34, R29, R31
        IMIN R19, R32, R21
        @!P0 MOVI R16, 0x7f800000
        @!P1 IDP4A.UU R34, R27, R27, R32
        @!P0 BRA c2_t25, c2_j26
        SHR R23, R29, R22
        EXIT
        BRA   c2_j26, c2_j26
c2_t25:
        @!P2 ST.G2 [R3+16], R32
        @P0 EXIT
c2_j26:
        BRA   c2_j24, c2_j24
c2_t23:
        @P2 SEL R22, R31, R29, P3
        SHL R16, R23, R20
        FMUL R22, R27, R18
        @!P1 BRA c2_t27, c2_j28
        MOVI  R7, 3
        AND   R8, R30, R7
        IADD  R8, R8, R2
c2_l29:
        @P2 ST.G2 [R3+24], R15
        IDP4A.US R31, R15, R19, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l29, c2_e30
c2_e30:
        BRA   c2_j28, c2_j28
c2_t27:
        MOVI  R7, 3
        AND   R8, R30, R7
        IADD  R8, R8, R2
c2_l31:
        LD.G2 R15, [R3+24]
        ST.G2 [R3+0], R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l31, c2_e32
c2_e32:
c2_j28:
c2_j24:
c2_j18:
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
        ST.G1 [R11+8448], R34
        ST.G1 [R11+8832], R35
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        FSETP.NE P0, R31, R13
        MOVI  R7, 1
        ISETP.NE P1, R1, R7
        MOVI  R7, 16
        ISETP.GE P2, R1, R7
        MOVI  R7, 2
        ISETP.LT P3, R1, R7
        IMAD R14, R15, R29, R19
        ISETP.NE.U P0, R24, R18
        LD.G2 R29, [R3+8]
        BRA   0x7ff0, 0x7ff0
        @P1 IMAD R22, R19, R17, R24
        @P0 BRA c3_t1, c3_j2
        ISUB R29, R17, R19
        ISETP.NE.U P2, R25, R31
        @!P1 HADD2 R18, R30, R15
        MOVI  R7, 2
        ISETP.GT P3, R1, R7
        @P0 ST.G2 [R3+24], R24
        BRA   c3_j2, c3_j2
c3_t1:
        IMAX.U R21, R16, R30
        MOVI  R7, 17
        ISETP.LE P1, R1, R7
        HFMA2 R20, R13, R26, R23
        SRA R15, R16, R19
c3_j2:
        ST.S  [R4+2400], R28
        BAR   6, 0
        LD.S  R23, [R4+2400]
        BAR   7, 0
        @!P2 BRA c3_t3, c3_j4
        @P3 AND R23, R19, R13
        F2I R17, R13
        MOVI  R7, 3
        AND   R8, R29, R7
        IADD  R8, R8, R2
c3_l5:
        ISETP.LT.U P0, R21, R30
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l5, c3_e6
c3_e6:
        BRA   c3_j4, c3_j4
c3_t3:
        @P3 BRA c3_t7, c3_j8
        MOVI  R7, 5
        ISETP.LT P3, R1, R7
        @!P3 ST.S [R4+800], R18
        SHL R23, R17, R24
        BRA   c3_j8, c3_j8
c3_t7:
        ST.S [R4+0], R31
        FADD R19, R29, R28
        ST.G2 [R3+16], R24
        SEL R22, R14, R22, P1
        @P3 F2I R21, R13
c3_j8:
c3_j4:
        ST.S  [R4+1600], R17
        BAR   5, 0
        LD.S  R27, [R4+1600]
        BAR   6, 0
        @P1 BRA c3_t9, c3_j10
        LD.G2 R23, [R3+8]
        ST.S [R4+800], R31
        BRA   c3_j10, c3_j10
c3_t9:
        @!P3 BRA c3_t11, c3_j12
        HMUL2 R24, R22, R28
        @!P1 IDP4A.UU R27, R31, R28, R20
        BRA   c3_j12, c3_j12
c3_t11:
        MOVI  R7, 25
        ISETP.LE P3, R1, R7
        ST.G2 [R3+8], R28
        FFMA R16, R27, R20, R16
        MOVI  R7, 7
        ISETP.GE P2, R1, R7
c3_j12:
c3_j10:
        ST.S  [R4+0], R22
        BAR   5, 0
        LD.S  R21, [R4+0]
        BAR   6, 0
        FSETP.GT P1, R24, R22
        @!P1 IDP4A R27, R16, R21, R29
        IDP4A.SU R15, R30, R30, R25
        @P1 ST.G2 [R3+8], R22
        @!P3 BRA c3_t13, c3_j14
        @!P3 IDP4A R28, R31, R20, R14
        ISETP.GT.U P1, R14, R17
        BRA   c3_j14, c3_j14
c3_t13:
        @!P2 ST.G2 [R3+24], R31
        FMIN R26, R12, R26
        @P0 EXIT
c3_j14:
        @!P1 IDP4A.UU R19, R18, R16, R31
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
        EXIT
