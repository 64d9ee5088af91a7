; random kernels, full-inference, seed 1032
c0_entry:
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        FSETP.NE P0, R13, R14
        FSETP.EQ P1, R15, R12
        MOVI  R7, 6
        ISETP.NE P2, R1, R7
        MOVI  R7, 27
        ISETP.NE P3, R1, R7
        LD.G2 R15, [R3+40]
        @!P1 BRA c0_t1, c0_j2
        ST.G2 [R3+20], R19
        ISETP.NE.U P3, R17, R13
        ST.G2 [R3+20], R15
        FADD R18, R12, R15
        BRA   c0_j2, c0_j2
c0_t1:
        @P3 BRA c0_t3, c0_j4
        @!P1 ST.S [R4+1024], R13
        OR R15, R15, R12
        ST.G2 [R3+20], R18
        @P0 ST.S [R4+512], R12
        BRA   c0_j4, c0_j4
c0_t3:
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l5:
        MOVI  R7, 10
        ISETP.GT P1, R1, R7
        @!P3 BRA c0_t7, c0_j8
        FMAX R16, R16, R13
        LD.S R18, [R4+512]
        @P0 IMUL R15, R14, R16
        MOVI  R7, 12
        ISETP.LT P2, R1, R7
        ST.G2 [R3+60], R13
        IMAD R17, R15, R15, R15
        BRA   c0_j8, c0_j8
c0_t7:
        FMUL R17, R18, R19
        ISETP.LE P3, R19, R17
        ISETP.LT P1, R17, R12
        IDP4A.US R15, R18, R18, R16
c0_j8:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l5, c0_e6
c0_e6:
c0_j4:
c0_j2:
        MOVI R19, 0xc1e73198
        ISETP.GT.U P3, R14, R16
        @!P0 IDP4A.UU R15, R14, R12, R18
        ST.S  [R4+0], R13
        BAR   4, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R13, [R11+0]
        BAR   5, 128
        @P1 ISUB R14, R19, R19
        ST.S [R4+1536], R12
        ATOM.S.OR R15, [R6+96], R1
        ISETP.NE.U P2, R18, R13
        ST.G2 [R3+0], R19
        @P2 MOV R18, R15
        IDP4A.SU R18, R13, R18, R17
        MOVI R12, 0x00000001
        SHR R17, R15, R19
        @P3 BRA c0_t9, c0_j10
        IMAX.U R16, R12, R19
        BRA   c0_j10, c0_j10
c0_t9:
        FADD R18, R14, R16
        @!P2 BRA c0_t11, c0_j12
        SEL R14, R12, R12, P3
        AND   R7, R1, R2
        ATOM.S.ADD R14, [R6+32], R7
        SRA R19, R17, R15
        IMIN.U R13, R16, R13
        BRA   c0_j12, c0_j12
c0_t11:
        IMAX.U R12, R19, R17
        IDP4A.SU R13, R16, R16, R19
        ST.G2 [R3+0], R17
c0_j12:
c0_j10:
        MOVI  R7, 0
        ISETP.LE P1, R1, R7
        @!P3 FADD R16, R16, R19
        @!P3 BRA c0_t13, c0_j14
        @!P3 SHL R14, R17, R12
        @!P0 BRA c0_t15, c0_j16
        HADD2 R16, R14, R12
        BRA   c0_j16, c0_j16
c0_t15:
        MOVI  R7, 19
        ISETP.NE P1, R1, R7
        @!P1 LD.S R19, [R4+512]
        LD.S R13, [R4+1536]
c0_j16:
        BRA   c0_j14, c0_j14
c0_t13:
        @!P1 BRA c0_t17, c0_j18
        SHL R16, R15, R19
        MOVI  R7, 6
        ISETP.LT P2, R1, R7
        @!P0 SEL R16, R15, R14, P0
        I2F R19, R16
        ISETP.EQ.U P0, R16, R15
        HFMA2 R19, R19, R15, R12
        BRA   c0_j18, c0_j18
c0_t17:
        HADD2 R17, R13, R14
c0_j18:
c0_j14:
        ST.S  [R4+1536], R19
        BAR   3, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R14, [R11+1536]
        BAR   4, 128
        F2I.U R14, R13
        @P3 BRA c0_t19, c0_j20
        @!P0 AND R18, R15, R13
        SRA R14, R15, R18
        @P3 ST.S [R4+0], R12
        LD.G2 R14, [R3+0]
        @P3 FFMA R17, R19, R19, R16
        EXIT
        BRA   c0_j20, c0_j20
