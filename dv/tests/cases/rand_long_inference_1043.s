; random kernels, full-inference, seed 1043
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        MOVI  R7, 13
        ISETP.GT P0, R1, R7
        MOVI  R7, 29
        ISETP.NE P1, R1, R7
        FSETP.NE P2, R15, R23
        MOVI  R7, 13
        ISETP.GT P3, R1, R7
        LD.S R27, [R4+0]
        MUFU.COS R18, R18
        FMUL R15, R14, R22
        IDP4A.US R17, R15, R18, R15
        MOVI  R7, 20
        ISETP.GT P1, R1, R7
        @P3 BRA c0_t1, c0_j2
        @P0 ST.S [R4+0], R20
        IDP4A R17, R20, R22, R15
        HFMA2 R14, R20, R22, R20
        BRA   c0_j2, c0_j2
c0_t1:
        @!P3 HFMA2 R24, R21, R23, R14
        FSETP.NE P0, R25, R17
        HFMA2 R26, R19, R18, R25
        ISETP.LT.U P2, R16, R13
c0_j2:
        @!P0 FMAX R15, R21, R16
        MOVI  R7, 26
        ISETP.NE P1, R1, R7
        @P1 I2F R26, R22
        FMUL R22, R12, R12
        SHL R21, R22, R14
        MOVI  R7, 6
        ISETP.LE P0, R1, R7
        ISETP.NE P1, R14, R23
        IDP4A R27, R21, R15, R21
        HMUL2 R23, R23, R15
        @!P1 IMAD R24, R20, R20, R26
        MOVI  R7, 3
        AND   R8, R25, R7
        IADD  R8, R8, R2
c0_l3:
        FMIN R23, R20, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l3, c0_e4
c0_e4:
        @P3 XOR R26, R25, R15
        @!P3 BRA c0_t5, c0_j6
        IMAX.U R23, R25, R19
        @!P0 I2F.U R12, R13
        BRA   c0_j6, c0_j6
c0_t5:
        @!P0 ST.G2 [R3+31680], R18
c0_j6:
        ATOM.G3.AND R19, [R5+32], R27
        FMAX R24, R20, R21
        ST.S  [R4+960], R22
        BAR   2, 0
        LD.S  R26, [R4+960]
        BAR   3, 0
        ATOM.G3.ADD R12, [R5+0], R2
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t7, c0_j8
        @!P3 FMAX R15, R26, R21
        BRA   c0_j8, c0_j8
c0_t7:
        @P3 HADD2 R24, R23, R21
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t9, c0_j10
        XOR R20, R21, R12
        BRA   c0_j10, c0_j10
c0_t9:
        @P2 HFMA2 R21, R22, R20, R23
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t11, c0_j12
        @P0 IDP4A R19, R20, R16, R26
        BRA   c0_j12, c0_j12
c0_t11:
        SHR R12, R16, R16
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t13, c0_j14
        HMUL2 R24, R22, R14
        BRA   c0_j14, c0_j14
c0_t13:
        MUFU.SIN R23, R25
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t15, c0_j16
        IDP4A.US R13, R18, R18, R22
        BRA   c0_j16, c0_j16
c0_t15:
        HFMA2 R22, R19, R17, R18
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t17, c0_j18
        MOV R21, R23
        BRA   c0_j18, c0_j18
c0_t17:
        SEL R19, R16, R25, P2
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t19, c0_j20
        @!P0 FFMA R27, R22, R24, R25
        BRA   c0_j20, c0_j20
c0_t19:
        ISUB R20, R27, R15
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t21, c0_j22
        IDP4A.UU R22, R25, R24, R19
        BRA   c0_j22, c0_j22
c0_t21:
        IDP4A R25, R15, R21, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t23, c0_j24
        AND R23, R22, R19
        BRA   c0_j24, c0_j24
c0_t23:
        HFMA2 R21, R19, R14, R21
        IDP4A.UU R18, R15, R23, R23
c0_j24:
        HMUL2 R22, R23, R24
c0_j22:
        @P2 IDP4A R19, R22, R12, R15
c0_j20:
        FMUL R19, R19, R20
c0_j18:
        @P0 SHR R14, R14, R22
c0_j16:
        IDP4A R20, R21, R22, R24
c0_j14:
        SHR R21, R16, R16
c0_j12:
        @!P3 FMUL R16, R17, R21
c0_j10:
        MUFU.SIN R25, R21
c0_j8:
        @!P2 BRA c0_t25, c0_j26
        @P2 IMIN R27, R19, R12
        @P0 IDP4A.US R16, R24, R27, R14
        IMAX R20, R15, R18
        BRA   c0_j26, c0_j26
