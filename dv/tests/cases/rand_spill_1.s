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
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t3, c0_j4
        IMIN R17, R15, R12
        BRA   c0_j4, c0_j4
c0_t3:
        OR R16, R18, R20
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t5, c0_j6
        ISUB R17, R18, R21
        BRA   c0_j6, c0_j6
c0_t5:
        SEL R12, R16, R18, P1
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t7, c0_j8
        @P0 DFMA R20, R14, R18, R14
        BRA   c0_j8, c0_j8
c0_t7:
        IMAD R17, R17, R15, R17
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t9, c0_j10
        HADD2 R21, R18, R14
        BRA   c0_j10, c0_j10
c0_t9:
        HMUL2 R12, R15, R19
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t11, c0_j12
        FMAX R15, R16, R16
        BRA   c0_j12, c0_j12
c0_t11:
        @!P3 FMUL R16, R17, R13
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t13, c0_j14
        MOV R14, R19
        BRA   c0_j14, c0_j14
c0_t13:
        DADD R18, R12, R16
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t15, c0_j16
        F2I R20, R12
        BRA   c0_j16, c0_j16
c0_t15:
        SHR R13, R16, R19
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t17, c0_j18
        DADD R20, R14, R20
        BRA   c0_j18, c0_j18
c0_t17:
        @P3 DADD R18, R20, R20
        SEL R14, R20, R12, P3
c0_j18:
        FMUL R17, R21, R12
c0_j16:
        @!P1 IMAX.U R13, R15, R18
c0_j14:
        @!P2 HMUL2 R19, R19, R12
c0_j12:
        DMUL R18, R18, R16
c0_j10:
        DFMA R18, R18, R20, R16
c0_j8:
        FADD R20, R15, R19
c0_j6:
        @P0 DMUL R16, R16, R18
c0_j4:
        BRA   c0_j2, c0_j2
c0_t1:
        ISETP.EQ.U P3, R18, R21
        ST.S [R4+256], R14
c0_j2:
        ST.S  [R4+384], R20
        BAR   6, 32
        LD.S  R13, [R4+384]
        BAR   7, 32
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t19, c0_j20
        HFMA2 R18, R12, R18, R14
        BRA   c0_j20, c0_j20
c0_t19:
        @P2 MUFU.SIN R13, R16
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t21, c0_j22
        IMAD R13, R12, R16, R12
        BRA   c0_j22, c0_j22
c0_t21:
        SHL R14, R20, R15
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t23, c0_j24
        OR R13, R15, R20
        BRA   c0_j24, c0_j24
c0_t23:
        HMUL2 R19, R13, R12
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t25, c0_j26
        @!P2 MOV R16, R14
        BRA   c0_j26, c0_j26
c0_t25:
        IMUL R16, R17, R18
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t27, c0_j28
        FADD R17, R14, R16
        BRA   c0_j28, c0_j28
c0_t27:
        IMAX R20, R17, R20
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t29, c0_j30
        @P3 IMAX R18, R18, R13
        BRA   c0_j30, c0_j30
c0_t29:
        HADD2 R19, R19, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t31, c0_j32
        @!P2 DMUL R20, R16, R12
        BRA   c0_j32, c0_j32
c0_t31:
        @P3 DFMA R16, R16, R14, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t33, c0_j34
        HADD2 R21, R21, R20
        BRA   c0_j34, c0_j34
c0_t33:
        DFMA R20, R16, R16, R12
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t35, c0_j36
        MOVI R14, 0x7fc00000
        BRA   c0_j36, c0_j36
c0_t35:
        IMAX R15, R21, R12
        @P2 DADD R12, R12, R14
c0_j36:
        MOVI R20, 0xfb54ba6c
c0_j34:
        @P0 IMAD R19, R14, R18, R16
c0_j32:
        @P2 SRA R17, R14, R21
c0_j30:
        FFMA R20, R19, R16, R13
c0_j28:
        XOR R20, R15, R13
c0_j26:
        @!P0 IMAD R17, R18, R21, R12
c0_j24:
        DADD R20, R16, R18
c0_j22:
        @!P0 HFMA2 R14, R16, R19, R20
