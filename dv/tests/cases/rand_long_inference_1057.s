; random kernels, full-inference, seed 1057
c0_entry:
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
        FSETP.NE P0, R21, R16
        MOVI  R7, 6
        ISETP.LT P1, R1, R7
        MOVI  R7, 26
        ISETP.NE P2, R1, R7
        MOVI  R7, 28
        ISETP.GE P3, R1, R7
        FADD R20, R22, R19
        @P3 LD.G2 R12, [R3+0]
        LD.G2 R13, [R3+60]
        SHL R12, R12, R24
        ST.S [R4+960], R14
        HMUL2 R21, R20, R25
        IDP4A R13, R23, R18, R22
        ISETP.NE.U P3, R18, R23
        HMUL2 R25, R12, R21
        ST.S [R4+0], R22
        .raw 0x7f00000000000000
        @P2 BRA c0_t1, c0_j2
        IMAD R23, R22, R14, R25
        @P1 BRA c0_t3, c0_j4
        IDP4A.US R25, R15, R17, R22
        FMAX R14, R14, R17
        MOVI  R7, 6
        ISETP.NE P1, R1, R7
        ATOM.S.OR R20, [R6+96], R23
        @!P1 FMIN R19, R20, R20
        BRA   c0_j4, c0_j4
c0_t3:
        LD.G2 R19, [R3+20]
        @!P2 LD.G2 R24, [R3+60]
        SHR R15, R24, R16
        @!P2 FFMA R15, R12, R25, R14
c0_j4:
        BRA   c0_j2, c0_j2
c0_t1:
        ATOM.S.ADD R23, [R6+32], R1
        ISETP.LT.U P1, R21, R18
        IMAD R20, R20, R15, R18
        LD.G2 R23, [R3+20]
        ST.S [R4+960], R13
        @!P2 BRA c0_t5, c0_j6
        IMAX.U R14, R22, R15
        FSETP.NE P3, R15, R21
        @P2 IADD R24, R13, R15
        BRA   c0_j6, c0_j6
c0_t5:
        AND   R7, R1, R2
        ATOM.S.MAX R13, [R6+32], R7
c0_j6:
c0_j2:
        ST.S  [R4+0], R25
        BAR   5, 0
        LD.S  R23, [R4+0]
        BAR   6, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t7, c0_j8
        HFMA2 R15, R22, R25, R24
        BRA   c0_j8, c0_j8
c0_t7:
        FMUL R21, R22, R13
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t9, c0_j10
        IMIN.U R20, R20, R25
        BRA   c0_j10, c0_j10
c0_t9:
        IDP4A R24, R17, R21, R20
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t11, c0_j12
        @P1 FMUL R19, R24, R14
        BRA   c0_j12, c0_j12
c0_t11:
        IDP4A R17, R20, R17, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t13, c0_j14
        @!P0 OR R21, R25, R20
        BRA   c0_j14, c0_j14
c0_t13:
        @P3 IMAX.U R13, R13, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t15, c0_j16
        FMAX R21, R25, R13
        BRA   c0_j16, c0_j16
c0_t15:
        FADD R18, R20, R12
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t17, c0_j18
        HMUL2 R20, R24, R23
        BRA   c0_j18, c0_j18
c0_t17:
        FADD R13, R25, R22
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t19, c0_j20
        IADD R14, R18, R19
        BRA   c0_j20, c0_j20
c0_t19:
        FMUL R18, R18, R20
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t21, c0_j22
        IMAD R12, R18, R19, R13
        BRA   c0_j22, c0_j22
c0_t21:
        IMUL R13, R19, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t23, c0_j24
        FMUL R16, R13, R18
        BRA   c0_j24, c0_j24
c0_t23:
        @!P3 IDP4A.SU R17, R23, R18, R25
        FFMA R16, R19, R14, R18
c0_j24:
        FMIN R20, R19, R18
c0_j22:
        @P1 ISUB R13, R14, R20
c0_j20:
        @!P0 IDP4A R15, R21, R18, R15
c0_j18:
        HMUL2 R12, R13, R20
c0_j16:
        IDP4A R17, R12, R25, R13
c0_j14:
        IMAX R13, R17, R16
c0_j12:
        FMAX R24, R21, R13
c0_j10:
        FFMA R24, R24, R24, R17