c0_t25:
        IDP4A.SU R27, R21, R19, R14
        ST.S [R4+640], R19
        ATOM.G3.MIN.U R15, [R5+0], R1
        OR R17, R16, R19
        MOVI  R7, 3
        AND   R8, R24, R7
        IADD  R8, R8, R2
c0_l27:
        FFMA R25, R16, R15, R12
        FMAX R15, R23, R27
        @P2 EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l27, c0_e28
c0_e28:
c0_j26:
        IDP4A R27, R21, R12, R15
        @!P1 SEL R15, R18, R18, P0
        ISETP.LT P1, R15, R21
        ST.S [R4+960], R18
        XOR R20, R15, R16
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c0_l29:
        @P3 MOVI R12, 0x7f800000
        HFMA2 R17, R19, R15, R20
        F2I R17, R20
        IDP4A.US R12, R26, R17, R20
        LD.G2 R27, [R3+31680]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l29, c0_e30
c0_e30:
        LD.S R12, [R4+960]
        MOVI  R7, 23
        ISETP.LE P3, R1, R7
        IDP4A.US R12, R12, R25, R26
        ST.S [R4+320], R25
        ISETP.NE P3, R23, R22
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        MOVI  R7, 20
        ISETP.NE P0, R1, R7
        FSETP.LE P1, R27, R32
        MOVI  R7, 15
        ISETP.LT P2, R1, R7
        MOVI  R7, 23
        ISETP.GT P3, R1, R7
        @!P0 LD.G2 R27, [R3+60]
        FMUL R35, R35, R32
        IMAX.U R27, R18, R23
        ISETP.EQ.U P3, R19, R29
        ISETP.LE.U P0, R18, R21
        HADD2 R25, R27, R18
        FMUL R14, R21, R16
        IMAD R31, R15, R19, R16
        @!P1 BRA c1_t1, c1_j2
        HMUL2 R28, R19, R35
        FSETP.GE P0, R25, R24
        BRA   c1_j2, c1_j2
c1_t1:
        ISETP.GT.U P0, R23, R29
        IDP4A.UU R21, R18, R23, R15
        FSETP.GT P3, R19, R13
        IDP4A.SU R18, R33, R35, R23
c1_j2:
        XOR R22, R28, R13
        FFMA R27, R26, R18, R26
        ISETP.LT.U P2, R13, R24
        ST.S  [R4+384], R29
        BAR   1, 32
        LD.S  R27, [R4+384]
        BAR   2, 32
        SEL R29, R28, R35, P1
        IMAX R28, R21, R32
        FMUL R33, R15, R35
        @!P3 IDP4A R23, R35, R16, R23
        AND   R7, R1, R2
        ATOM.G3.AND R30, [R5+64], R7
        IADD R12, R29, R30
        SEL R34, R27, R23, P3
        @P3 BRA c1_t3, c1_j4
        ATOM.S.OR R30, [R6+96], R1
        @P0 SRA R13, R28, R28
        ST.S [R4+256], R23
        LD.G2 R12, [R3+0]
        BRA   c1_j4, c1_j4
c1_t3:
        @P1 MOV R16, R14
        LD.G2 R27, [R3+20]
c1_j4:
        @P1 FMIN R15, R24, R26
        MUFU.RCP R17, R25
        ATOM.G3.MIN.U R18, [R5+96], R12
        FADD R14, R17, R24
        ST.S  [R4+384], R31
        BAR   6, 0
        LD.S  R32, [R4+384]
        BAR   7, 0
        @P1 I2F.U R20, R18
        ATOM.S.EXCH R12, [R6+96], R30
        IMAD R33, R25, R12, R27
        ST.G2 [R3+0], R22
        LD.G2 R26, [R3+40]
        ST.S [R4+384], R29
        IDP4A.US R35, R16, R35, R35
        HADD2 R12, R31, R24
        MOVI  R7, 3
        AND   R8, R32, R7
        IADD  R8, R8, R2
c1_l5:
        ISETP.LE P0, R33, R28
        ISETP.EQ.U P1, R13, R33
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l5, c1_e6
c1_e6:
        IMAD R22, R17, R19, R32
        IDP4A.US R23, R33, R32, R15
        FFMA R14, R17, R29, R22
        ST.S  [R4+384], R31
        BAR   3, 32
        LD.S  R25, [R4+384]
        BAR   4, 32
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t7, c1_j8
        @!P2 IDP4A R31, R13, R28, R13
        BRA   c1_j8, c1_j8