c0_t19:
        @P3 OR R15, R15, R18
        ST.G2 [R3+60], R19
        @P3 FMUL R12, R17, R16
        FFMA R16, R12, R19, R14
c0_j20:
        @!P3 MOVI R18, 0x80000001
        ATOM.S.EXCH R15, [R6+64], R1
        SHR R16, R17, R19
        FADD R15, R15, R12
        IMAD R17, R19, R17, R14
        @!P0 LD.S R18, [R4+1536]
        MOVI  R7, 2
        ISETP.NE P1, R1, R7
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l21:
        @!P0 BRA c0_t23, c0_j24
        F2I.U R14, R19
        @!P2 FFMA R12, R16, R15, R17
        EXIT
        BRA   c0_j24, c0_j24
c0_t23:
        @!P1 EXIT
        LD.S R13, [R4+1024]
c0_j24:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l21, c0_e22
c0_e22:
        ISETP.NE.U P2, R12, R19
        IADD R18, R15, R16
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
        MOVI  R7, 24
        ISETP.GT P0, R1, R7
        FSETP.NE P1, R20, R18
        MOVI  R7, 27
        ISETP.GE P2, R1, R7
        MOVI  R7, 12
        ISETP.LT P3, R1, R7
        AND R12, R18, R28
        MOVI  R7, 15
        ISETP.LT P3, R1, R7
        ST.S [R4+0], R29
        I2F R13, R20
        IDP4A.UU R22, R29, R27, R14
        MOVI R15, 0xffffffff
        @!P0 BRA c1_t1, c1_j2
        IMIN.U R16, R20, R13
        HMUL2 R13, R17, R13
        MOVI R15, 0x7fffffff
        IMAX R24, R30, R25
        ST.G2 [R3+8], R30
        @P2 MOVI R27, 0x7f800000
        AND   R7, R1, R2
        @P1 ATOM.S.XOR R31, [R6+32], R7
        I2F.U R27, R12
        BRA   c1_j2, c1_j2
c1_t1:
        IMAD R24, R20, R14, R25
        XOR R31, R23, R14
        XOR R30, R20, R21
        @P1 BRA c1_t3, c1_j4
        MOVI  R7, 12
        ISETP.LT P2, R1, R7
        ISETP.GT P2, R29, R15
        ISUB R17, R14, R16
        LD.S R17, [R4+320]
        FFMA R17, R23, R18, R24
        IDP4A R24, R20, R12, R24
        BRA   c1_j4, c1_j4
c1_t3:
        @P0 IDP4A.UU R22, R20, R27, R13
        FMUL R30, R26, R24
        SHR R24, R17, R17
        LD.G2 R24, [R3+8]
        MOVI  R7, 2
        ISETP.GE P2, R1, R7
c1_j4:
c1_j2:
        ST.S  [R4+960], R20
        BAR   4, 0
        LD.S  R26, [R4+960]
        BAR   5, 0
        @P1 ST.S [R4+960], R16
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c1_l5:
        IMIN.U R20, R29, R20
        @!P2 ST.G2 [R3+4], R22
        @!P3 BRA c1_t7, c1_j8
        ISETP.LT P2, R20, R24
        MOVI  R7, 14
        ISETP.GE P1, R1, R7
        ISETP.EQ.U P0, R22, R31
        BRA   c1_j8, c1_j8
c1_t7:
        ST.G2 [R3+0], R22
        MOVI  R7, 7
        ISETP.NE P0, R1, R7
        ST.S [R4+960], R27
        MOVI  R7, 16
        ISETP.EQ P2, R1, R7
        IDP4A.UU R22, R15, R21, R14
        IDP4A R25, R19, R12, R28
c1_j8:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l5, c1_e6
c1_e6:
        HFMA2 R14, R17, R18, R16
        @!P2 IDP4A.UU R23, R27, R14, R31
        ST.S  [R4+640], R17
        BAR   4, 0
        LD.S  R30, [R4+640]
        BAR   5, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t9, c1_j10
        HADD2 R14, R20, R27
        BRA   c1_j10, c1_j10
c1_t9:
        FADD R19, R28, R27
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t11, c1_j12
        FMUL R14, R14, R28
        BRA   c1_j12, c1_j12
