; random kernels, full-compute, seed 4039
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        MOVI  R7, 15
        ISETP.GT P0, R1, R7
        FSETP.GT P1, R14, R15
        MOVI  R7, 11
        ISETP.GE P2, R1, R7
        MOVI  R7, 25
        ISETP.LT P3, R1, R7
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c0_l1:
        SHR R17, R17, R17
        ISETP.EQ P1, R14, R15
        ST.G2 [R3+132], R15
        DFMA R16, R12, R12, R18
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t3, c0_j4
        @!P2 IMAD R18, R18, R19, R14
        BRA   c0_j4, c0_j4
c0_t3:
        IMUL R17, R17, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t5, c0_j6
        IADD R19, R13, R16
        BRA   c0_j6, c0_j6
c0_t5:
        @P2 SRA R17, R13, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t7, c0_j8
        OR R18, R20, R13
        BRA   c0_j8, c0_j8
c0_t7:
        @!P1 FMUL R18, R16, R14
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t9, c0_j10
        IMAD R19, R13, R19, R13
        BRA   c0_j10, c0_j10
c0_t9:
        OR R17, R21, R14
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t11, c0_j12
        @!P2 DMUL R16, R14, R20
        BRA   c0_j12, c0_j12
c0_t11:
        HMUL2 R16, R14, R12
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t13, c0_j14
        XOR R19, R13, R12
        BRA   c0_j14, c0_j14
c0_t13:
        DMUL R16, R12, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t15, c0_j16
        @P3 IMAX R21, R19, R20
        BRA   c0_j16, c0_j16
c0_t15:
        @P0 IMAX.U R16, R13, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t17, c0_j18
        DADD R18, R18, R18
        BRA   c0_j18, c0_j18
c0_t17:
        FMUL R16, R17, R14
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t19, c0_j20
        AND R19, R20, R19
        BRA   c0_j20, c0_j20
c0_t19:
        FADD R19, R17, R18
        IADD R21, R15, R17
c0_j20:
        F2I.U R19, R19
c0_j18:
        DFMA R20, R20, R18, R14
c0_j16:
        FMAX R18, R19, R12
c0_j14:
        IMAX R16, R19, R19
c0_j12:
        DADD R18, R12, R12
c0_j10:
        MUFU.SQRT R16, R17
c0_j8:
        FADD R21, R21, R19
c0_j6:
        @P1 DADD R12, R14, R12
c0_j4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        ST.S  [R4+640], R17
        BAR   1, 0
        LD.S  R19, [R4+640]
        BAR   2, 0
        FMAX R18, R19, R13
        ST.G2 [R3+396], R15
        ISETP.EQ P3, R14, R12
        @P0 HFMA2 R21, R17, R19, R12
        IMAX.U R16, R18, R16
        @!P2 DFMA R20, R14, R14, R20
        FMUL R16, R16, R19
        IMAD R21, R21, R19, R18
        MUFU.SIN R16, R18
        FFMA R18, R16, R15, R18
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t21, c0_j22
        F2I R18, R20
        BRA   c0_j22, c0_j22
c0_t21:
        @!P3 FFMA R16, R21, R14, R15
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t23, c0_j24
        FMAX R17, R20, R20
        BRA   c0_j24, c0_j24
c0_t23:
        @!P2 FADD R19, R16, R17
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t25, c0_j26
        HFMA2 R20, R20, R13, R15
        BRA   c0_j26, c0_j26
c0_t25:
        XOR R21, R13, R19
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t27, c0_j28
        @P1 DFMA R18, R18, R16, R16
        BRA   c0_j28, c0_j28
c0_t27:
        HFMA2 R21, R16, R14, R20
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t29, c0_j30
        DADD R18, R14, R18
        BRA   c0_j30, c0_j30
c0_t29:
        FADD R16, R18, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t31, c0_j32
        @!P1 HFMA2 R21, R12, R12, R18
        BRA   c0_j32, c0_j32
c0_t31:
        SRA R17, R20, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t33, c0_j34
        @P1 FMIN R18, R14, R14
        BRA   c0_j34, c0_j34
c0_t33:
        HFMA2 R16, R16, R15, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t35, c0_j36
        OR R15, R14, R14
        BRA   c0_j36, c0_j36
c0_t35:
        @!P1 HMUL2 R16, R19, R12
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t37, c0_j38
        MOVI R18, 0x00000000
        BRA   c0_j38, c0_j38
c0_t37:
        IMAX.U R16, R21, R20
        DFMA R16, R18, R14, R12
c0_j38:
        FADD R19, R20, R21
c0_j36:
        @P1 HMUL2 R16, R17, R21
c0_j34:
        @P3 IMUL R20, R17, R14
c0_j32:
        FFMA R21, R19, R14, R20
c0_j30:
        DADD R18, R20, R14
c0_j28:
        MOVI R12, 0xb35dc66a
c0_j26:
        FMUL R19, R12, R18