c0_j8:
        MOVI R18, 0x00000001
        @P3 IADD R12, R17, R13
        ST.G2 [R3+0], R23
        MOV R23, R16
        @P0 BRA c0_t25, c0_j26
        IMAD R24, R13, R23, R23
        BRA   c0_j26, c0_j26
c0_t25:
        LD.G2 R22, [R3+40]
        FMAX R21, R24, R18
        IMAD R22, R20, R25, R20
        @P1 BRA c0_t27, c0_j28
        IMIN R19, R22, R16
        @!P3 LD.G2 R24, [R3+0]
        @!P0 LD.S R15, [R4+0]
        OR R12, R24, R21
        IMAD R13, R15, R20, R19
        ST.S [R4+960], R15
        BRA   c0_j28, c0_j28
c0_t27:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t29, c0_j30
        FADD R25, R14, R18
        BRA   c0_j30, c0_j30
c0_t29:
        IDP4A.UU R25, R24, R16, R15
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t31, c0_j32
        @!P0 FMIN R16, R15, R12
        BRA   c0_j32, c0_j32
c0_t31:
        FMAX R21, R24, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t33, c0_j34
        @P3 XOR R20, R18, R21
        BRA   c0_j34, c0_j34
c0_t33:
        F2I R23, R23
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t35, c0_j36
        IDP4A.US R18, R22, R14, R16
        BRA   c0_j36, c0_j36
c0_t35:
        I2F R22, R19
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t37, c0_j38
        MOV R21, R20
        BRA   c0_j38, c0_j38
c0_t37:
        FMUL R25, R20, R18
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t39, c0_j40
        FADD R14, R21, R17
        BRA   c0_j40, c0_j40
c0_t39:
        @!P3 I2F R14, R17
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t41, c0_j42
        IDP4A.US R19, R22, R12, R12
        BRA   c0_j42, c0_j42
c0_t41:
        @P2 FMAX R17, R22, R14
        IMAD R12, R24, R21, R15
c0_j42:
        @P2 SHL R22, R19, R21
c0_j40:
        FMUL R20, R22, R21
c0_j38:
        FMIN R13, R18, R16
c0_j36:
        MOVI R14, 0x00000000
c0_j34:
        IMIN R25, R14, R19
c0_j32:
        HFMA2 R21, R18, R25, R12
c0_j30:
c0_j28:
c0_j26:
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
        EXIT
c1_entry:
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        MOVI  R7, 18
        ISETP.GE P0, R1, R7
        FSETP.LT P1, R28, R15
        FSETP.GT P2, R29, R17
        MOVI  R7, 24
        ISETP.LT P3, R1, R7
        FSETP.GT P3, R19, R15
        SHR R28, R28, R20
        @!P0 BRA c1_t1, c1_j2
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c1_l3:
        @!P3 ST.G2 [R3+264], R22
        IMIN R20, R27, R18
        HMUL2 R14, R17, R15
        @!P1 IDP4A.SU R14, R29, R16, R28
        @!P1 ST.S [R4+0], R20
        @P0 FMAX R21, R22, R24
        @!P1 FMUL R25, R25, R19
        HADD2 R29, R26, R27
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l3, c1_e4
c1_e4:
        BRA   c1_j2, c1_j2
c1_t1:
        @!P2 BRA c1_t5, c1_j6
        ISETP.NE P2, R18, R14
        SHR R19, R28, R18
        FMUL R23, R21, R18
        MOVI R26, 0x00000000
        SRA R29, R17, R21
        BRA   c1_j6, c1_j6
c1_t5:
        ISETP.GT.U P2, R18, R15
        @!P2 BRA c1_t7, c1_j8
        @P1 SHR R20, R13, R29
        @P0 OR R12, R29, R25
        IDP4A R22, R27, R23, R22
        LD.G2 R22, [R3+264]
        MOVI  R7, 7
        ISETP.LE P3, R1, R7
        BRA   c1_j8, c1_j8
c1_t7:
        MOVI  R7, 0
        ISETP.EQ P1, R1, R7
        SHL R23, R18, R28
        @P1 BRA c1_t9, c1_j10
        MOVI  R7, 13
        ISETP.LT P2, R1, R7
        IMIN R15, R20, R15
        AND R23, R28, R15
        BRA   c1_j10, c1_j10