c1_t7:
        SEL R26, R20, R29, P2
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t9, c1_j10
        @P0 FADD R19, R28, R31
        BRA   c1_j10, c1_j10
c1_t9:
        @P1 IMUL R14, R22, R30
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t11, c1_j12
        IDP4A R26, R30, R21, R12
        BRA   c1_j12, c1_j12
c1_t11:
        FADD R27, R19, R33
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t13, c1_j14
        IMAX R34, R17, R17
        BRA   c1_j14, c1_j14
c1_t13:
        FFMA R25, R13, R26, R27
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t15, c1_j16
        @!P3 MOVI R21, 0x7fc00000
        BRA   c1_j16, c1_j16
c1_t15:
        @P0 FMIN R13, R28, R26
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t17, c1_j18
        @!P3 HADD2 R21, R33, R20
        BRA   c1_j18, c1_j18
c1_t17:
        IMAD R22, R32, R33, R27
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t19, c1_j20
        SHL R33, R20, R28
        BRA   c1_j20, c1_j20
c1_t19:
        FMIN R29, R24, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t21, c1_j22
        IMAX R30, R27, R28
        BRA   c1_j22, c1_j22
c1_t21:
        IDP4A.US R16, R28, R18, R35
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t23, c1_j24
        @!P1 FMUL R20, R35, R27
        BRA   c1_j24, c1_j24
c1_t23:
        HMUL2 R26, R17, R34
        FMUL R31, R25, R34
c1_j24:
        HMUL2 R23, R21, R28
c1_j22:
        IDP4A R28, R34, R22, R15
c1_j20:
        FMUL R33, R13, R17
c1_j18:
        IDP4A R16, R28, R15, R34
c1_j16:
        ISUB R34, R18, R25
c1_j14:
        OR R30, R19, R16
c1_j12:
        @!P2 HMUL2 R26, R28, R12
c1_j10:
        AND R25, R25, R13
c1_j8:
        @P1 BRA c1_t25, c1_j26
        IDP4A.US R22, R17, R13, R16
        @!P2 MOVI R24, 0x80000001
        @P2 LD.S R27, [R4+256]
        LD.G2 R17, [R3+0]
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t27, c1_j28
        @!P3 SEL R31, R20, R19, P2
        BRA   c1_j28, c1_j28
c1_t27:
        HADD2 R27, R27, R19
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t29, c1_j30
        @P3 FMUL R17, R18, R27
        BRA   c1_j30, c1_j30
c1_t29:
        XOR R15, R15, R17
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t31, c1_j32
        HFMA2 R13, R28, R25, R15
        BRA   c1_j32, c1_j32
c1_t31:
        MOVI R30, 0x00000001
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t33, c1_j34
        IDP4A R27, R34, R23, R15
        BRA   c1_j34, c1_j34
c1_t33:
        FFMA R25, R30, R21, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t35, c1_j36
        MUFU.EX2 R27, R15
        BRA   c1_j36, c1_j36
c1_t35:
        @!P2 FMIN R26, R29, R33
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t37, c1_j38
        MOVI R34, 0x7fc00000
        BRA   c1_j38, c1_j38
c1_t37:
        FFMA R27, R27, R16, R35
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t39, c1_j40
        IMAX.U R21, R32, R12
        BRA   c1_j40, c1_j40
c1_t39:
        IDP4A R34, R31, R24, R23
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t41, c1_j42
        @!P2 SEL R31, R30, R29, P3
        BRA   c1_j42, c1_j42
c1_t41:
        IMAD R17, R25, R34, R19
        @P2 HFMA2 R19, R35, R35, R31
c1_j42:
        FADD R30, R16, R15
c1_j40:
        F2I R34, R33
c1_j38:
        FADD R23, R23, R32
c1_j36:
        SRA R30, R13, R23
c1_j34:
        MOVI R22, 0x7fc00000
c1_j32:
        FMUL R18, R27, R12
c1_j30:
        MUFU.RCP R12, R16
c1_j28:
        BRA   c1_j26, c1_j26
c1_t25:
        LD.G2 R24, [R3+20]