c0_j24:
        @P1 DFMA R16, R20, R20, R16
c0_j22:
        ST.S  [R4+320], R16
        BAR   7, 0
        LD.S  R18, [R4+320]
        BAR   0, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t39, c0_j40
        FMIN R19, R21, R14
        BRA   c0_j40, c0_j40
c0_t39:
        MOVI R21, 0xfac0fd18
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t41, c0_j42
        MOV R17, R13
        BRA   c0_j42, c0_j42
c0_t41:
        @P1 IMIN.U R17, R17, R16
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t43, c0_j44
        IMAD R16, R20, R14, R15
        BRA   c0_j44, c0_j44
c0_t43:
        MUFU.SQRT R16, R21
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t45, c0_j46
        IMIN R15, R13, R15
        BRA   c0_j46, c0_j46
c0_t45:
        FMAX R12, R14, R14
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t47, c0_j48
        XOR R17, R12, R20
        BRA   c0_j48, c0_j48
c0_t47:
        IMUL R16, R16, R21
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t49, c0_j50
        @P1 FMIN R18, R20, R19
        BRA   c0_j50, c0_j50
c0_t49:
        IMIN R18, R20, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t51, c0_j52
        @!P3 DMUL R20, R20, R20
        BRA   c0_j52, c0_j52
c0_t51:
        IMAD R20, R20, R16, R13
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t53, c0_j54
        IMUL R14, R13, R15
        BRA   c0_j54, c0_j54
c0_t53:
        F2I R21, R19
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t55, c0_j56
        IMAD R20, R18, R13, R20
        BRA   c0_j56, c0_j56
c0_t55:
        XOR R20, R20, R16
        @P0 HFMA2 R18, R21, R20, R13
c0_j56:
        @P2 DMUL R14, R14, R12
c0_j54:
        @!P0 FFMA R20, R19, R12, R12
c0_j52:
        FMAX R17, R19, R12
c0_j50:
        HMUL2 R18, R21, R16
c0_j48:
        MOVI R21, 0x7f800000
c0_j46:
        @!P2 F2I.U R16, R18
c0_j44:
        @P3 SHL R20, R20, R21
c0_j42:
        HADD2 R16, R14, R18
c0_j40:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t57, c0_j58
        FMIN R21, R20, R15
        BRA   c0_j58, c0_j58
c0_t57:
        FADD R18, R20, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t59, c0_j60
        MUFU.EX2 R20, R12
        BRA   c0_j60, c0_j60
c0_t59:
        FADD R16, R20, R21
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t61, c0_j62
        DFMA R16, R18, R12, R20
        BRA   c0_j62, c0_j62
c0_t61:
        FADD R21, R17, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t63, c0_j64
        OR R21, R20, R20
        BRA   c0_j64, c0_j64
c0_t63:
        @P1 IMAX.U R21, R19, R21
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t65, c0_j66
        @P0 IMIN R17, R12, R20
        BRA   c0_j66, c0_j66
c0_t65:
        HFMA2 R21, R17, R16, R12
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t67, c0_j68
        IMAD R18, R14, R18, R20
        BRA   c0_j68, c0_j68
c0_t67:
        DADD R16, R18, R14
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t69, c0_j70
        SEL R19, R15, R21, P1
        BRA   c0_j70, c0_j70
c0_t69:
        SEL R18, R16, R21, P3
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t71, c0_j72
        IMIN R18, R21, R15
        BRA   c0_j72, c0_j72
c0_t71:
        DFMA R18, R14, R16, R12
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t73, c0_j74
        @P2 HADD2 R18, R12, R12
        BRA   c0_j74, c0_j74
c0_t73:
        @!P1 ISUB R20, R16, R18
        HMUL2 R21, R20, R15
c0_j74:
        DFMA R18, R20, R18, R16
c0_j72:
        FFMA R21, R13, R17, R18
c0_j70:
        IMAX.U R19, R14, R13
c0_j68:
        HFMA2 R16, R15, R16, R18
c0_j66:
        AND R21, R16, R12
c0_j64:
        HADD2 R17, R19, R20
c0_j62:
        HFMA2 R20, R19, R16, R15
c0_j60:
        HFMA2 R17, R14, R18, R17
c0_j58:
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
        MOVI  R7, 19
        ISETP.GE P0, R1, R7
        MOVI  R7, 21
        ISETP.GE P1, R1, R7
        MOVI  R7, 27
        ISETP.NE P2, R1, R7
        MOVI  R7, 25
        ISETP.GT P3, R1, R7
        AND R21, R14, R19
        ISETP.NE P3, R15, R15
        IMAX.U R26, R26, R14
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c1_l1:
        FADD R27, R21, R12
        FFMA R27, R23, R16, R13
        SEL R23, R18, R26, P2
        AND   R7, R1, R2
        ATOM.G3.MAX R29, [R5+64], R7
        AND   R7, R1, R2
        ATOM.S.AND R29, [R6+0], R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l1, c1_e2