c0_j20:
        DADD R14, R12, R16
        @P3 ST.S [R4+384], R12
        F2I.U R13, R19
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t37, c0_j38
        @P3 IMAX R17, R17, R15
        BRA   c0_j38, c0_j38
c0_t37:
        @!P0 FMIN R12, R17, R20
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t39, c0_j40
        DFMA R18, R14, R18, R16
        BRA   c0_j40, c0_j40
c0_t39:
        @P3 MOVI R18, 0x3c003c00
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t41, c0_j42
        @!P2 HADD2 R20, R17, R19
        BRA   c0_j42, c0_j42
c0_t41:
        MOVI R19, 0x7fffffff
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t43, c0_j44
        @P2 SHR R14, R18, R12
        BRA   c0_j44, c0_j44
c0_t43:
        FFMA R16, R18, R19, R13
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t45, c0_j46
        @!P2 SRA R20, R14, R15
        BRA   c0_j46, c0_j46
c0_t45:
        SRA R12, R19, R15
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t47, c0_j48
        IMAX.U R14, R12, R21
        BRA   c0_j48, c0_j48
c0_t47:
        SEL R17, R12, R16, P3
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t49, c0_j50
        @!P0 XOR R21, R17, R15
        BRA   c0_j50, c0_j50
c0_t49:
        MOV R20, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t51, c0_j52
        FADD R20, R15, R17
        BRA   c0_j52, c0_j52
c0_t51:
        @P2 DADD R16, R20, R16
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t53, c0_j54
        OR R17, R21, R17
        BRA   c0_j54, c0_j54
c0_t53:
        IMIN R21, R13, R14
        @P3 IMIN.U R17, R12, R14
c0_j54:
        @P3 DMUL R12, R20, R16
c0_j52:
        IADD R21, R20, R17
c0_j50:
        HFMA2 R15, R13, R20, R14
c0_j48:
        HMUL2 R21, R16, R18
c0_j46:
        MOVI R15, 0x3c003c00
c0_j44:
        @!P2 MOV R19, R17
c0_j42:
        DFMA R18, R20, R20, R20
c0_j40:
        HMUL2 R16, R17, R12
c0_j38:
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        MOVI  R7, 24
        ISETP.NE P0, R1, R7
        FSETP.GT P1, R28, R16
        MOVI  R7, 30
        ISETP.GE P2, R1, R7
        MOVI  R7, 29
        ISETP.GT P3, R1, R7
        @!P0 BRA c1_t1, c1_j2
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t3, c1_j4
        @P3 DMUL R28, R26, R22
        BRA   c1_j4, c1_j4
c1_t3:
        DMUL R12, R20, R14
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t5, c1_j6
        FFMA R16, R28, R15, R20
        BRA   c1_j6, c1_j6
c1_t5:
        FADD R15, R19, R26
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t7, c1_j8
        @P2 IMAD R22, R14, R16, R13
        BRA   c1_j8, c1_j8
c1_t7:
        FFMA R28, R26, R29, R17
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t9, c1_j10
        HMUL2 R27, R28, R21
        BRA   c1_j10, c1_j10
c1_t9:
        FMIN R12, R14, R19
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t11, c1_j12
        SRA R15, R14, R17
        BRA   c1_j12, c1_j12
c1_t11:
        FMAX R15, R29, R24
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t13, c1_j14
        DMUL R14, R16, R14
        BRA   c1_j14, c1_j14
c1_t13:
        FADD R22, R27, R20
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t15, c1_j16
        IMAD R19, R22, R27, R27
        BRA   c1_j16, c1_j16
c1_t15:
        DFMA R24, R28, R26, R14
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t17, c1_j18
        IMUL R14, R13, R15
        BRA   c1_j18, c1_j18
c1_t17:
        HMUL2 R16, R21, R15
        FADD R23, R18, R21
c1_j18:
        DADD R14, R14, R28
c1_j16:
        DFMA R28, R16, R26, R12
c1_j14:
        I2F.U R23, R24
c1_j12:
        IMIN.U R18, R29, R14
c1_j10:
        @!P1 IMAX.U R13, R23, R24