c1_t11:
        @!P3 IADD R12, R19, R29
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t13, c1_j14
        MOVI R24, 0x7fffffff
        BRA   c1_j14, c1_j14
c1_t13:
        IMIN R14, R22, R30
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t15, c1_j16
        AND R21, R20, R24
        BRA   c1_j16, c1_j16
c1_t15:
        SRA R27, R15, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t17, c1_j18
        @!P1 FMIN R30, R12, R25
        BRA   c1_j18, c1_j18
c1_t17:
        HMUL2 R19, R31, R28
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t19, c1_j20
        FMIN R17, R16, R30
        BRA   c1_j20, c1_j20
c1_t19:
        SRA R26, R25, R16
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t21, c1_j22
        @P2 SHL R24, R14, R26
        BRA   c1_j22, c1_j22
c1_t21:
        SHL R19, R25, R26
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t23, c1_j24
        F2I R17, R31
        BRA   c1_j24, c1_j24
c1_t23:
        @P0 HFMA2 R24, R30, R24, R26
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t25, c1_j26
        @P3 IDP4A.US R27, R14, R26, R31
        BRA   c1_j26, c1_j26
c1_t25:
        @!P1 IDP4A.SU R30, R17, R31, R28
        ST.G1 [R10+0], R2
        SHR R27, R26, R27
c1_j26:
        ISUB R24, R15, R19
c1_j24:
        @P3 IDP4A.UU R18, R14, R29, R15
c1_j22:
        @P0 IDP4A R22, R12, R18, R26
c1_j20:
        FMAX R29, R20, R27
c1_j18:
        HADD2 R30, R29, R13
c1_j16:
        HFMA2 R24, R29, R24, R26
c1_j14:
        IMAX.U R18, R12, R12
c1_j12:
        IDP4A.US R21, R28, R12, R20
c1_j10:
        LD.S R27, [R4+960]
        @!P2 LD.G2 R22, [R3+12]
        @P0 BRA c1_t27, c1_j28
        ISETP.EQ.U P3, R25, R27
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c1_l29:
        MOVI  R7, 3
        AND   R9, R26, R7
        IADD  R9, R9, R2
c1_l31:
        FMIN R18, R28, R17
        @!P1 EXIT
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c1_l31, c1_e32
c1_e32:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l29, c1_e30
c1_e30:
        BRA   c1_j28, c1_j28
c1_t27:
        @P2 ATOM.S.EXCH R16, [R6+0], R1
        SRA R28, R27, R31
        IDP4A.SU R21, R25, R29, R30
        ISETP.GE.U P1, R19, R14
        FSETP.NE P3, R14, R29
        HFMA2 R21, R13, R30, R23
        EXIT
c1_j28:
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
        ST.G1 [R11+5120], R28
        ST.G1 [R11+5440], R29
        ST.G1 [R11+5760], R30
        ST.G1 [R11+6080], R31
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        MOVI  R7, 26
        ISETP.NE P0, R1, R7
        FSETP.LE P1, R15, R25
        FSETP.LT P2, R13, R21
        MOVI  R7, 2
        ISETP.GT P3, R1, R7
        FSETP.EQ P0, R12, R20
        @P2 FMUL R22, R14, R19
        LD.G2 R25, [R3+2304]
        ATOM.S.ADD R23, [R6+0], R15
        IMIN R19, R19, R25
        @!P0 HADD2 R12, R13, R14
        @P0 BRA c2_t1, c2_j2
        ST.G2 [R3+2304], R24
        OR R15, R15, R12
        BRA   c2_j2, c2_j2
c2_t1:
        ST.G2 [R3+1536], R12
        FMUL R13, R22, R19
        @!P0 BRA c2_t3, c2_j4
        LD.G2 R17, [R3+768]
        BRA   c2_j4, c2_j4
c2_t3:
        @P0 BRA c2_t5, c2_j6
        ISETP.LT.U P2, R18, R21
        BRA   c2_j6, c2_j6
c2_t5:
        IDP4A R17, R20, R17, R23
        @P2 IDP4A.SU R15, R18, R23, R25