c1_e2:
        ST.S  [R4+1536], R19
        BAR   3, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R29, [R11+1536]
        BAR   4, 0
        AND   R7, R1, R2
        ATOM.G3.MIN.U R24, [R5+32], R7
        HMUL2 R26, R20, R24
        ST.S [R4+1536], R15
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t3, c1_j4
        DFMA R24, R20, R12, R16
        BRA   c1_j4, c1_j4
c1_t3:
        FADD R23, R17, R24
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t5, c1_j6
        FMUL R20, R23, R27
        BRA   c1_j6, c1_j6
c1_t5:
        SEL R20, R29, R21, P0
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t7, c1_j8
        FMAX R26, R26, R16
        BRA   c1_j8, c1_j8
c1_t7:
        HMUL2 R25, R14, R13
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t9, c1_j10
        @!P3 DMUL R22, R26, R16
        BRA   c1_j10, c1_j10
c1_t9:
        DFMA R24, R24, R24, R28
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t11, c1_j12
        DADD R18, R18, R18
        BRA   c1_j12, c1_j12
c1_t11:
        MUFU.LG2 R23, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t13, c1_j14
        @P1 FMUL R21, R14, R21
        BRA   c1_j14, c1_j14
c1_t13:
        DADD R26, R24, R22
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t15, c1_j16
        OR R25, R15, R28
        BRA   c1_j16, c1_j16
c1_t15:
        HMUL2 R24, R20, R14
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t17, c1_j18
        DFMA R26, R24, R12, R26
        BRA   c1_j18, c1_j18
c1_t17:
        HMUL2 R22, R13, R18
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t19, c1_j20
        IMAD R21, R13, R22, R16
        BRA   c1_j20, c1_j20
c1_t19:
        DADD R20, R12, R12
        FMIN R22, R14, R29
c1_j20:
        MOVI R27, 0x7f800000
c1_j18:
        @P2 FFMA R26, R28, R17, R24
c1_j16:
        @P1 HFMA2 R24, R28, R22, R13
c1_j14:
        IMAD R21, R13, R15, R24
c1_j12:
        MOV R25, R27
c1_j10:
        @!P1 IMIN.U R24, R25, R17
c1_j8:
        FMUL R24, R20, R17
c1_j6:
        OR R24, R16, R24
c1_j4:
        ST.S  [R4+512], R18
        BAR   1, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R24, [R11+512]
        BAR   2, 0
        MOVI  R7, 7
        ISETP.GE P2, R1, R7
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t21, c1_j22
        FADD R27, R26, R22
        BRA   c1_j22, c1_j22
c1_t21:
        MOVI R12, 0xffffffff
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t23, c1_j24
        @P1 HMUL2 R22, R13, R25
        BRA   c1_j24, c1_j24
c1_t23:
        FMAX R23, R29, R19
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t25, c1_j26
        IADD R29, R17, R16
        BRA   c1_j26, c1_j26
c1_t25:
        FMAX R26, R26, R13
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t27, c1_j28
        FMAX R26, R14, R14
        BRA   c1_j28, c1_j28
c1_t27:
        SRA R21, R13, R28
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t29, c1_j30
        FADD R20, R24, R24
        BRA   c1_j30, c1_j30
c1_t29:
        HADD2 R21, R19, R14
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t31, c1_j32
        FADD R27, R18, R29
        BRA   c1_j32, c1_j32
c1_t31:
        FMAX R27, R21, R15
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t33, c1_j34
        FMUL R24, R17, R24
        BRA   c1_j34, c1_j34
c1_t33:
        @P0 FADD R23, R23, R27
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t35, c1_j36
        SEL R21, R12, R28, P0
        BRA   c1_j36, c1_j36
c1_t35:
        MUFU.SQRT R29, R17
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t37, c1_j38
        @!P3 DFMA R20, R22, R12, R12
        BRA   c1_j38, c1_j38
c1_t37:
        DFMA R28, R24, R12, R18
        @!P1 IMAD R25, R19, R23, R22
c1_j38:
        @!P1 SRA R20, R18, R12
c1_j36:
        @!P0 IMAX R22, R20, R19
c1_j34:
        DMUL R14, R16, R18
c1_j32:
        MOV R20, R28
c1_j30:
        HMUL2 R25, R20, R22
c1_j28:
        FFMA R29, R21, R18, R13
c1_j26:
        IADD R28, R21, R24
c1_j24:
        IMUL R26, R14, R13
c1_j22:
        ST.S  [R4+0], R29
        BAR   5, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R28, [R11+0]
        BAR   6, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t39, c1_j40
        FMAX R29, R13, R24
        BRA   c1_j40, c1_j40
c1_t39:
        DFMA R16, R12, R18, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t41, c1_j42
        @!P1 IMIN.U R21, R12, R26
        BRA   c1_j42, c1_j42