c1_j8:
        IMAX.U R12, R28, R13
c1_j6:
        FFMA R21, R17, R16, R25
c1_j4:
        BRA   c1_j2, c1_j2
c1_t1:
        @P1 HFMA2 R23, R12, R27, R16
        FSETP.EQ P2, R28, R29
        FSETP.LT P0, R23, R27
        FMIN R28, R25, R25
        FSETP.EQ P3, R21, R26
c1_j2:
        ST.S  [R4+128], R12
        BAR   1, 0
        LD.S  R14, [R4+128]
        BAR   2, 0
        MOVI  R7, 3
        AND   R8, R28, R7
        IADD  R8, R8, R2
c1_l19:
        ST.G2 [R3+8], R16
        MOVI  R7, 9
        ISETP.LT P1, R1, R7
        FADD R17, R28, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l19, c1_e20
c1_e20:
        MOVI  R7, 13
        ISETP.GE P0, R1, R7
        ST.S  [R4+384], R12
        BAR   6, 0
        LD.S  R20, [R4+384]
        BAR   7, 0
        ST.S [R4+256], R26
        @P0 SHR R15, R21, R21
        IADD  R30, R12, R12
        LD.G2 R25, [R3+0]
        MUFU.RCP R13, R27
        FSETP.LT P1, R24, R15
        @P3 AND R19, R17, R28
        FMUL R22, R26, R20
        HADD2 R14, R20, R16
        @P0 HMUL2 R17, R21, R27
        ST.S  [R4+256], R19
        BAR   7, 0
        LD.S  R24, [R4+256]
        BAR   0, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t21, c1_j22
        @!P2 DMUL R18, R14, R26
        BRA   c1_j22, c1_j22
c1_t21:
        FMAX R24, R21, R22
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t23, c1_j24
        @P3 DFMA R22, R26, R20, R14
        BRA   c1_j24, c1_j24
c1_t23:
        @!P3 SEL R15, R22, R23, P0
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t25, c1_j26
        FFMA R17, R23, R25, R14
        BRA   c1_j26, c1_j26
c1_t25:
        MUFU.COS R23, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t27, c1_j28
        SEL R25, R19, R15, P1
        BRA   c1_j28, c1_j28
c1_t27:
        FADD R16, R21, R15
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t29, c1_j30
        @P1 FMIN R23, R27, R23
        BRA   c1_j30, c1_j30
c1_t29:
        @!P1 FADD R28, R21, R18
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t31, c1_j32
        @!P2 HMUL2 R29, R13, R29
        BRA   c1_j32, c1_j32
c1_t31:
        ISUB R17, R29, R25
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t33, c1_j34
        OR R15, R19, R20
        BRA   c1_j34, c1_j34
c1_t33:
        FMUL R14, R14, R24
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t35, c1_j36
        @P3 DFMA R22, R12, R16, R16
        BRA   c1_j36, c1_j36
c1_t35:
        F2I R27, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t37, c1_j38
        DADD R26, R18, R24
        BRA   c1_j38, c1_j38
c1_t37:
        HADD2 R21, R25, R23
        HADD2 R17, R22, R28
c1_j38:
        FMUL R20, R21, R21
c1_j36:
        DFMA R26, R18, R22, R28
c1_j34:
        I2F.U R26, R20
c1_j32:
        FMAX R12, R14, R22
c1_j30:
        OR R13, R23, R23
c1_j28:
        @!P3 IMAD R20, R12, R21, R24
c1_j26:
        DMUL R28, R26, R14
c1_j24:
        DADD R18, R22, R24
c1_j22:
        ISETP.LT P2, R28, R17
        @!P0 FFMA R22, R14, R25, R12
        @!P2 HMUL2 R16, R14, R23
        MOVI  R7, 3
        AND   R8, R26, R7
        IADD  R8, R8, R2
c1_l39:
        FADD R13, R29, R17
        MOVI  R7, 13
        ISETP.EQ P1, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l39, c1_e40