c1_j26:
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
        ST.G1 [R11+2560], R32
        ST.G1 [R11+2688], R33
        ST.G1 [R11+2816], R34
        ST.G1 [R11+2944], R35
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
        MOVI  R7, 8
        ISETP.NE P0, R1, R7
        MOVI  R7, 3
        ISETP.NE P1, R1, R7
        FSETP.NE P2, R16, R13
        MOVI  R7, 11
        ISETP.LT P3, R1, R7
        ISETP.LT.U P3, R20, R15
        IADD R20, R13, R13
        @!P0 ATOM.G3.CAS R19, [R5+64], R20, R1
        @P0 I2F.U R13, R20
        LD.G2 R14, [R3+264]
        MOVI  R7, 21
        ISETP.EQ P1, R1, R7
        IMIN R12, R18, R21
        IDP4A.SU R17, R14, R19, R19
        MOVI R21, 0xff800000
        MOVI  R7, 26
        ISETP.EQ P3, R1, R7
        SRA R14, R15, R18
        @!P1 HMUL2 R19, R15, R16
        @!P1 IMAX.U R17, R16, R15
        FMIN R18, R17, R13
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c2_l1:
        FSETP.NE P2, R12, R12
        ATOM.G3.XOR R13, [R5+96], R1
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        ST.S  [R4+512], R12
        BAR   1, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R15, [R11+512]
        BAR   2, 128
        IMAD R13, R21, R16, R13
        @!P3 SEL R12, R21, R12, P1
        SEL R18, R12, R12, P0
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c2_l3:
        MOVI  R7, 3
        AND   R9, R21, R7
        IADD  R9, R9, R2
c2_l5:
        MOVI  R7, 6
        ISETP.LT P1, R1, R7
        MUFU.SIN R13, R15
        MOVI  R7, 20
        ISETP.GT P2, R1, R7
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        FMAX R18, R17, R14
        @!P1 SHR R13, R16, R20
        ATOM.G3.ADD R21, [R5+32], R1
        ST.S  [R4+1536], R17
        BAR   7, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R17, [R11+1536]
        BAR   0, 128
        @P2 BRA c2_t7, c2_j8
        FMUL R16, R21, R16
        LD.G2 R21, [R3+132]
        BRA   c2_j8, c2_j8
c2_t7:
        FADD R14, R17, R21
        HMUL2 R14, R12, R14
        FADD R19, R13, R18
c2_j8:
        @!P2 MOVI R20, 0xff800000
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t9, c2_j10
        @!P2 FMIN R12, R18, R17
        BRA   c2_j10, c2_j10
c2_t9:
        FMAX R14, R18, R19
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t11, c2_j12
        FFMA R20, R20, R21, R14
        BRA   c2_j12, c2_j12
c2_t11:
        FMIN R17, R20, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t13, c2_j14
        IMAX.U R13, R21, R19
        BRA   c2_j14, c2_j14
c2_t13:
        MOVI R20, 0xffffffff
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t15, c2_j16
        IDP4A.US R19, R16, R14, R19
        BRA   c2_j16, c2_j16
c2_t15:
        SEL R14, R14, R19, P1
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t17, c2_j18
        IDP4A.UU R19, R17, R17, R17
        BRA   c2_j18, c2_j18
c2_t17:
        @P1 FMUL R13, R12, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t19, c2_j20
        IDP4A.SU R18, R14, R18, R16
        BRA   c2_j20, c2_j20
c2_t19:
        SEL R17, R20, R21, P0
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t21, c2_j22
        IMUL R17, R14, R13
        BRA   c2_j22, c2_j22
c2_t21:
        F2I R12, R15
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t23, c2_j24
        IDP4A.US R19, R20, R16, R16
        BRA   c2_j24, c2_j24
c2_t23:
        F2I R15, R16
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t25, c2_j26
        @!P1 MOVI R12, 0x7f800000
        BRA   c2_j26, c2_j26
c2_t25:
        IMAD R13, R12, R21, R14
        MOVI R20, 0x7fc00000
c2_j26:
        @P1 IDP4A.SU R12, R20, R14, R16
c2_j24:
        FFMA R19, R17, R17, R21
c2_j22:
        @!P1 FFMA R19, R20, R18, R15
c2_j20:
        IMAX R18, R21, R16
c2_j18:
        FMUL R16, R18, R18
c2_j16:
        HFMA2 R18, R15, R15, R14
c2_j14:
        IDP4A.SU R21, R18, R14, R12
c2_j12:
        @P0 ISUB R18, R15, R16
c2_j10:
        ST.S  [R4+512], R17
        BAR   0, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R21, [R11+512]
        BAR   1, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t27, c2_j28
        IDP4A.SU R17, R19, R21, R16
        BRA   c2_j28, c2_j28
c2_t27:
        OR R14, R19, R21
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t29, c2_j30
        IMAD R13, R19, R21, R14
        BRA   c2_j30, c2_j30
c2_t29:
        FMUL R16, R12, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t31, c2_j32
        SEL R15, R13, R12, P3
        BRA   c2_j32, c2_j32