c1_t41:
        FMIN R27, R27, R21
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t43, c1_j44
        IMAX.U R24, R16, R27
        BRA   c1_j44, c1_j44
c1_t43:
        DADD R20, R26, R16
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t45, c1_j46
        ISUB R22, R17, R22
        BRA   c1_j46, c1_j46
c1_t45:
        FMIN R23, R22, R15
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t47, c1_j48
        ISUB R29, R28, R29
        BRA   c1_j48, c1_j48
c1_t47:
        IMUL R26, R24, R24
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t49, c1_j50
        @!P3 SEL R23, R16, R16, P3
        BRA   c1_j50, c1_j50
c1_t49:
        @!P2 FMUL R26, R22, R27
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t51, c1_j52
        IMAX.U R23, R26, R15
        BRA   c1_j52, c1_j52
c1_t51:
        ISUB R26, R13, R25
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t53, c1_j54
        @!P2 FMAX R16, R18, R17
        BRA   c1_j54, c1_j54
c1_t53:
        IMIN.U R23, R18, R19
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t55, c1_j56
        HMUL2 R20, R20, R14
        BRA   c1_j56, c1_j56
c1_t55:
        DADD R26, R16, R26
        @P3 DFMA R26, R16, R16, R22
c1_j56:
        F2I.U R22, R17
c1_j54:
        @P2 HADD2 R23, R22, R19
c1_j52:
        SEL R23, R22, R29, P1
c1_j50:
        FFMA R24, R19, R25, R22
c1_j48:
        @!P0 FMIN R24, R24, R25
c1_j46:
        MUFU.RCP R20, R14
c1_j44:
        HFMA2 R21, R27, R21, R12
c1_j42:
        FMUL R26, R15, R29
c1_j40:
        AND   R7, R1, R2
        ATOM.S.EXCH R25, [R6+0], R7
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c1_l57:
        @!P0 EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l57, c1_e58
c1_e58:
        @!P2 IMIN R20, R20, R14
        @!P2 IMAX.U R29, R24, R15
        @P1 FMAX R22, R14, R28
        ISETP.LT P1, R12, R19
        MOVI  R7, 20
        ISETP.LE P2, R1, R7
        MOVI  R7, 22
        ISETP.NE P0, R1, R7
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
        EXIT
c2_entry:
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
        MOVI  R7, 1024
        IADD  R6, R5, R7
        FSETP.LT P0, R17, R12
        FSETP.GE P1, R21, R18
        MOVI  R7, 9
        ISETP.GT P2, R1, R7
        MOVI  R7, 26
        ISETP.GT P3, R1, R7
        @!P3 F2I.U R28, R31
        FMUL R32, R28, R28
        @!P3 IADD R15, R15, R19
        MOVI  R7, 29
        ISETP.EQ P3, R1, R7
        IMAD R30, R24, R29, R19
        IMIN R23, R26, R17
        IADD  R42, R12, R12
        HFMA2 R29, R15, R32, R14
        SEL R18, R12, R16, P3
        @P2 DADD R22, R30, R14
        HADD2 R32, R24, R21
        ISETP.EQ.U P0, R19, R12
        FFMA R31, R25, R14, R20
        OR R32, R31, R13
        LD.S R30, [R4+768]
        @!P3 BRA c2_t1, c2_j2
        ATOM.S.ADD R28, [R6+64], R22
        IMIN.U R25, R23, R31
        FMIN R30, R16, R20
        DMUL R12, R18, R20
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c2_l3:
        AND   R7, R1, R2
        ATOM.G3.MAX.U R27, [R5+32], R7
        MOVI  R7, 23
        ISETP.LE P2, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        BRA   c2_j2, c2_j2
c2_t1:
        MOVI  R7, 29
        ISETP.LT P0, R1, R7
        @P1 BRA c2_t5, c2_j6
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c2_l7:
        FMAX R27, R32, R24
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l7, c2_e8
c2_e8:
        LD.G2 R30, [R3+24]
        BRA   c2_j6, c2_j6
c2_t5:
        FSETP.GE P3, R17, R20
        ATOM.G3.XOR R24, [R5+96], R21
        ISUB R24, R13, R29
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t9, c2_j10
        DADD R32, R24, R12
        BRA   c2_j10, c2_j10
c2_t9:
        @P0 FMUL R22, R32, R29
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t11, c2_j12
        I2F R32, R32
        BRA   c2_j12, c2_j12
c2_t11:
        HFMA2 R25, R21, R33, R33
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t13, c2_j14
        DADD R30, R18, R22
        BRA   c2_j14, c2_j14
c2_t13:
        IMAD R32, R29, R33, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t15, c2_j16
        SRA R22, R16, R19
        BRA   c2_j16, c2_j16
c2_t15:
        DFMA R26, R32, R26, R32
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t17, c2_j18
        FMUL R30, R24, R16
        BRA   c2_j18, c2_j18