c1_t9:
        ISETP.GT.U P3, R24, R22
c1_j10:
c1_j8:
c1_j6:
c1_j2:
        ST.S  [R4+384], R16
        BAR   4, 0
        LD.S  R14, [R4+384]
        BAR   5, 0
        ST.G2 [R3+396], R24
        IDP4A.UU R15, R25, R13, R28
        @!P3 BRA c1_t11, c1_j12
        IDP4A.UU R17, R29, R27, R26
        ST.G2 [R3+132], R19
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t13, c1_j14
        IMAD R24, R24, R14, R29
        BRA   c1_j14, c1_j14
c1_t13:
        @P3 AND R28, R22, R16
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t15, c1_j16
        OR R16, R15, R26
        BRA   c1_j16, c1_j16
c1_t15:
        SRA R26, R27, R23
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t17, c1_j18
        SEL R19, R22, R28, P0
        BRA   c1_j18, c1_j18
c1_t17:
        @P2 FMIN R13, R14, R28
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t19, c1_j20
        IDP4A.US R21, R20, R12, R13
        BRA   c1_j20, c1_j20
c1_t19:
        @!P3 FMIN R13, R15, R12
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t21, c1_j22
        IMUL R15, R25, R13
        BRA   c1_j22, c1_j22
c1_t21:
        FMAX R19, R18, R19
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t23, c1_j24
        IDP4A.SU R23, R22, R25, R28
        BRA   c1_j24, c1_j24
c1_t23:
        FADD R21, R25, R24
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t25, c1_j26
        MOV R29, R21
        BRA   c1_j26, c1_j26
c1_t25:
        @!P2 SHR R15, R15, R27
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t27, c1_j28
        IDP4A R23, R20, R17, R15
        BRA   c1_j28, c1_j28
c1_t27:
        IMAD R15, R15, R18, R20
        IMAX.U R25, R26, R14
c1_j28:
        HFMA2 R16, R17, R17, R24
c1_j26:
        FMAX R16, R28, R15
c1_j24:
        @!P3 FMIN R20, R28, R22
c1_j22:
        FMIN R28, R17, R14
c1_j20:
        FFMA R13, R15, R29, R28
c1_j18:
        @!P3 IMAD R13, R22, R21, R23
c1_j16:
        FMAX R26, R20, R19
c1_j14:
        BRA   c1_j12, c1_j12
c1_t11:
        IMIN.U R19, R14, R23
        @P3 IDP4A.UU R20, R15, R24, R18
        AND   R7, R1, R2
        ATOM.S.MAX R12, [R6+0], R7
c1_j12:
        ST.S  [R4+384], R24
        BAR   3, 0
        LD.S  R21, [R4+384]
        BAR   4, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t29, c1_j30
        HADD2 R18, R27, R20
        BRA   c1_j30, c1_j30
c1_t29:
        @!P1 SHL R18, R21, R24
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t31, c1_j32
        FADD R21, R26, R26
        BRA   c1_j32, c1_j32
c1_t31:
        @!P3 IDP4A R26, R13, R26, R25
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t33, c1_j34
        @!P0 FMIN R18, R15, R28
        BRA   c1_j34, c1_j34
c1_t33:
        @!P1 IDP4A R22, R14, R17, R16
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t35, c1_j36
        IMIN.U R24, R18, R27
        BRA   c1_j36, c1_j36
c1_t35:
        MUFU.EX2 R14, R23
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t37, c1_j38
        FMUL R20, R24, R13
        BRA   c1_j38, c1_j38
c1_t37:
        SHR R12, R18, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t39, c1_j40
        FADD R14, R20, R21
        BRA   c1_j40, c1_j40
c1_t39:
        AND R27, R28, R13
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t41, c1_j42
        SEL R17, R27, R28, P1
        BRA   c1_j42, c1_j42
c1_t41:
        FADD R12, R20, R27
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t43, c1_j44
        HADD2 R26, R24, R27
        BRA   c1_j44, c1_j44
c1_t43:
        @!P2 FMAX R28, R12, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t45, c1_j46
        HFMA2 R29, R26, R18, R17
        BRA   c1_j46, c1_j46
c1_t45:
        IDP4A.SU R29, R17, R16, R24
        IMUL R26, R29, R17