c2_t31:
        @P0 MOVI R17, 0x3c003c00
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t33, c2_j34
        HFMA2 R18, R13, R12, R19
        BRA   c2_j34, c2_j34
c2_t33:
        @!P1 IDP4A R15, R13, R14, R12
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t35, c2_j36
        FMIN R19, R13, R14
        BRA   c2_j36, c2_j36
c2_t35:
        HFMA2 R12, R13, R20, R19
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t37, c2_j38
        @P3 IMIN.U R21, R21, R20
        BRA   c2_j38, c2_j38
c2_t37:
        FMAX R17, R20, R13
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t39, c2_j40
        HADD2 R19, R15, R18
        BRA   c2_j40, c2_j40
c2_t39:
        F2I R14, R16
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t41, c2_j42
        FMIN R13, R21, R14
        BRA   c2_j42, c2_j42
c2_t41:
        MOVI R20, 0x6a460e6a
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t43, c2_j44
        FADD R13, R18, R16
        BRA   c2_j44, c2_j44
c2_t43:
        FADD R20, R15, R12
        IMAD R13, R12, R19, R16
c2_j44:
        MUFU.LG2 R19, R19
c2_j42:
        @P2 I2F R13, R15
c2_j40:
        IDP4A R12, R16, R12, R13
c2_j38:
        FMUL R12, R21, R20
c2_j36:
        IMIN.U R21, R17, R16
c2_j34:
        FMUL R19, R12, R21
c2_j32:
        SHL R14, R16, R18
c2_j30:
        FMIN R17, R13, R21
c2_j28:
        IMAX R13, R15, R13
        FADD R13, R21, R18
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c2_l45:
        IDP4A.UU R14, R20, R13, R12
        IADD R17, R15, R17
        @!P1 BRA c2_t47, c2_j48
        @P3 IMIN.U R16, R18, R20
        @P2 MUFU.SIN R17, R16
        BRA   c2_j48, c2_j48
c2_t47:
        EXIT
        LD.S R18, [R4+1536]
        FMUL R21, R13, R16
        ST.G2 [R3+264], R17
c2_j48:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l45, c2_e46
c2_e46:
        LD.G2 R17, [R3+396]
        MOVI  R7, 29
        ISETP.LE P3, R1, R7
        HADD2 R21, R19, R19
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
        MOVI  R7, 20
        ISETP.GE P0, R1, R7
        FSETP.GE P1, R14, R13
        MOVI  R7, 23
        ISETP.LT P2, R1, R7
        MOVI  R7, 17
        ISETP.GE P3, R1, R7
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t1, c3_j2
        @!P1 FMAX R19, R22, R12
        BRA   c3_j2, c3_j2
c3_t1:
        IMIN.U R27, R19, R18
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t3, c3_j4
        HMUL2 R19, R27, R27
        BRA   c3_j4, c3_j4
c3_t3:
        IMIN R22, R12, R24
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t5, c3_j6
        IDP4A R16, R26, R24, R21
        BRA   c3_j6, c3_j6
c3_t5:
        @!P0 FMIN R24, R19, R19
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t7, c3_j8
        @P2 MUFU.RCP R18, R23
        BRA   c3_j8, c3_j8
c3_t7:
        SHR R15, R19, R21
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t9, c3_j10
        FMAX R27, R24, R25
        BRA   c3_j10, c3_j10
c3_t9:
        FMIN R20, R18, R13
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t11, c3_j12
        @P2 HADD2 R12, R24, R24
        BRA   c3_j12, c3_j12
c3_t11:
        I2F.U R18, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t13, c3_j14
        @!P1 AND R13, R25, R12
        BRA   c3_j14, c3_j14
c3_t13:
        @P0 HFMA2 R14, R14, R25, R21
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t15, c3_j16
        @P1 SHL R24, R17, R15
        BRA   c3_j16, c3_j16
c3_t15:
        IDP4A R27, R17, R27, R12
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t17, c3_j18
        @P0 FMIN R15, R24, R13
        BRA   c3_j18, c3_j18
c3_t17:
        HFMA2 R24, R13, R19, R19
        XOR R23, R13, R25
c3_j18:
        IMAX R21, R18, R13
c3_j16:
        SRA R12, R23, R18
c3_j14:
        @!P0 IDP4A.US R13, R12, R25, R25
c3_j12:
        @P2 IMAD R20, R21, R20, R18
c3_j10:
        @P1 MUFU.EX2 R21, R18
c3_j8:
        @P3 IDP4A R24, R13, R18, R14
c3_j6:
        MOVI R15, 0x7fc00000
c3_j4:
        HFMA2 R18, R15, R25, R26