c2_t17:
        I2F R14, R16
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t19, c2_j20
        FMAX R28, R27, R30
        BRA   c2_j20, c2_j20
c2_t19:
        @!P2 HADD2 R31, R28, R13
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t21, c2_j22
        MOVI R33, 0x7c00fc00
        BRA   c2_j22, c2_j22
c2_t21:
        @P3 SEL R31, R15, R16, P1
        @P2 DADD R32, R22, R22
c2_j22:
        DMUL R32, R26, R28
c2_j20:
        MOVI R26, 0x80000000
c2_j18:
        IMUL R27, R20, R18
c2_j16:
        FMIN R30, R12, R23
c2_j14:
        IMAX.U R23, R13, R21
c2_j12:
        MOVI R26, 0xff800000
c2_j10:
c2_j6:
c2_j2:
        ST.S  [R4+256], R15
        BAR   6, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R22, [R11+256]
        BAR   7, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t23, c2_j24
        SEL R32, R19, R26, P1
        BRA   c2_j24, c2_j24
c2_t23:
        FADD R28, R23, R26
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t25, c2_j26
        MOVI R27, 0x7fffffff
        BRA   c2_j26, c2_j26
c2_t25:
        @!P1 DMUL R32, R28, R22
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t27, c2_j28
        @!P1 XOR R26, R18, R32
        BRA   c2_j28, c2_j28
c2_t27:
        F2I.U R25, R22
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t29, c2_j30
        FADD R32, R19, R13
        BRA   c2_j30, c2_j30
c2_t29:
        IMIN.U R21, R20, R16
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t31, c2_j32
        IMUL R26, R12, R22
        BRA   c2_j32, c2_j32
c2_t31:
        IMAX.U R26, R23, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t33, c2_j34
        DADD R28, R24, R24
        BRA   c2_j34, c2_j34
c2_t33:
        HFMA2 R31, R19, R31, R15
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t35, c2_j36
        @!P1 DADD R30, R18, R24
        BRA   c2_j36, c2_j36
c2_t35:
        @P2 DFMA R22, R12, R18, R32
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t37, c2_j38
        SRA R25, R28, R16
        BRA   c2_j38, c2_j38
c2_t37:
        @P2 F2I.U R29, R16
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t39, c2_j40
        SHL R18, R20, R15
        BRA   c2_j40, c2_j40
c2_t39:
        @P1 DFMA R26, R32, R12, R30
        SEL R29, R21, R30, P1
c2_j40:
        IADD R31, R13, R15
c2_j38:
        @!P1 MOVI R30, 0x3c003c00
c2_j36:
        MUFU.RCP R23, R21
c2_j34:
        @P2 FADD R24, R16, R32
c2_j32:
        MUFU.COS R31, R31
c2_j30:
        HMUL2 R25, R12, R28
c2_j28:
        FMAX R31, R15, R12
c2_j26:
        HMUL2 R22, R12, R26
c2_j24:
        ISETP.NE P1, R16, R20
        HMUL2 R31, R13, R25
        FADD R28, R24, R27
        @!P3 SEL R23, R22, R31, P2
        DFMA R24, R18, R14, R32
        @!P0 SEL R26, R14, R25, P0
        ISUB R27, R20, R32
        ATOM.G3.MIN.U R28, [R5+64], R1
        @!P0 FFMA R30, R25, R24, R32
        @!P0 BRA c2_t41, c2_j42
        DMUL R22, R30, R26
        ISUB R27, R23, R25
        DFMA R26, R22, R22, R22
        ATOM.G3.MIN.U R27, [R5+64], R24
        DFMA R32, R30, R20, R22
        BRA   c2_j42, c2_j42
c2_t41:
        DADD R32, R28, R12
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c2_l43:
        FADD R25, R13, R33
        MOVI  R7, 3
        AND   R9, R15, R7
        IADD  R9, R9, R2
c2_l45:
        HMUL2 R29, R28, R19
        FMUL R20, R15, R21
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l45, c2_e46
c2_e46:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l43, c2_e44
c2_e44:
c2_j42:
        LD.S R24, [R4+768]
        OR R24, R24, R29
        IMIN.U R24, R32, R13
        F2I R22, R20
        ATOM.G3.MIN.U R26, [R5+0], R1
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        FSETP.NE P0, R15, R17
        MOVI  R7, 28
        ISETP.LT P1, R1, R7
        MOVI  R7, 27
        ISETP.GT P2, R1, R7
        MOVI  R7, 12
        ISETP.GE P3, R1, R7
        @P3 DMUL R20, R14, R20
        @!P1 FMIN R16, R19, R14
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c3_l1:
        @P0 FMUL R26, R20, R25
        MOVI  R7, 5
        ISETP.GE P2, R1, R7
        ST.S [R4+1536], R19
        IMAD R24, R18, R22, R27
        FMIN R25, R25, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l1, c3_e2