c2_j6:
c2_j4:
c2_j2:
        I2F R19, R16
        MOVI  R7, 15
        ISETP.GE P0, R1, R7
        ST.S  [R4+384], R22
        BAR   6, 96
        LD.S  R14, [R4+384]
        BAR   7, 96
        MOVI R19, 0x00000001
        OR R23, R24, R20
        MOVI R13, 0x240957d6
        F2I R22, R12
        HADD2 R21, R19, R18
        ISETP.GE P1, R15, R16
        SRA R23, R23, R21
        HMUL2 R18, R25, R18
        ATOM.S.MIN R24, [R6+64], R25
        @!P2 BRA c2_t7, c2_j8
        BRA   0x7ff0, 0x7ff0
        BRA   c2_j8, c2_j8
c2_t7:
        @!P1 BRA c2_t9, c2_j10
        IDP4A.SU R14, R22, R16, R16
        HADD2 R25, R19, R20
        @!P2 IDP4A.SU R15, R22, R13, R17
        LD.G2 R17, [R3+2304]
        BRA   c2_j10, c2_j10
c2_t9:
        XOR R21, R14, R23
        FMUL R25, R21, R17
        MOVI R18, 0x00000001
        FSETP.LT P1, R18, R15
        FFMA R20, R21, R13, R12
        MUFU.COS R24, R18
c2_j10:
c2_j8:
        ST.S  [R4+0], R13
        BAR   0, 0
        LD.S  R22, [R4+0]
        BAR   1, 0
        F2I.U R13, R23
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c2_l11:
        IADD R22, R25, R17
        MOVI  R7, 3
        AND   R9, R13, R7
        IADD  R9, R9, R2
c2_l13:
        @!P1 FFMA R15, R18, R16, R14
        MOVI  R7, 26
        ISETP.EQ P0, R1, R7
        FSETP.NE P0, R22, R14
        ST.G2 [R3+2304], R14
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l13, c2_e14
c2_e14:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l11, c2_e12
c2_e12:
        @!P0 SEL R16, R21, R16, P1
        MOVI  R7, 27
        ISETP.LE P2, R1, R7
        @!P0 HFMA2 R13, R13, R17, R16
        ISETP.LT.U P3, R12, R20
        ST.S  [R4+1152], R23
        BAR   1, 96
        LD.S  R20, [R4+1152]
        BAR   2, 96
        MOVI  R7, 18
        ISETP.GE P2, R1, R7
        @P3 BRA c2_t15, c2_j16
        ATOM.S.ADD R15, [R6+96], R1
        FMIN R15, R22, R16
        BRA   c2_j16, c2_j16
c2_t15:
        IMUL R24, R19, R20
        MOVI  R7, 31
        ISETP.GT P3, R1, R7
        @P2 HFMA2 R25, R12, R24, R13
        @P3 LD.G2 R18, [R3+0]
        FADD R23, R19, R15
c2_j16:
        @P1 BRA c2_t17, c2_j18
        MOVI  R7, 9
        ISETP.LE P1, R1, R7
        IDP4A R18, R18, R16, R15
        BRA   c2_j18, c2_j18
c2_t17:
        @P3 BRA c2_t19, c2_j20
        FSETP.LT P3, R15, R13
        @P2 IDP4A.US R15, R18, R21, R15
        FFMA R21, R16, R25, R15
        ST.G2 [R3+0], R21
        BRA   c2_j20, c2_j20
c2_t19:
        FMIN R13, R14, R21
        @P1 ST.S [R4+384], R18
        ST.G2 [R3+768], R13
c2_j20:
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        MOVI  R7, 11
        ISETP.GE P0, R1, R7
        FSETP.EQ P1, R29, R28
        MOVI  R7, 15
        ISETP.GE P2, R1, R7
        MOVI  R7, 14
        ISETP.GT P3, R1, R7
        MOVI  R7, 16
        ISETP.NE P3, R1, R7
        FMIN R18, R21, R18
        MOV R26, R25
        FMIN R20, R23, R22
        FFMA R15, R14, R27, R14
        FADD R13, R29, R21
        SHL R17, R16, R19
        @P3 BRA c3_t1, c3_j2
        IMAD R29, R13, R17, R16
        LD.S R25, [R4+0]
        AND   R7, R1, R2
        ATOM.S.AND R19, [R6+32], R7
        @!P1 IDP4A.UU R20, R26, R14, R20
        BRA   c3_j2, c3_j2
c3_t1:
        MOVI  R7, 14
        ISETP.GT P2, R1, R7
        @P0 FMUL R25, R24, R27
        FMIN R24, R18, R18
        @P2 HFMA2 R29, R27, R27, R13