c3_j2:
        ST.S  [R4+768], R20
        BAR   4, 0
        LD.S  R19, [R4+768]
        BAR   5, 0
        @!P3 FFMA R22, R19, R27, R22
        @P2 BRA c3_t19, c3_j20
        @!P3 HMUL2 R17, R25, R15
        BRA   c3_j20, c3_j20
c3_t19:
        ISETP.NE P3, R18, R23
        XOR R19, R24, R25
        @P1 BRA c3_t21, c3_j22
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c3_l23:
        @P1 HADD2 R19, R27, R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l23, c3_e24
c3_e24:
        BRA   c3_j22, c3_j22
c3_t21:
        I2F.U R25, R22
        @!P1 LD.G2 R17, [R3+2304]
        ATOM.G3.MAX R25, [R5+0], R1
c3_j22:
c3_j20:
        ST.S  [R4+0], R13
        BAR   3, 0
        LD.S  R26, [R4+0]
        BAR   4, 0
        OR R18, R18, R22
        IDP4A R20, R17, R12, R24
        @P2 BRA c3_t25, c3_j26
        @!P3 HMUL2 R25, R20, R20
        LD.G2 R16, [R3+2304]
        FMAX R24, R26, R13
        LD.G2 R14, [R3+1536]
        LD.G2 R14, [R3+0]
        ISETP.LE P3, R13, R15
        @!P3 IMAX.U R23, R26, R17
        @P1 IADD R12, R16, R19
        BRA   c3_j26, c3_j26
c3_t25:
        LD.S R15, [R4+1152]
        HMUL2 R17, R12, R20
        MOVI  R7, 18
        ISETP.LT P1, R1, R7
        @P3 BRA c3_t27, c3_j28
        ISETP.NE P0, R23, R15
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t29, c3_j30
        AND R24, R23, R13
        BRA   c3_j30, c3_j30
c3_t29:
        IMAD R17, R15, R21, R22
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t31, c3_j32
        @P3 IMUL R12, R18, R17
        BRA   c3_j32, c3_j32
c3_t31:
        IMAD R18, R17, R23, R26
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t33, c3_j34
        @P1 MUFU.COS R22, R18
        BRA   c3_j34, c3_j34
c3_t33:
        IDP4A.SU R21, R25, R17, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t35, c3_j36
        FMIN R27, R24, R22
        BRA   c3_j36, c3_j36
c3_t35:
        FMUL R15, R23, R13
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t37, c3_j38
        IDP4A.US R16, R22, R25, R20
        BRA   c3_j38, c3_j38
c3_t37:
        IMAD R13, R16, R12, R14
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t39, c3_j40
        FFMA R19, R22, R24, R27
        BRA   c3_j40, c3_j40
c3_t39:
        @P0 IDP4A.SU R27, R18, R14, R22
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t41, c3_j42
        HMUL2 R24, R25, R21
        BRA   c3_j42, c3_j42
c3_t41:
        HMUL2 R24, R12, R20
        SRA R13, R18, R22
c3_j42:
        IMIN.U R13, R26, R13
c3_j40:
        @P3 IMAX R25, R27, R16
c3_j38:
        XOR R22, R27, R21
c3_j36:
        MUFU.EX2 R18, R17
c3_j34:
        IDP4A R14, R16, R12, R15
c3_j32:
        IMIN R26, R14, R15
c3_j30:
        BRA   c3_j28, c3_j28
c3_t27:
        @P3 HADD2 R14, R21, R24
c3_j28:
c3_j26:
        ST.S  [R4+384], R15
        BAR   2, 0
        LD.S  R16, [R4+384]
        BAR   3, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t43, c3_j44
        IDP4A.US R27, R19, R14, R25
        BRA   c3_j44, c3_j44
c3_t43:
        HMUL2 R16, R19, R20
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t45, c3_j46
        ISUB R20, R26, R25
        BRA   c3_j46, c3_j46
c3_t45:
        IMIN R16, R14, R15
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t47, c3_j48
        AND R21, R25, R13
        BRA   c3_j48, c3_j48
c3_t47:
        FADD R17, R20, R26
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t49, c3_j50
        IDP4A.SU R25, R16, R14, R16
        BRA   c3_j50, c3_j50
c3_t49:
        FADD R25, R21, R25
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t51, c3_j52
        IDP4A.SU R22, R25, R23, R23
        BRA   c3_j52, c3_j52
c3_t51:
        @!P1 IMAD R21, R18, R24, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t53, c3_j54
        SHL R27, R15, R12
        BRA   c3_j54, c3_j54