c1_j46:
        @!P1 IDP4A.US R28, R16, R21, R28
c1_j44:
        SEL R20, R15, R12, P2
c1_j42:
        @!P2 FMUL R17, R20, R20
c1_j40:
        FMAX R24, R22, R17
c1_j38:
        @P2 FMIN R26, R14, R20
c1_j36:
        @!P0 IMAX.U R23, R21, R27
c1_j34:
        @P1 FMIN R14, R16, R25
c1_j32:
        IMUL R24, R18, R23
c1_j30:
        MOVI R18, 0x7f800000
        @!P0 ST.S [R4+0], R20
        FMAX R12, R26, R18
        FMUL R23, R28, R16
        IADD R14, R16, R26
        HFMA2 R26, R29, R29, R19
        IDP4A R21, R19, R25, R27
        OR R27, R19, R19
        FSETP.NE P3, R20, R16
        @!P3 BRA c1_t47, c1_j48
        @!P3 IDP4A.US R28, R16, R16, R16
        FMIN R18, R27, R16
        IDP4A.SU R21, R12, R15, R16
        ST.S [R4+1152], R29
        @!P3 LD.G2 R20, [R3+264]
        BRA   c1_j48, c1_j48
c1_t47:
        FMAX R20, R27, R29
        @!P3 BRA c1_t49, c1_j50
        F2I R20, R25
        ST.S [R4+1152], R21
        ST.S [R4+768], R26
        EXIT
        MOVI  R7, 2
        ISETP.EQ P3, R1, R7
        BRA   c1_j50, c1_j50
c1_t49:
        @P0 BRA c1_t51, c1_j52
        @!P0 IDP4A.US R21, R26, R14, R26
        @P1 HMUL2 R26, R18, R17
        MOVI R26, 0xffffffff
        EXIT
        @P3 ST.S [R4+1152], R16
        FFMA R16, R29, R25, R16
        BRA   c1_j52, c1_j52
c1_t51:
        IDP4A.US R27, R29, R20, R28
        @P2 EXIT
        F2I R17, R23
        ATOM.S.MAX R14, [R6+64], R14
        @!P2 MOVI R29, 0x00000000
c1_j52:
c1_j50:
c1_j48:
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
        EXIT
c2_entry:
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
        FSETP.GE P0, R22, R23
        FSETP.EQ P1, R14, R16
        MOVI  R7, 24
        ISETP.GT P2, R1, R7
        MOVI  R7, 22
        ISETP.GE P3, R1, R7
        IDP4A R14, R21, R13, R14
        FSETP.LE P0, R23, R13
        IMIN R12, R23, R21
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c2_l1:
        @!P2 ST.G2 [R3+40], R18
        FSETP.NE P0, R14, R22
        AND   R7, R1, R2
        @P2 ATOM.S.XOR R23, [R6+96], R7
        LD.G2 R15, [R3+20]
        ST.G0 [R3+0], R13
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t3, c2_j4
        IDP4A.US R14, R16, R18, R19
        BRA   c2_j4, c2_j4
c2_t3:
        IDP4A.US R15, R18, R15, R18
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t5, c2_j6
        HADD2 R16, R18, R14
        BRA   c2_j6, c2_j6
c2_t5:
        MUFU.SQRT R15, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t7, c2_j8
        IADD R13, R23, R15
        BRA   c2_j8, c2_j8
c2_t7:
        @P2 IMAX.U R22, R20, R19
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t9, c2_j10
        @P1 IADD R16, R14, R21
        BRA   c2_j10, c2_j10
c2_t9:
        HMUL2 R14, R22, R22
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t11, c2_j12
        ISUB R19, R15, R21
        BRA   c2_j12, c2_j12
c2_t11:
        HADD2 R16, R22, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t13, c2_j14
        @P0 HFMA2 R21, R23, R12, R15
        BRA   c2_j14, c2_j14
c2_t13:
        IDP4A.SU R20, R14, R17, R14
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t15, c2_j16
        IDP4A.US R12, R15, R23, R17
        BRA   c2_j16, c2_j16
c2_t15:
        FFMA R23, R17, R23, R23
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t17, c2_j18
        IDP4A.UU R20, R21, R14, R12
        BRA   c2_j18, c2_j18