c3_e2:
        IMAD R24, R23, R22, R27
        ISETP.LE.U P0, R18, R16
        DADD R14, R16, R18
        F2I R20, R16
        @P0 BRA c3_t3, c3_j4
        @P3 LD.G2 R24, [R3+1536]
        BRA   c3_j4, c3_j4
c3_t3:
        FADD R27, R18, R21
        ATOM.G3.AND R22, [R5+64], R23
c3_j4:
        @P3 BRA c3_t5, c3_j6
        BRA   0x7ff0, 0x7ff0
        @!P1 ST.G2 [R3+0], R24
        DADD R12, R18, R18
        SEL R24, R26, R17, P0
        @P3 FMAX R24, R18, R18
        AND   R7, R1, R2
        @!P0 ATOM.G3.AND R24, [R5+0], R7
        FMAX R20, R27, R12
        BRA   c3_j6, c3_j6
c3_t5:
        SEL R20, R14, R21, P2
        @!P3 LD.S R26, [R4+1024]
        IMAD R21, R13, R21, R15
        ST.S [R4+1536], R17
c3_j6:
        FMIN R23, R15, R12
        LD.G2 R24, [R3+0]
        ST.S  [R4+0], R14
        BAR   4, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R25, [R11+0]
        BAR   5, 0
        IMUL R27, R20, R15
        IMAD R21, R18, R23, R22
        I2F R24, R21
        FSETP.NE P3, R15, R19
        @P1 BRA c3_t7, c3_j8
        @!P1 DFMA R22, R22, R12, R26
        ATOM.G3.MIN R27, [R5+32], R24
        MOV R13, R14
        FSETP.GE P3, R13, R16
        @P1 DFMA R24, R26, R18, R16
        MOVI  R7, 10
        ISETP.GT P1, R1, R7
        BRA   c3_j8, c3_j8
c3_t7:
        IMAD R22, R27, R20, R16
        ISUB R25, R18, R25
        @!P1 BRA c3_t9, c3_j10
        FADD R24, R27, R17
        @!P1 HMUL2 R22, R19, R21
        @P2 IMIN R21, R24, R27
        BRA   c3_j10, c3_j10
c3_t9:
        LD.G2 R23, [R3+0]
        @P2 BRA c3_t11, c3_j12
        @P2 HFMA2 R26, R16, R18, R25
        LD.G2 R20, [R3+1536]
        FMAX R23, R25, R18
        DFMA R26, R20, R18, R22
        FSETP.LT P2, R13, R14
        @P0 DFMA R22, R12, R22, R20
        @P3 FADD R21, R19, R12
        BRA   c3_j12, c3_j12
c3_t11:
        ISETP.EQ.U P1, R12, R13
        SEL R27, R21, R13, P0
        FSETP.LT P3, R16, R12
        MOVI R21, 0x00000001
        MOVI R25, 0x80000001
        ISETP.LE P1, R16, R17
        ISETP.LE.U P2, R17, R15
        @!P1 SEL R21, R25, R19, P1
c3_j12:
c3_j10:
c3_j8:
        ST.S  [R4+0], R20
        BAR   1, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R26, [R11+0]
        BAR   2, 128
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t13, c3_j14
        @!P0 HADD2 R16, R18, R13
        BRA   c3_j14, c3_j14
c3_t13:
        @!P3 DADD R18, R12, R16
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t15, c3_j16
        FFMA R20, R19, R18, R14
        BRA   c3_j16, c3_j16
c3_t15:
        @P1 IADD R25, R12, R24
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t17, c3_j18
        FMIN R25, R22, R15
        BRA   c3_j18, c3_j18
c3_t17:
        IMAX.U R27, R16, R13
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t19, c3_j20
        @P1 IMAD R26, R25, R12, R23
        BRA   c3_j20, c3_j20
c3_t19:
        @!P3 DMUL R22, R20, R20
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t21, c3_j22
        SHR R23, R21, R24
        BRA   c3_j22, c3_j22
c3_t21:
        FMUL R27, R21, R13
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t23, c3_j24
        FMIN R22, R22, R27
        BRA   c3_j24, c3_j24
c3_t23:
        SHR R22, R22, R12
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t25, c3_j26
        @P2 MOV R24, R17
        BRA   c3_j26, c3_j26
c3_t25:
        IMIN.U R22, R15, R24
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t27, c3_j28
        IMAX R17, R17, R13
        BRA   c3_j28, c3_j28
c3_t27:
        @P2 DADD R26, R14, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t29, c3_j30
        @P0 FMIN R27, R27, R16
        BRA   c3_j30, c3_j30
c3_t29:
        MOVI R24, 0x80000001
        IMIN R20, R19, R25
c3_j30:
        DFMA R20, R18, R22, R16
c3_j28:
        DMUL R20, R24, R22
c3_j26:
        SHR R18, R17, R19