c3_t53:
        IADD R12, R22, R22
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t55, c3_j56
        SHL R17, R17, R15
        BRA   c3_j56, c3_j56
c3_t55:
        @!P3 FMAX R21, R22, R27
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t57, c3_j58
        IDP4A.SU R19, R17, R23, R16
        BRA   c3_j58, c3_j58
c3_t57:
        IMAD R12, R18, R23, R20
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t59, c3_j60
        @!P1 IDP4A.SU R19, R27, R20, R25
        BRA   c3_j60, c3_j60
c3_t59:
        @P1 FADD R26, R14, R24
        @!P3 FMUL R17, R27, R17
c3_j60:
        IDP4A.UU R23, R16, R21, R14
c3_j58:
        IDP4A.SU R15, R13, R23, R15
c3_j56:
        IDP4A.US R15, R19, R17, R26
c3_j54:
        IDP4A R24, R12, R16, R15
c3_j52:
        @P3 HADD2 R26, R21, R23
c3_j50:
        IDP4A R26, R25, R22, R12
c3_j48:
        IMIN R24, R21, R14
c3_j46:
        @!P1 ISUB R14, R18, R21
c3_j44:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t61, c3_j62
        @!P3 FMUL R17, R21, R19
        BRA   c3_j62, c3_j62
c3_t61:
        MOV R16, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t63, c3_j64
        MOVI R22, 0x80000000
        BRA   c3_j64, c3_j64
c3_t63:
        @P3 IMIN R23, R16, R27
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t65, c3_j66
        IMUL R17, R19, R17
        BRA   c3_j66, c3_j66
c3_t65:
        IDP4A.SU R15, R12, R17, R23
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t67, c3_j68
        IMIN.U R23, R24, R19
        BRA   c3_j68, c3_j68
c3_t67:
        IDP4A.US R19, R16, R15, R24
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t69, c3_j70
        HADD2 R26, R18, R17
        BRA   c3_j70, c3_j70
c3_t69:
        IDP4A R23, R26, R24, R21
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t71, c3_j72
        FMAX R23, R25, R21
        BRA   c3_j72, c3_j72
c3_t71:
        FMUL R16, R14, R12
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t73, c3_j74
        FFMA R16, R22, R27, R22
        BRA   c3_j74, c3_j74
c3_t73:
        SRA R18, R12, R27
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t75, c3_j76
        @!P1 SEL R25, R17, R12, P0
        BRA   c3_j76, c3_j76
c3_t75:
        FMUL R15, R21, R16
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t77, c3_j78
        SEL R21, R13, R27, P2
        BRA   c3_j78, c3_j78
c3_t77:
        @P3 IMAX R13, R27, R15
        AND R25, R14, R23
c3_j78:
        @!P2 IDP4A.UU R16, R24, R14, R24
c3_j76:
        @!P1 IADD R27, R16, R17
c3_j74:
        @!P3 HMUL2 R14, R24, R23
c3_j72:
        FMAX R14, R21, R27
c3_j70:
        FMIN R19, R18, R19
c3_j68:
        @P0 FMAX R18, R22, R23
c3_j66:
        @P2 HMUL2 R15, R21, R13
c3_j64:
        MUFU.RSQ R18, R13
c3_j62:
        SHL R15, R22, R22
        FADD R19, R12, R22
        SEL R27, R22, R20, P3
        @P1 BRA c3_t79, c3_j80
        MOVI R20, 0x7c00fc00
        @P2 MUFU.RSQ R22, R13
        @P2 LD.G2 R17, [R3+1536]
        IMUL R26, R24, R24
        @P2 FMAX R22, R19, R16
        XOR R18, R23, R16
        BRA   c3_j80, c3_j80
c3_t79:
        HFMA2 R19, R20, R26, R20
        @P3 FMAX R19, R16, R19
        FMUL R18, R17, R25
        @!P3 BRA c3_t81, c3_j82
        EXIT
        I2F R27, R24
        IDP4A.SU R15, R16, R15, R22
        IMAD R13, R20, R22, R20
        BRA   c3_j82, c3_j82
c3_t81:
        F2I.U R27, R13
c3_j82:
c3_j80:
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
        FSETP.LT P0, R13, R18
        FSETP.GT P1, R16, R16
        MOVI  R7, 26
        ISETP.GE P2, R1, R7
        MOVI  R7, 16
        ISETP.GT P3, R1, R7
        LD.S R12, [R4+0]
        ST.S [R4+576], R16
        @P1 BRA c4_t1, c4_j2
        @P3 FFMA R13, R18, R19, R15
        ISUB R16, R15, R13
        IDP4A R12, R20, R15, R19
        BRA   c4_j2, c4_j2