c2_t17:
        HADD2 R21, R13, R12
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t19, c2_j20
        @!P2 FMAX R23, R13, R12
        BRA   c2_j20, c2_j20
c2_t19:
        FMIN R16, R21, R20
        IMAX R21, R23, R23
c2_j20:
        IDP4A.SU R14, R22, R16, R16
c2_j18:
        FMIN R16, R14, R16
c2_j16:
        IDP4A R17, R13, R23, R13
c2_j14:
        IMUL R21, R23, R23
c2_j12:
        FMIN R22, R16, R14
c2_j10:
        MUFU.COS R22, R20
c2_j8:
        IMIN R12, R12, R16
c2_j6:
        FADD R16, R12, R14
c2_j4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        ST.S  [R4+0], R18
        BAR   5, 0
        LD.S  R14, [R4+0]
        BAR   6, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t21, c2_j22
        SHL R13, R12, R16
        BRA   c2_j22, c2_j22
c2_t21:
        @P1 IMAX R19, R13, R16
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t23, c2_j24
        IDP4A.UU R22, R23, R22, R19
        BRA   c2_j24, c2_j24
c2_t23:
        IMAX.U R13, R21, R21
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t25, c2_j26
        IDP4A.SU R23, R14, R20, R17
        BRA   c2_j26, c2_j26
c2_t25:
        IDP4A.UU R16, R19, R12, R17
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t27, c2_j28
        FFMA R16, R18, R17, R21
        BRA   c2_j28, c2_j28
c2_t27:
        @!P2 IDP4A.SU R20, R16, R18, R20
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t29, c2_j30
        IDP4A.US R17, R18, R19, R17
        BRA   c2_j30, c2_j30
c2_t29:
        @!P1 IMAX.U R12, R22, R23
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t31, c2_j32
        FMUL R15, R13, R23
        BRA   c2_j32, c2_j32
c2_t31:
        IDP4A.UU R18, R17, R16, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t33, c2_j34
        IMAD R13, R22, R22, R12
        BRA   c2_j34, c2_j34
c2_t33:
        @P0 IDP4A.US R18, R22, R18, R22
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t35, c2_j36
        IDP4A R18, R13, R19, R18
        BRA   c2_j36, c2_j36
c2_t35:
        FMUL R13, R13, R20
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t37, c2_j38
        FADD R19, R13, R15
        BRA   c2_j38, c2_j38
c2_t37:
        MOVI R21, 0x00000000
        @P3 IMAX R12, R15, R17
c2_j38:
        MUFU.LG2 R18, R23
c2_j36:
        FMAX R21, R12, R15
c2_j34:
        SEL R23, R15, R12, P0
c2_j32:
        @!P2 SEL R16, R23, R20, P2
c2_j30:
        IMIN R12, R21, R18
c2_j28:
        @P2 IDP4A.UU R20, R12, R17, R12
c2_j26:
        IDP4A.SU R12, R23, R21, R16
c2_j24:
        FMAX R14, R14, R14
c2_j22:
        IMAX R12, R21, R15
        LD.S R22, [R4+0]
        AND R15, R17, R19
        OR R16, R23, R12
        @P0 BRA c2_t39, c2_j40
        @P0 IMUL R12, R23, R19
        MOVI  R7, 5
        ISETP.LT P0, R1, R7
        @!P0 SHR R18, R14, R14
        XOR R17, R23, R21
        FMUL R13, R17, R23
        IDP4A.US R21, R12, R20, R19
        BRA   c2_j40, c2_j40
c2_t39:
        ST.G2 [R3+20], R18
        ST.G2 [R3+60], R23
        AND   R7, R1, R2
        @!P2 ATOM.S.AND R21, [R6+32], R7
        @P1 BRA c2_t41, c2_j42
        SRA R21, R20, R18
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c2_l43:
        HMUL2 R16, R15, R23
        IMAD R22, R21, R20, R18
        MUFU.RCP R15, R12
        MOVI  R7, 15
        ISETP.GE P2, R1, R7
        IMAX R12, R21, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l43, c2_e44
c2_e44:
        BRA   c2_j42, c2_j42
c2_t41:
        FMIN R18, R18, R20
        ST.G2 [R3+40], R12
        FFMA R21, R12, R18, R18
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c2_l45:
        @!P1 IDP4A R18, R16, R20, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l45, c2_e46