c3_j24:
        FMIN R23, R24, R24
c3_j22:
        IMAX.U R26, R16, R24
c3_j20:
        DADD R24, R14, R24
c3_j18:
        DADD R22, R24, R14
c3_j16:
        XOR R20, R16, R21
c3_j14:
        SRA R24, R26, R27
        MOVI  R7, 11
        ISETP.LT P0, R1, R7
        OR R24, R25, R16
        FMIN R20, R19, R20
        @P3 HFMA2 R20, R23, R21, R24
        IMIN R22, R15, R17
        IMAD R22, R27, R20, R19
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c3_l31:
        MOVI  R7, 7
        ISETP.NE P3, R1, R7
        @P3 BRA c3_t33, c3_j34
        IMAX R21, R21, R26
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t35, c3_j36
        SEL R21, R22, R21, P0
        BRA   c3_j36, c3_j36
c3_t35:
        FMIN R22, R21, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t37, c3_j38
        FMAX R27, R27, R27
        BRA   c3_j38, c3_j38
c3_t37:
        @!P2 SHL R20, R24, R24
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t39, c3_j40
        FMUL R20, R23, R19
        BRA   c3_j40, c3_j40
c3_t39:
        FMUL R27, R21, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t41, c3_j42
        @!P1 DADD R24, R22, R26
        BRA   c3_j42, c3_j42
c3_t41:
        @!P0 HADD2 R26, R20, R22
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t43, c3_j44
        SHR R25, R22, R15
        BRA   c3_j44, c3_j44
c3_t43:
        IMAX.U R20, R27, R15
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t45, c3_j46
        SEL R22, R14, R14, P1
        BRA   c3_j46, c3_j46
c3_t45:
        IMAD R26, R16, R21, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t47, c3_j48
        IADD R21, R14, R26
        BRA   c3_j48, c3_j48
c3_t47:
        OR R22, R22, R19
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t49, c3_j50
        HFMA2 R22, R16, R17, R26
        BRA   c3_j50, c3_j50
c3_t49:
        HADD2 R22, R18, R12
        @P2 F2I R21, R20
c3_j50:
        @P2 IMAX.U R25, R21, R17
c3_j48:
        FFMA R21, R24, R26, R20
c3_j46:
        F2I.U R17, R18
c3_j44:
        DADD R22, R12, R22
c3_j42:
        FADD R24, R23, R18
c3_j40:
        IMUL R20, R12, R17
c3_j38:
        DMUL R16, R16, R18
c3_j36:
        BRA   c3_j34, c3_j34
c3_t33:
        FMIN R21, R21, R26
c3_j34:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l31, c3_e32
c3_e32:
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
        FSETP.LT P0, R19, R18
        MOVI  R7, 8
        ISETP.GE P1, R1, R7
        MOVI  R7, 21
        ISETP.NE P2, R1, R7
        MOVI  R7, 3
        ISETP.LT P3, R1, R7
        AND R15, R17, R16
        @!P0 DADD R32, R12, R30
        ATOM.G3.CAS R34, [R5+32], R33, R18
        IMAD R21, R22, R17, R14
        FMAX R25, R27, R13
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c4_l1:
        MOVI  R7, 3
        AND   R9, R13, R7
        IADD  R9, R9, R2
c4_l3:
        DFMA R24, R14, R32, R28
        @!P0 ST.G2 [R3+0], R19
        ISETP.EQ.U P2, R14, R22
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c4_l3, c4_e4
c4_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l1, c4_e2
c4_e2:
        DMUL R24, R16, R28
        ST.S  [R4+256], R22
        BAR   0, 0
        LD.S  R27, [R4+256]
        BAR   1, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t5, c4_j6
        FMIN R12, R15, R16
        BRA   c4_j6, c4_j6
c4_t5:
        @P2 IMIN.U R35, R16, R32
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t7, c4_j8
        IMIN R28, R23, R30
        BRA   c4_j8, c4_j8
c4_t7:
        SEL R34, R12, R31, P2
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t9, c4_j10
        @P3 IMIN R28, R32, R31
        BRA   c4_j10, c4_j10
c4_t9:
        DADD R12, R14, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t11, c4_j12
        @P1 FMIN R28, R30, R14
        BRA   c4_j12, c4_j12
c4_t11:
        HADD2 R21, R17, R15
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t13, c4_j14
        FMIN R29, R24, R18
        BRA   c4_j14, c4_j14
c4_t13:
        FMAX R34, R30, R33
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t15, c4_j16
        IADD R24, R27, R21
        BRA   c4_j16, c4_j16
c4_t15:
        @!P2 IMIN R31, R34, R35
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t17, c4_j18
        MUFU.EX2 R34, R27
        BRA   c4_j18, c4_j18
c4_t17:
        MUFU.COS R25, R28
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t19, c4_j20
        DMUL R32, R26, R26
        BRA   c4_j20, c4_j20