c1_e40:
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
        FSETP.LT P0, R21, R18
        MOVI  R7, 28
        ISETP.NE P1, R1, R7
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        MOVI  R7, 19
        ISETP.GE P3, R1, R7
        SRA R17, R16, R18
        FADD R22, R16, R13
        DADD R12, R12, R16
        IMAX.U R17, R21, R25
        @P2 HADD2 R20, R23, R21
        MOVI  R7, 8
        ISETP.LE P0, R1, R7
        FMIN R23, R17, R24
        FADD R22, R13, R19
        SEL R21, R24, R16, P0
        DMUL R12, R16, R18
        DFMA R16, R20, R18, R18
        @P1 BRA c2_t1, c2_j2
        @P3 ST.G2 [R3+0], R24
        MOVI  R7, 16
        ISETP.LE P2, R1, R7
        BRA   c2_j2, c2_j2
c2_t1:
        @P2 FADD R20, R16, R23
        MOVI  R7, 12
        ISETP.GT P1, R1, R7
        FSETP.LT P2, R19, R14
c2_j2:
        SRA R20, R17, R12
        ISETP.LE.U P3, R24, R25
        FMIN R22, R17, R13
        ST.S  [R4+128], R18
        BAR   1, 32
        LD.S  R19, [R4+128]
        BAR   2, 32
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t3, c2_j4
        @!P3 FFMA R23, R22, R21, R21
        BRA   c2_j4, c2_j4
c2_t3:
        FMUL R21, R16, R13
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t5, c2_j6
        SEL R17, R22, R25, P1
        BRA   c2_j6, c2_j6
c2_t5:
        IMAD R18, R19, R16, R13
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t7, c2_j8
        FADD R18, R13, R23
        BRA   c2_j8, c2_j8
c2_t7:
        HFMA2 R15, R17, R25, R21
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t9, c2_j10
        SHL R25, R20, R13
        BRA   c2_j10, c2_j10
c2_t9:
        SHL R22, R12, R18
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t11, c2_j12
        HADD2 R24, R19, R21
        BRA   c2_j12, c2_j12
c2_t11:
        @!P3 I2F.U R20, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t13, c2_j14
        @P0 IADD R12, R23, R13
        BRA   c2_j14, c2_j14
c2_t13:
        @!P1 HADD2 R21, R17, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t15, c2_j16
        SEL R16, R12, R14, P2
        BRA   c2_j16, c2_j16
c2_t15:
        FMAX R21, R12, R12
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t17, c2_j18
        HADD2 R22, R14, R21
        BRA   c2_j18, c2_j18
c2_t17:
        FMAX R17, R22, R17
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t19, c2_j20
        DMUL R24, R14, R12
        BRA   c2_j20, c2_j20
c2_t19:
        @!P1 SEL R20, R24, R15, P2
        FFMA R16, R18, R20, R25
c2_j20:
        @!P1 SHR R16, R25, R23
c2_j18:
        @P1 DMUL R14, R22, R20
c2_j16:
        @!P2 IMAX R23, R18, R13
c2_j14:
        DADD R22, R24, R12
c2_j12:
        @P0 HADD2 R16, R19, R21
c2_j10:
        DFMA R24, R12, R12, R24
c2_j8:
        IADD R17, R24, R14
c2_j6:
        FMIN R12, R17, R16
c2_j4:
        MUFU.RCP R16, R23
        @!P2 IMAX R24, R12, R24
        IMIN.U R25, R12, R22
        LD.G2 R22, [R3+24]
        MUFU.SQRT R23, R12
        HFMA2 R25, R15, R20, R19
        OR R21, R25, R22
        FMIN R18, R17, R12
        LD.G2 R17, [R3+0]
        ISETP.GT P0, R19, R14
        FMIN R13, R25, R18
        @P3 FADD R20, R24, R17
        @P2 BRA c2_t21, c2_j22
        ST.G2 [R3+0], R19
        ST.G2 [R3+0], R24
        BRA   c2_j22, c2_j22
c2_t21:
        MOVI  R7, 28
        ISETP.LT P2, R1, R7
        FSETP.LE P2, R25, R18
        @!P2 LD.G2 R22, [R3+8]
c2_j22:
        FADD R12, R16, R15
        IMUL R17, R23, R15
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
        EXIT