c2_e46:
c2_j42:
c2_j40:
        @!P1 SEL R12, R13, R20, P1
        @P0 IDP4A.UU R16, R17, R14, R18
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
        EXIT
c3_entry:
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
        FSETP.NE P0, R20, R16
        MOVI  R7, 8
        ISETP.LT P1, R1, R7
        FSETP.LE P2, R13, R22
        MOVI  R7, 27
        ISETP.GT P3, R1, R7
        LD.S R19, [R4+1536]
        IDP4A.US R23, R19, R21, R25
        MUFU.RSQ R17, R16
        HMUL2 R16, R17, R24
        MOV R17, R21
        ISETP.EQ.U P3, R24, R18
        @!P2 IDP4A.UU R15, R19, R21, R20
        @!P2 BRA c3_t1, c3_j2
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c3_l3:
        @P2 BRA c3_t5, c3_j6
        ISETP.NE P1, R23, R18
        ST.G2 [R3+0], R16
        @P3 FMAX R25, R14, R24
        @P1 MOVI R24, 0x7f800000
        BRA   c3_j6, c3_j6
c3_t5:
        IDP4A.SU R14, R23, R14, R20
        FMUL R23, R23, R22
        @!P0 AND R23, R12, R16
        IDP4A.UU R24, R22, R25, R12
        ISETP.GE.U P0, R23, R18
        @P1 FADD R21, R16, R14
        FMIN R14, R12, R16
        IDP4A.UU R21, R13, R17, R16
c3_j6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l3, c3_e4
c3_e4:
        BRA   c3_j2, c3_j2
c3_t1:
        IDP4A.UU R12, R19, R24, R12
        @P3 ST.G2 [R3+0], R14
        IMIN R25, R12, R16
        F2I R14, R15
c3_j2:
        FMIN R20, R16, R18
        IMUL R18, R20, R22
        FSETP.GE P0, R25, R25
        ST.G2 [R3+1024], R19
        ST.S  [R4+512], R13
        BAR   4, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R14, [R11+512]
        BAR   5, 128
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t7, c3_j8
        HMUL2 R22, R20, R25
        BRA   c3_j8, c3_j8
c3_t7:
        SEL R19, R24, R13, P3
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t9, c3_j10
        IDP4A.US R24, R21, R20, R24
        BRA   c3_j10, c3_j10
c3_t9:
        IMIN R22, R13, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t11, c3_j12
        FMUL R25, R15, R20
        BRA   c3_j12, c3_j12
c3_t11:
        IDP4A R25, R22, R21, R23
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t13, c3_j14
        @P3 IADD R20, R23, R24
        BRA   c3_j14, c3_j14
c3_t13:
        @P0 ISUB R25, R23, R14
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t15, c3_j16
        IDP4A.US R13, R22, R17, R15
        BRA   c3_j16, c3_j16
c3_t15:
        IDP4A R14, R20, R25, R22
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t17, c3_j18
        IMIN.U R19, R25, R17
        BRA   c3_j18, c3_j18
c3_t17:
        HFMA2 R16, R14, R19, R23
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t19, c3_j20
        IDP4A R25, R18, R23, R17
        BRA   c3_j20, c3_j20
c3_t19:
        @!P1 FMUL R14, R12, R17
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t21, c3_j22
        @P1 FMUL R24, R19, R21
        BRA   c3_j22, c3_j22
c3_t21:
        @!P3 FADD R22, R12, R13
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t23, c3_j24
        SHR R18, R24, R12
        BRA   c3_j24, c3_j24
c3_t23:
        OR R19, R22, R16
        @!P1 IMUL R15, R25, R17
c3_j24:
        XOR R24, R15, R12
c3_j22:
        HFMA2 R24, R20, R15, R16
c3_j20:
        @P1 IMAX R15, R25, R22
c3_j18:
        IDP4A.UU R23, R25, R13, R25
c3_j16:
        MOVI R16, 0xff800000
c3_j14:
        @P1 IDP4A.UU R14, R18, R22, R14
c3_j12:
        FMIN R15, R24, R25
c3_j10:
        @!P0 IMIN R17, R18, R15
c3_j8:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t25, c3_j26
        MUFU.SIN R16, R17
        BRA   c3_j26, c3_j26