c3_j2:
        ST.S  [R4+384], R29
        BAR   2, 32
        LD.S  R28, [R4+384]
        BAR   3, 32
        FFMA R26, R28, R26, R21
        IMIN R22, R23, R19
        MOVI  R7, 3
        AND   R8, R27, R7
        IADD  R8, R8, R2
c3_l3:
        MOVI  R7, 3
        AND   R9, R24, R7
        IADD  R9, R9, R2
c3_l5:
        IMIN.U R14, R29, R18
        MOVI R25, 0x7c00fc00
        ISETP.LE.U P0, R18, R27
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c3_l5, c3_e6
c3_e6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l3, c3_e4
c3_e4:
        ST.S  [R4+384], R21
        BAR   4, 32
        LD.S  R26, [R4+384]
        BAR   5, 32
        MOVI R25, 0x7fc00000
        AND R13, R16, R28
        MOVI  R7, 30
        ISETP.NE P1, R1, R7
        FMIN R28, R24, R26
        ISETP.LE P1, R19, R16
        @P0 BRA c3_t7, c3_j8
        IDP4A.UU R27, R13, R20, R29
        IMAD R14, R21, R28, R16
        MOVI  R7, 17
        ISETP.LE P2, R1, R7
        MOVI  R7, 26
        ISETP.LT P2, R1, R7
        MOVI  R7, 26
        ISETP.GT P2, R1, R7
        BRA   c3_j8, c3_j8
c3_t7:
        HFMA2 R26, R14, R21, R22
        IDP4A R24, R13, R14, R18
c3_j8:
        FADD R22, R15, R24
        F2I.U R18, R29
        ST.S  [R4+384], R20
        BAR   6, 32
        LD.S  R26, [R4+384]
        BAR   7, 32
        @P0 BRA c3_t9, c3_j10
        IMUL R24, R20, R21
        FMIN R23, R23, R27
        MOVI R16, 0xffffffff
        IMAD R16, R28, R28, R21
        @P1 ISUB R25, R25, R17
        ST.G2 [R3+768], R23
        LD.G2 R27, [R3+0]
        IDP4A.US R24, R22, R15, R23
        BRA   c3_j10, c3_j10
c3_t9:
        FADD R26, R13, R17
        HADD2 R20, R26, R15
        FADD R21, R15, R12
c3_j10:
        IMIN R14, R23, R23
        @P3 HMUL2 R16, R29, R16
        MOVI R16, 0x00000001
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
c4_entry:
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        MOVI  R7, 14
        ISETP.NE P0, R1, R7
        FSETP.LT P1, R20, R18
        MOVI  R7, 26
        ISETP.GE P2, R1, R7
        MOVI  R7, 2
        ISETP.LT P3, R1, R7
        MOVI  R7, 17
        ISETP.LE P0, R1, R7
        HADD2 R22, R32, R19
        @!P1 BRA c4_t1, c4_j2
        ST.G2 [R3+40], R14
        @!P0 BRA c4_t3, c4_j4
        @P0 ISUB R35, R35, R34
        @!P0 FADD R20, R23, R13
        MOVI  R7, 2
        ISETP.LT P0, R1, R7
        MOVI  R7, 3
        AND   R8, R24, R7
        IADD  R8, R8, R2
c4_l5:
        MOVI  R7, 10
        ISETP.EQ P3, R1, R7
        @!P3 HMUL2 R29, R35, R30
        LD.G2 R29, [R3+60]
        MOVI  R7, 11
        ISETP.LT P2, R1, R7
        @!P1 SHR R33, R26, R35
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l5, c4_e6
c4_e6:
        BRA   c4_j4, c4_j4
c4_t3:
        @!P1 BRA c4_t7, c4_j8
        MOVI R28, 0x2ec046b5
        @P1 IDP4A.US R21, R30, R23, R24
        FSETP.EQ P2, R15, R27
        IDP4A.SU R17, R33, R18, R27
        IDP4A.US R14, R15, R22, R30
        ST.S [R4+640], R22
        AND R24, R33, R22
        BRA   c4_j8, c4_j8
c4_t7:
        MOVI  R7, 3
        AND   R8, R28, R7
        IADD  R8, R8, R2
c4_l9:
        ST.S [R4+640], R21
        @P0 FMAX R31, R19, R23
        HADD2 R26, R19, R28
        MUFU.COS R29, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l9, c4_e10