c4_t1:
        ST.G2 [R3+24], R19
        HFMA2 R15, R14, R16, R16
        HADD2 R21, R12, R15
        IDP4A.SU R19, R18, R15, R16
        FADD R12, R15, R13
        @P2 IDP4A.US R13, R15, R18, R17
        FADD R20, R17, R21
c4_j2:
        ST.S  [R4+192], R21
        BAR   2, 0
        LD.S  R12, [R4+192]
        BAR   3, 0
        @P1 FMAX R18, R17, R18
        FMAX R17, R19, R19
        ATOM.S.MIN R17, [R6+0], R1
        LD.G2 R20, [R3+10]
        ATOM.G3.MIN R21, [R5+32], R16
        @!P1 BRA c4_t3, c4_j4
        MOVI  R7, 22
        ISETP.EQ P3, R1, R7
        LD.S R15, [R4+0]
        @!P3 HFMA2 R12, R14, R19, R20
        BRA   c4_j4, c4_j4
c4_t3:
        @P0 IDP4A.US R17, R21, R15, R13
c4_j4:
        IMAX.U R15, R13, R17
        ST.S  [R4+576], R20
        BAR   6, 0
        LD.S  R14, [R4+576]
        BAR   7, 0
        FMIN R16, R20, R15
        FFMA R14, R16, R13, R17
        IMIN R12, R20, R13
        ST.G2 [R3+0], R21
        MOVI  R7, 2
        ISETP.LE P1, R1, R7
        @!P2 HMUL2 R16, R13, R15
        LD.G2 R20, [R3+0]
        ISETP.EQ P2, R14, R20
        @!P1 SHL R13, R19, R12
        ISETP.LE P2, R14, R14
        IDP4A R16, R16, R15, R19
        @P0 IDP4A.SU R13, R18, R14, R21
        ST.S  [R4+576], R18
        BAR   4, 0
        LD.S  R15, [R4+576]
        BAR   5, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t5, c4_j6
        @P1 SEL R14, R16, R13, P3
        BRA   c4_j6, c4_j6
c4_t5:
        IMAD R16, R13, R18, R17
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t7, c4_j8
        I2F.U R19, R12
        BRA   c4_j8, c4_j8
c4_t7:
        @!P0 FMAX R16, R20, R19
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t9, c4_j10
        FADD R12, R19, R21
        BRA   c4_j10, c4_j10
c4_t9:
        @!P1 IDP4A R17, R16, R19, R17
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t11, c4_j12
        ISUB R16, R14, R16
        BRA   c4_j12, c4_j12
c4_t11:
        FFMA R16, R19, R16, R12
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t13, c4_j14
        MUFU.SQRT R12, R18
        BRA   c4_j14, c4_j14
c4_t13:
        FADD R18, R13, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t15, c4_j16
        HMUL2 R16, R19, R12
        BRA   c4_j16, c4_j16
c4_t15:
        MOVI R12, 0x7fffffff
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t17, c4_j18
        AND R16, R18, R13
        BRA   c4_j18, c4_j18
c4_t17:
        @!P1 I2F.U R16, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t19, c4_j20
        @!P1 SHR R21, R19, R12
        BRA   c4_j20, c4_j20
c4_t19:
        FADD R20, R16, R13
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t21, c4_j22
        IDP4A R19, R14, R13, R20
        BRA   c4_j22, c4_j22
c4_t21:
        IMAD R13, R13, R16, R17
        @P0 IDP4A.UU R16, R21, R20, R17
c4_j22:
        IDP4A.US R18, R20, R20, R15
c4_j20:
        SEL R14, R18, R13, P1
c4_j18:
        @!P2 IMAX.U R21, R20, R14
c4_j16:
        FMAX R15, R21, R14
c4_j14:
        IDP4A.SU R19, R20, R13, R15
c4_j12:
        IDP4A.UU R21, R15, R21, R14
c4_j10:
        @!P3 MOVI R13, 0xff800000
c4_j8:
        @P2 FMIN R20, R21, R14
c4_j6:
        IDP4A.US R14, R20, R16, R21
        LD.G2 R12, [R3+8]
        FFMA R14, R14, R16, R13
        @P0 HMUL2 R18, R15, R17
        @P0 BRA c4_t23, c4_j24
        EXIT
        FMAX R19, R14, R19
        HFMA2 R14, R12, R19, R21
        OR R20, R20, R15
        SEL R20, R15, R13, P0
        BRA   c4_j24, c4_j24
c4_t23:
        EXIT
        MOVI R21, 0xffffffff
c4_j24:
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
        EXIT