c4_t19:
        IMUL R35, R15, R16
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t21, c4_j22
        SHL R33, R33, R24
        BRA   c4_j22, c4_j22
c4_t21:
        DFMA R34, R32, R32, R20
        ST.G1 [R10+0], R2
        FMUL R26, R24, R23
c4_j22:
        FMUL R33, R15, R34
c4_j20:
        XOR R35, R32, R35
c4_j18:
        FADD R29, R27, R30
c4_j16:
        @P0 HMUL2 R30, R31, R29
c4_j14:
        DFMA R26, R12, R14, R16
c4_j12:
        IMIN.U R33, R25, R32
c4_j10:
        FMUL R28, R35, R13
c4_j8:
        HADD2 R30, R17, R18
c4_j6:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t23, c4_j24
        FFMA R31, R30, R19, R34
        BRA   c4_j24, c4_j24
c4_t23:
        @P3 FADD R24, R35, R34
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t25, c4_j26
        ISUB R29, R29, R30
        BRA   c4_j26, c4_j26
c4_t25:
        IMAD R33, R30, R12, R23
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t27, c4_j28
        DFMA R34, R28, R16, R30
        BRA   c4_j28, c4_j28
c4_t27:
        DMUL R24, R22, R22
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t29, c4_j30
        DADD R26, R16, R26
        BRA   c4_j30, c4_j30
c4_t29:
        @P0 IMUL R27, R32, R24
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t31, c4_j32
        FMUL R31, R21, R26
        BRA   c4_j32, c4_j32
c4_t31:
        FMIN R26, R12, R23
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t33, c4_j34
        @P3 DADD R26, R34, R18
        BRA   c4_j34, c4_j34
c4_t33:
        FADD R21, R15, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t35, c4_j36
        DMUL R24, R30, R32
        BRA   c4_j36, c4_j36
c4_t35:
        MOVI R33, 0x80000000
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t37, c4_j38
        @!P3 IADD R33, R22, R27
        BRA   c4_j38, c4_j38
c4_t37:
        @!P1 IMAX R24, R24, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t39, c4_j40
        FMIN R31, R31, R21
        BRA   c4_j40, c4_j40
c4_t39:
        IMAD R24, R35, R14, R32
        @P0 DADD R26, R24, R14
c4_j40:
        MUFU.COS R27, R19
c4_j38:
        DADD R22, R20, R14
c4_j36:
        FMAX R33, R27, R17
c4_j34:
        IMIN R20, R17, R12
c4_j32:
        FFMA R14, R16, R15, R23
c4_j30:
        DADD R32, R28, R20
c4_j28:
        FADD R27, R28, R13
c4_j26:
        HADD2 R32, R21, R31
c4_j24:
        MOVI  R7, 3
        AND   R8, R21, R7
        IADD  R8, R8, R2
c4_l41:
        LD.S R30, [R4+256]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l41, c4_e42
c4_e42:
        MOVI  R7, 20
        ISETP.NE P2, R1, R7
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t43, c4_j44
        ISUB R24, R26, R29
        BRA   c4_j44, c4_j44
c4_t43:
        SRA R33, R31, R25
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t45, c4_j46
        SEL R30, R18, R14, P2
        BRA   c4_j46, c4_j46
c4_t45:
        DFMA R24, R34, R22, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t47, c4_j48
        IMAX.U R27, R28, R33
        BRA   c4_j48, c4_j48
c4_t47:
        DADD R24, R28, R16
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t49, c4_j50
        AND R28, R33, R25
        BRA   c4_j50, c4_j50
c4_t49:
        FMUL R27, R35, R21
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t51, c4_j52
        SEL R32, R26, R25, P2
        BRA   c4_j52, c4_j52
c4_t51:
        IMUL R28, R33, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t53, c4_j54
        IMAX R30, R19, R28
        BRA   c4_j54, c4_j54
c4_t53:
        DFMA R24, R32, R32, R22
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t55, c4_j56
        DADD R34, R16, R34
        BRA   c4_j56, c4_j56
c4_t55:
        FADD R26, R29, R32
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t57, c4_j58
        IMIN.U R35, R15, R27
        BRA   c4_j58, c4_j58
c4_t57:
        @!P3 XOR R20, R18, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t59, c4_j60
        FADD R28, R34, R29
        BRA   c4_j60, c4_j60
c4_t59:
        MOVI R30, 0xe3bc8228
        IMAX.U R24, R15, R22
c4_j60:
        DMUL R24, R22, R30
c4_j58:
        HFMA2 R31, R13, R12, R14
c4_j56:
        @!P1 DADD R30, R32, R24
c4_j54:
        SRA R26, R35, R30
c4_j52:
        ISUB R31, R33, R18
c4_j50:
        @!P2 FFMA R24, R29, R23, R16
c4_j48:
        @P3 SRA R27, R15, R16
c4_j46:
        SHR R24, R20, R22
c4_j44:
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