c4_e10:
c4_j8:
c4_j4:
        BRA   c4_j2, c4_j2
c4_t1:
        F2I R22, R26
        IMAD R27, R17, R34, R29
        ST.S [R4+0], R32
        IDP4A R22, R24, R20, R18
        @P3 HFMA2 R23, R14, R21, R35
        @!P0 BRA c4_t11, c4_j12
        @P2 MOVI R22, 0x7fc00000
        ATOM.S.AND R19, [R6+64], R15
        @!P3 IDP4A.UU R26, R17, R26, R25
        FSETP.LE P0, R20, R28
        IMAD R28, R34, R34, R15
        MOVI  R7, 28
        ISETP.LT P3, R1, R7
        @P2 SRA R16, R13, R14
        BRA   c4_j12, c4_j12
c4_t11:
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c4_l13:
        FMUL R27, R20, R29
        MOV R17, R32
        IMIN.U R18, R28, R19
        ISETP.LT P3, R32, R22
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l13, c4_e14
c4_e14:
c4_j12:
c4_j2:
        ST.S  [R4+640], R21
        BAR   5, 0
        LD.S  R32, [R4+640]
        BAR   6, 0
        @!P1 HFMA2 R20, R27, R17, R17
        @!P0 BRA c4_t15, c4_j16
        F2I R29, R20
        BRA   c4_j16, c4_j16
c4_t15:
        HADD2 R32, R26, R20
        LD.S R20, [R4+320]
c4_j16:
        ISETP.LT P0, R17, R14
        FSETP.LT P3, R32, R17
        MUFU.EX2 R24, R15
        IMAD R32, R35, R25, R30
        @!P2 IADD R28, R17, R20
        ST.G2 [R3+60], R19
        ST.S [R4+960], R18
        MOVI R16, 0x00000001
        @P1 BRA c4_t17, c4_j18
        SEL R19, R21, R22, P0
        @P1 BRA c4_t19, c4_j20
        IDP4A.US R22, R15, R16, R23
        BRA   c4_j20, c4_j20
c4_t19:
        FMUL R30, R17, R19
        FADD R33, R25, R22
        IADD R29, R17, R29
c4_j20:
        BRA   c4_j18, c4_j18
c4_t17:
        @!P3 SEL R19, R14, R20, P3
        F2I R19, R26
        IMAX R29, R16, R24
        @P1 BRA c4_t21, c4_j22
        XOR R33, R18, R31
        @P2 FMAX R13, R35, R15
        BRA   c4_j22, c4_j22
c4_t21:
        @!P3 LD.G2 R33, [R3+60]
        ISETP.LT P1, R26, R21
        ISETP.LE.U P2, R28, R20
        FMAX R29, R23, R12
c4_j22:
c4_j18:
        ST.S  [R4+0], R18
        BAR   5, 0
        LD.S  R26, [R4+0]
        BAR   6, 0
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c4_l23:
        HADD2 R19, R26, R15
        @P3 BRA c4_t25, c4_j26
        MOVI  R7, 10
        ISETP.GT P0, R1, R7
        @P2 BRA c4_t27, c4_j28
        @P0 IMIN.U R23, R35, R20
        FADD R25, R32, R16
        EXIT
        SEL R17, R17, R29, P3
        @P2 MOVI R24, 0x7f800000
        BRA   c4_j28, c4_j28
c4_t27:
        @!P3 IADD R30, R12, R32
        @!P1 FADD R19, R20, R34
        @!P2 EXIT
        @P0 FMUL R17, R29, R23
        FMIN R19, R33, R15
c4_j28:
        BRA   c4_j26, c4_j26
c4_t25:
        MOVI  R7, 3
        AND   R9, R12, R7
        IADD  R9, R9, R2
c4_l29:
        ST.G2 [R3+0], R18
        FADD R15, R34, R18
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c4_l29, c4_e30
c4_e30:
c4_j26:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l23, c4_e24
c4_e24:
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
        ST.G1 [R11+5120], R28
        ST.G1 [R11+5440], R29
        ST.G1 [R11+5760], R30
        ST.G1 [R11+6080], R31
        ST.G1 [R11+6400], R32
        ST.G1 [R11+6720], R33
        ST.G1 [R11+7040], R34
        ST.G1 [R11+7360], R35
        EXIT