c3_t25:
        IADD R23, R23, R19
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t27, c3_j28
        @P3 XOR R15, R24, R15
        BRA   c3_j28, c3_j28
c3_t27:
        HADD2 R12, R20, R13
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t29, c3_j30
        FMAX R13, R17, R22
        BRA   c3_j30, c3_j30
c3_t29:
        AND R16, R12, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t31, c3_j32
        IMAD R19, R14, R14, R19
        BRA   c3_j32, c3_j32
c3_t31:
        OR R17, R16, R24
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t33, c3_j34
        @!P2 FMIN R19, R18, R14
        BRA   c3_j34, c3_j34
c3_t33:
        IMIN R21, R13, R12
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t35, c3_j36
        IDP4A.UU R13, R12, R24, R18
        BRA   c3_j36, c3_j36
c3_t35:
        SEL R18, R25, R20, P0
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t37, c3_j38
        OR R19, R14, R24
        BRA   c3_j38, c3_j38
c3_t37:
        IMAD R19, R14, R21, R16
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t39, c3_j40
        MUFU.RSQ R14, R20
        BRA   c3_j40, c3_j40
c3_t39:
        SHL R20, R23, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t41, c3_j42
        @P0 SRA R16, R19, R23
        BRA   c3_j42, c3_j42
c3_t41:
        @!P2 SEL R12, R15, R16, P3
        IDP4A.UU R14, R24, R22, R17
c3_j42:
        FMAX R14, R19, R20
c3_j40:
        @P1 MOVI R23, 0x7fffffff
c3_j38:
        HMUL2 R24, R14, R12
c3_j36:
        FMAX R15, R25, R17
c3_j34:
        IDP4A R24, R22, R16, R23
c3_j32:
        FMUL R21, R13, R20
c3_j30:
        @!P2 I2F R17, R12
c3_j28:
        FMIN R13, R22, R13
c3_j26:
        @P3 MOVI R12, 0x00000001
        MOVI R14, 0x80000000
        @P2 LD.G2 R20, [R3+1024]
        @P2 FMIN R21, R15, R17
        ISETP.LT P0, R17, R21
        @!P2 IMIN.U R21, R24, R23
        IMAX.U R23, R19, R17
        HFMA2 R15, R12, R15, R13
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t43, c3_j44
        @P3 FADD R16, R18, R13
        BRA   c3_j44, c3_j44
c3_t43:
        F2I.U R21, R13
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t45, c3_j46
        @P2 IMAX R15, R25, R17
        BRA   c3_j46, c3_j46
c3_t45:
        HMUL2 R25, R12, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t47, c3_j48
        FFMA R22, R16, R23, R16
        BRA   c3_j48, c3_j48
c3_t47:
        OR R13, R15, R13
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t49, c3_j50
        FMUL R21, R23, R20
        BRA   c3_j50, c3_j50
c3_t49:
        HMUL2 R25, R19, R20
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t51, c3_j52
        @P3 AND R17, R13, R14
        BRA   c3_j52, c3_j52
c3_t51:
        IDP4A R25, R25, R14, R24
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t53, c3_j54
        SRA R14, R17, R17
        BRA   c3_j54, c3_j54
c3_t53:
        FMIN R25, R21, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t55, c3_j56
        FFMA R24, R20, R23, R23
        BRA   c3_j56, c3_j56
c3_t55:
        @P0 HMUL2 R24, R25, R17
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t57, c3_j58
        IDP4A.SU R20, R19, R18, R20
        BRA   c3_j58, c3_j58
c3_t57:
        FMIN R12, R19, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t59, c3_j60
        IDP4A R15, R14, R22, R12
        BRA   c3_j60, c3_j60
c3_t59:
        IDP4A.SU R20, R14, R25, R15
        @!P2 MUFU.SQRT R15, R23
c3_j60:
        @!P1 HFMA2 R15, R19, R23, R13
c3_j58:
        IDP4A.SU R25, R18, R22, R19
c3_j56:
        @P0 IDP4A R20, R24, R25, R13
c3_j54:
        FMAX R25, R19, R25
c3_j52:
        F2I.U R23, R23
c3_j50:
        IDP4A R13, R12, R25, R17
c3_j48:
        IMIN.U R23, R12, R25
c3_j46:
        SHL R12, R15, R13
c3_j44:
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
