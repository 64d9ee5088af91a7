; random kernels, full-compute, seed 1005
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
        MOVI  R7, 25
        ISETP.LT P0, R1, R7
        MOVI  R7, 3
        ISETP.LT P1, R1, R7
        MOVI  R7, 13
        ISETP.NE P2, R1, R7
        MOVI  R7, 24
        ISETP.GE P3, R1, R7
        ATOM.S.MAX.U R32, [R6+0], R1
        IMIN R12, R17, R29
        ISETP.EQ P1, R19, R28
        IMAD R16, R12, R29, R26
        @P0 ST.S [R4+1600], R31
        ST.S [R4+800], R15
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c0_l1:
        ISETP.GT.U P1, R29, R23
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l1, c0_e2
c0_e2:
        MOVI R20, 0x00000000
        AND   R7, R1, R2
        @P2 ATOM.S.MAX R27, [R6+96], R7
        HFMA2 R21, R14, R24, R31
        @P2 FMUL R13, R20, R33
        @!P1 BRA c0_t3, c0_j4
        DADD R22, R14, R14
        LD.S R20, [R4+800]
        MOVI  R7, 28
        ISETP.EQ P2, R1, R7
        SRA R31, R17, R27
        MOVI  R7, 1
        ISETP.GT P2, R1, R7
        ST.S [R4+800], R25
        BRA   c0_j4, c0_j4
c0_t3:
        MUFU.RCP R25, R25
        LD.G2 R20, [R3+800]
        MOVI  R7, 31
        ISETP.LT P2, R1, R7
        ST.S [R4+0], R14
c0_j4:
        ST.S  [R4+800], R16
        BAR   5, 0
        LD.S  R15, [R4+800]
        BAR   6, 0
        ST.G2 [R3+0], R24
        FMAX R16, R16, R18
        @P3 BRA c0_t5, c0_j6
        HMUL2 R30, R31, R24
        @!P0 DFMA R12, R16, R26, R12
        BRA   c0_j6, c0_j6
c0_t5:
        DMUL R28, R14, R20
        MOVI  R7, 8
        ISETP.EQ P2, R1, R7
        ST.G2 [R3+1600], R30
        @!P0 ST.S [R4+0], R16
        SRA R30, R14, R17
        MOVI  R7, 3
        AND   R8, R31, R7
        IADD  R8, R8, R2
c0_l7:
        OR R28, R31, R28
        FMAX R30, R28, R29
        ISETP.NE.U P3, R14, R14
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l7, c0_e8
c0_e8:
c0_j6:
        LD.G2 R30, [R3+2400]
        BRA   0x7ff0, 0x7ff0
        @!P0 IMUL R25, R33, R20
        @P1 HADD2 R30, R22, R27
        @!P2 ST.G2 [R3+0], R31
        ST.S  [R4+0], R19
        BAR   6, 0
        LD.S  R24, [R4+0]
        BAR   7, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t9, c0_j10
        DFMA R30, R26, R14, R18
        BRA   c0_j10, c0_j10
c0_t9:
        F2I.U R26, R31
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t11, c0_j12
        @!P0 DFMA R32, R16, R12, R22
        BRA   c0_j12, c0_j12
c0_t11:
        ISUB R16, R33, R29
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t13, c0_j14
        DADD R28, R30, R30
        BRA   c0_j14, c0_j14
c0_t13:
        SEL R20, R33, R17, P2
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t15, c0_j16
        HADD2 R21, R25, R14
        BRA   c0_j16, c0_j16
c0_t15:
        DADD R12, R20, R30
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t17, c0_j18
        FMAX R20, R15, R20
        BRA   c0_j18, c0_j18
c0_t17:
        FADD R27, R29, R13
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t19, c0_j20
        @!P0 DFMA R24, R20, R30, R30
        BRA   c0_j20, c0_j20
c0_t19:
        FMUL R24, R27, R28
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t21, c0_j22
        SRA R29, R21, R24
        BRA   c0_j22, c0_j22
c0_t21:
        DADD R28, R20, R18
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t23, c0_j24
        @!P1 FFMA R25, R13, R16, R29
        BRA   c0_j24, c0_j24
c0_t23:
        FMAX R26, R16, R20
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t25, c0_j26
        @P0 SEL R13, R29, R22, P2
        BRA   c0_j26, c0_j26
c0_t25:
        MOV R20, R28
        SHL R32, R13, R28
c0_j26:
        SRA R32, R20, R24
c0_j24:
        DADD R12, R30, R28
c0_j22:
        HFMA2 R33, R31, R20, R29
c0_j20:
        @P0 SEL R33, R28, R18, P2
c0_j18:
        DMUL R16, R30, R28
c0_j16:
        F2I.U R28, R20
c0_j14:
        HADD2 R16, R33, R12
c0_j12:
        @P3 IMAX R16, R25, R32
c0_j10:
        HFMA2 R32, R20, R27, R24
        I2F R15, R29
        ISETP.GE.U P0, R20, R14
        LD.G2 R18, [R3+0]
        HADD2 R20, R30, R26
        FSETP.LT P0, R15, R26
        DFMA R26, R12, R30, R24
        HFMA2 R14, R23, R20, R33
        FFMA R32, R27, R14, R15
        IMAX R19, R23, R24
        @!P2 BRA c0_t27, c0_j28
        MOVI R16, 0xffffffff
        MOVI  R7, 14
        ISETP.GT P3, R1, R7
        DFMA R18, R32, R14, R14
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c0_l29:
        F2I R13, R21
        @!P2 FADD R26, R29, R26
        FSETP.NE P0, R14, R12
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l29, c0_e30
c0_e30:
        BRA   c0_j28, c0_j28
c0_t27:
        @!P0 BRA c0_t31, c0_j32
        EXIT
        HMUL2 R21, R21, R25
        @P3 EXIT
        BRA   c0_j32, c0_j32
c0_t31:
        FSETP.NE P2, R24, R31
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l33:
        ST.S [R4+1600], R28
        FMUL R28, R22, R24
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l33, c0_e34
c0_e34:
c0_j32:
c0_j28:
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        MOVI  R7, 11
        ISETP.NE P0, R1, R7
        FSETP.LE P1, R19, R14
        MOVI  R7, 25
        ISETP.GE P2, R1, R7
        MOVI  R7, 2
        ISETP.GE P3, R1, R7
        FADD R13, R13, R15
        @!P3 HMUL2 R17, R19, R23
        ST.G2 [R3+8], R24
        HMUL2 R13, R17, R20
        MOVI  R7, 5
        ISETP.LT P3, R1, R7
        LD.G2 R12, [R3+8]
        @P2 I2F R19, R17
        LD.G2 R15, [R3+4]
        HMUL2 R24, R17, R12
        ISUB R17, R15, R24
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t1, c1_j2
        DMUL R14, R22, R18
        BRA   c1_j2, c1_j2
c1_t1:
        @P3 IMIN.U R21, R17, R24
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t3, c1_j4
        DMUL R12, R18, R12
        BRA   c1_j4, c1_j4
c1_t3:
        IADD R15, R13, R23
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t5, c1_j6
        XOR R17, R15, R23
        BRA   c1_j6, c1_j6
c1_t5:
        @P2 DMUL R14, R20, R22
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t7, c1_j8
        @P1 DADD R24, R22, R20
        BRA   c1_j8, c1_j8
c1_t7:
        DMUL R14, R14, R22
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t9, c1_j10
        SEL R13, R12, R16, P2
        BRA   c1_j10, c1_j10
c1_t9:
        @P1 DADD R24, R22, R18
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t11, c1_j12
        DMUL R20, R24, R16
        BRA   c1_j12, c1_j12
c1_t11:
        FMAX R14, R24, R24
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t13, c1_j14
        @!P3 SEL R15, R19, R23, P3
        BRA   c1_j14, c1_j14
c1_t13:
        HFMA2 R20, R18, R25, R18
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t15, c1_j16
        @!P0 DMUL R24, R22, R12
        BRA   c1_j16, c1_j16
c1_t15:
        HFMA2 R14, R18, R12, R23
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t17, c1_j18
        MOV R21, R16
        BRA   c1_j18, c1_j18
c1_t17:
        FMAX R17, R16, R18
        @!P3 DMUL R24, R14, R14
c1_j18:
        DADD R20, R18, R24
c1_j16:
        FMAX R25, R13, R22
c1_j14:
        MOVI R18, 0x36d5a0de
c1_j12:
        IADD R20, R25, R22
c1_j10:
        @P3 DMUL R12, R16, R18
c1_j8:
        @!P0 HFMA2 R25, R14, R15, R24
c1_j6:
        DADD R14, R18, R24
c1_j4:
        MOV R12, R19
c1_j2:
        ST.S  [R4+0], R22
        BAR   5, 0
        LD.S  R12, [R4+0]
        BAR   6, 0
        DADD R24, R20, R22
        LD.G2 R17, [R3+12]
        FADD R20, R15, R17
        AND   R7, R1, R2
        ATOM.S.CAS R14, [R6+64], R7, R1
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c1_l19:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t21, c1_j22
        FMAX R14, R13, R14
        BRA   c1_j22, c1_j22
c1_t21:
        @P1 IMIN.U R13, R22, R14
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t23, c1_j24
        HADD2 R25, R15, R25
        BRA   c1_j24, c1_j24
c1_t23:
        IMAD R15, R18, R14, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t25, c1_j26
        SEL R17, R21, R13, P0
        BRA   c1_j26, c1_j26
c1_t25:
        I2F.U R19, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t27, c1_j28
        IMAX.U R17, R22, R22
        BRA   c1_j28, c1_j28
c1_t27:
        MUFU.EX2 R18, R19
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t29, c1_j30
        @!P1 SHR R15, R15, R22
        BRA   c1_j30, c1_j30
c1_t29:
        MOV R22, R18
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t31, c1_j32
        FADD R13, R20, R19
        BRA   c1_j32, c1_j32
c1_t31:
        IMAX R24, R20, R19
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t33, c1_j34
        DFMA R16, R12, R16, R14
        BRA   c1_j34, c1_j34
c1_t33:
        FMUL R25, R12, R17
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t35, c1_j36
        ISUB R14, R24, R20
        BRA   c1_j36, c1_j36
c1_t35:
        IMIN.U R21, R12, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t37, c1_j38
        DMUL R14, R12, R14
        BRA   c1_j38, c1_j38
c1_t37:
        @!P3 HFMA2 R23, R18, R19, R24
        FMUL R16, R18, R19
c1_j38:
        DADD R14, R14, R12
c1_j36:
        SEL R13, R17, R22, P2
c1_j34:
        DFMA R16, R18, R24, R18
c1_j32:
        F2I.U R16, R21
c1_j30:
        FMAX R22, R16, R14
c1_j28:
        HMUL2 R20, R14, R22
c1_j26:
        @P2 ISUB R18, R12, R21
c1_j24:
        FFMA R24, R19, R17, R14
c1_j22:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l19, c1_e20
c1_e20:
        ST.S  [R4+800], R22
        BAR   6, 0
        LD.S  R22, [R4+800]
        BAR   7, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t39, c1_j40
        @P2 IADD R17, R16, R14
        BRA   c1_j40, c1_j40
c1_t39:
        DFMA R18, R18, R14, R14
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t41, c1_j42
        FFMA R14, R20, R20, R16
        BRA   c1_j42, c1_j42
c1_t41:
        FMAX R23, R15, R13
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t43, c1_j44
        @!P3 XOR R12, R15, R25
        BRA   c1_j44, c1_j44
c1_t43:
        I2F.U R22, R21
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t45, c1_j46
        F2I R14, R22
        BRA   c1_j46, c1_j46
c1_t45:
        FMAX R17, R23, R20
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t47, c1_j48
        DMUL R16, R20, R24
        BRA   c1_j48, c1_j48
c1_t47:
        IMAX R22, R16, R24
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t49, c1_j50
        SHL R18, R21, R16
        BRA   c1_j50, c1_j50
c1_t49:
        ISUB R18, R15, R19
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t51, c1_j52
        FMUL R23, R22, R16
        BRA   c1_j52, c1_j52
c1_t51:
        IMUL R17, R12, R23
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t53, c1_j54
        @P2 I2F R16, R14
        BRA   c1_j54, c1_j54
c1_t53:
        @!P3 FFMA R22, R14, R15, R15
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t55, c1_j56
        OR R13, R23, R21
        BRA   c1_j56, c1_j56
c1_t55:
        @!P3 IMUL R22, R22, R20
        @P2 SHR R24, R19, R24
c1_j56:
        @!P2 DMUL R20, R12, R16
c1_j54:
        @!P0 SEL R15, R21, R12, P0
c1_j52:
        MUFU.RCP R25, R13
c1_j50:
        @!P3 DFMA R12, R22, R18, R22
c1_j48:
        @!P0 HFMA2 R18, R17, R14, R22
c1_j46:
        FFMA R15, R13, R14, R19
c1_j44:
        FMIN R13, R25, R23
c1_j42:
        FMAX R20, R19, R12
c1_j40:
        @P1 F2I R22, R13
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c1_l57:
        @P0 BRA c1_t59, c1_j60
        MOVI R17, 0x7fffffff
        EXIT
        MOVI  R7, 3
        AND   R9, R24, R7
        IADD  R9, R9, R2
c1_l61:
        FMAX R12, R24, R23
        EXIT
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c1_l61, c1_e62
c1_e62:
        BRA   c1_j60, c1_j60
c1_t59:
        AND R12, R20, R13
        SHL R12, R23, R25
        IMAD R24, R24, R16, R23
        LD.G2 R12, [R3+4]
        FMAX R17, R24, R23
        @P3 SEL R22, R13, R18, P3
c1_j60:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l57, c1_e58
c1_e58:
        MOVI R24, 0x7f800000
        MOVI  R7, 13
        ISETP.EQ P2, R1, R7
        DFMA R24, R16, R24, R12
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t63, c1_j64
        HFMA2 R25, R16, R18, R20
        BRA   c1_j64, c1_j64
c1_t63:
        SHL R20, R22, R22
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t65, c1_j66
        HFMA2 R16, R25, R12, R25
        BRA   c1_j66, c1_j66
c1_t65:
        DADD R22, R20, R22
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t67, c1_j68
        ISUB R21, R12, R23
        BRA   c1_j68, c1_j68
c1_t67:
        I2F R17, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t69, c1_j70
        HFMA2 R21, R15, R12, R12
        BRA   c1_j70, c1_j70
c1_t69:
        DFMA R12, R18, R12, R12
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t71, c1_j72
        IMIN.U R24, R17, R15
        BRA   c1_j72, c1_j72
c1_t71:
        @P3 DADD R18, R24, R12
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t73, c1_j74
        IMIN R18, R16, R24
        BRA   c1_j74, c1_j74
c1_t73:
        FFMA R18, R23, R17, R20
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t75, c1_j76
        @P1 FMIN R16, R12, R17
        BRA   c1_j76, c1_j76
c1_t75:
        DMUL R16, R20, R22
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t77, c1_j78
        FMAX R19, R14, R24
        BRA   c1_j78, c1_j78
c1_t77:
        DADD R24, R24, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t79, c1_j80
        @P3 DMUL R20, R18, R16
        BRA   c1_j80, c1_j80
c1_t79:
        IMAD R12, R13, R19, R19
        DFMA R12, R12, R20, R24
c1_j80:
        OR R12, R21, R19
c1_j78:
        DFMA R14, R24, R14, R20
c1_j76:
        OR R19, R13, R21
c1_j74:
        FMUL R20, R21, R23
c1_j72:
        FMUL R13, R24, R18
c1_j70:
        FMUL R12, R13, R18
c1_j68:
        MOVI R13, 0x7fffffff
c1_j66:
        FMUL R24, R17, R16
c1_j64:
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
        FSETP.NE P0, R22, R16
        MOVI  R7, 25
        ISETP.LT P1, R1, R7
        MOVI  R7, 21
        ISETP.LT P2, R1, R7
        MOVI  R7, 9
        ISETP.NE P3, R1, R7
        @!P0 ISUB R27, R18, R14
        DMUL R24, R24, R26
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t1, c2_j2
        SHL R19, R27, R27
        BRA   c2_j2, c2_j2
c2_t1:
        MOVI R23, 0x3c003c00
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t3, c2_j4
        XOR R26, R15, R14
        BRA   c2_j4, c2_j4
c2_t3:
        @P3 HADD2 R27, R18, R16
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t5, c2_j6
        DMUL R20, R24, R24
        BRA   c2_j6, c2_j6
c2_t5:
        @!P2 ISUB R26, R16, R22
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t7, c2_j8
        DADD R16, R22, R18
        BRA   c2_j8, c2_j8
c2_t7:
        IMUL R15, R12, R24
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t9, c2_j10
        OR R24, R16, R19
        BRA   c2_j10, c2_j10
c2_t9:
        FMIN R13, R25, R21
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t11, c2_j12
        OR R19, R22, R16
        BRA   c2_j12, c2_j12
c2_t11:
        MOVI R22, 0x00000001
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t13, c2_j14
        MOVI R25, 0x00000001
        BRA   c2_j14, c2_j14
c2_t13:
        @!P2 DADD R20, R18, R14
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t15, c2_j16
        @!P3 IMAD R24, R20, R18, R21
        BRA   c2_j16, c2_j16
c2_t15:
        OR R14, R25, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t17, c2_j18
        DMUL R26, R20, R18
        BRA   c2_j18, c2_j18
c2_t17:
        @!P2 MUFU.COS R13, R26
        IADD R27, R16, R17
c2_j18:
        IMAD R14, R23, R21, R16
c2_j16:
        MUFU.LG2 R13, R17
c2_j14:
        IADD R27, R12, R13
c2_j12:
        @!P3 OR R22, R19, R27
c2_j10:
        HFMA2 R19, R16, R25, R15
c2_j8:
        DFMA R16, R12, R18, R22
c2_j6:
        @P0 FMIN R26, R21, R15
c2_j4:
        FMAX R19, R19, R16
c2_j2:
        ST.S  [R4+384], R22
        BAR   5, 0
        LD.S  R15, [R4+384]
        BAR   6, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t19, c2_j20
        DFMA R24, R26, R20, R16
        BRA   c2_j20, c2_j20
c2_t19:
        HFMA2 R14, R22, R12, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t21, c2_j22
        IMAD R27, R12, R18, R22
        BRA   c2_j22, c2_j22
c2_t21:
        IMAX R22, R12, R12
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t23, c2_j24
        DMUL R26, R26, R26
        BRA   c2_j24, c2_j24
c2_t23:
        DFMA R24, R24, R26, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t25, c2_j26
        DFMA R20, R20, R22, R16
        BRA   c2_j26, c2_j26
c2_t25:
        MUFU.LG2 R17, R24
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t27, c2_j28
        XOR R20, R14, R23
        BRA   c2_j28, c2_j28
c2_t27:
        @!P3 F2I.U R22, R15
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t29, c2_j30
        IMAX.U R16, R24, R27
        BRA   c2_j30, c2_j30
c2_t29:
        @P2 HADD2 R17, R27, R22
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t31, c2_j32
        F2I R22, R26
        BRA   c2_j32, c2_j32
c2_t31:
        IMUL R24, R16, R13
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t33, c2_j34
        @P0 SEL R24, R12, R13, P2
        BRA   c2_j34, c2_j34
c2_t33:
        DADD R18, R24, R20
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t35, c2_j36
        FADD R21, R26, R19
        BRA   c2_j36, c2_j36
c2_t35:
        FMUL R25, R24, R17
        AND R22, R27, R24
c2_j36:
        FMIN R26, R27, R16
c2_j34:
        SHL R21, R21, R18
c2_j32:
        @!P3 FMAX R14, R20, R14
c2_j30:
        IMIN.U R12, R17, R23
c2_j28:
        IADD R15, R18, R23
c2_j26:
        SHR R27, R26, R14
c2_j24:
        HADD2 R25, R13, R12
c2_j22:
        @!P1 FFMA R20, R23, R23, R23
c2_j20:
        ST.S [R4+0], R12
        HMUL2 R18, R18, R26
        ST.G2 [R3+256], R25
        HADD2 R20, R17, R27
        MOVI  R7, 14
        ISETP.LE P3, R1, R7
        @P0 DADD R16, R18, R14
        F2I.U R19, R25
        FMAX R18, R17, R14
        HFMA2 R27, R16, R24, R27
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t37, c2_j38
        DFMA R24, R24, R12, R14
        BRA   c2_j38, c2_j38
c2_t37:
        FADD R14, R17, R19
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t39, c2_j40
        IADD R14, R26, R22
        BRA   c2_j40, c2_j40
c2_t39:
        FMIN R20, R25, R21
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t41, c2_j42
        @!P3 FFMA R17, R27, R22, R21
        BRA   c2_j42, c2_j42
c2_t41:
        IMAD R14, R25, R17, R19
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t43, c2_j44
        SHL R26, R27, R13
        BRA   c2_j44, c2_j44
c2_t43:
        SHL R18, R15, R16
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t45, c2_j46
        MOV R13, R12
        BRA   c2_j46, c2_j46
c2_t45:
        HFMA2 R12, R13, R26, R22
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t47, c2_j48
        DFMA R16, R20, R14, R20
        BRA   c2_j48, c2_j48
c2_t47:
        @P0 F2I R15, R21
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t49, c2_j50
        HMUL2 R23, R22, R20
        BRA   c2_j50, c2_j50
c2_t49:
        @!P1 IMIN.U R21, R15, R14
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t51, c2_j52
        @P3 IMIN R15, R24, R19
        BRA   c2_j52, c2_j52
c2_t51:
        HADD2 R19, R16, R17
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t53, c2_j54
        HADD2 R24, R18, R20
        BRA   c2_j54, c2_j54
c2_t53:
        DADD R14, R24, R20
        FADD R16, R12, R23
c2_j54:
        DADD R26, R26, R18
c2_j52:
        FMAX R27, R25, R25
c2_j50:
        HFMA2 R18, R25, R23, R17
c2_j48:
        MOVI R15, 0xffffffff
c2_j46:
        IMIN R12, R20, R23
c2_j44:
        SHR R13, R12, R19
c2_j42:
        DMUL R22, R14, R22
c2_j40:
        DFMA R26, R14, R18, R12
c2_j38:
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
        EXIT
c3_entry:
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
        FSETP.LT P0, R19, R15
        FSETP.EQ P1, R16, R16
        FSETP.LE P2, R19, R13
        MOVI  R7, 13
        ISETP.GE P3, R1, R7
        @P1 BRA c3_t1, c3_j2
        @!P0 HADD2 R15, R17, R14
        LD.G2 R15, [R3+640]
        @!P3 ST.G2 [R3+0], R18
        @P0 BRA c3_t3, c3_j4
        FMIN R16, R16, R17
        @!P3 DFMA R18, R16, R18, R16
        BRA   c3_j4, c3_j4
c3_t3:
        @P3 LD.G2 R12, [R3+1280]
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l5:
        @!P1 HMUL2 R17, R19, R15
        DADD R18, R18, R14
        IMIN R12, R18, R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l5, c3_e6
c3_e6:
c3_j4:
        BRA   c3_j2, c3_j2
c3_t1:
        @P2 BRA c3_t7, c3_j8
        LD.G2 R17, [R3+1280]
        @P0 LD.S R19, [R4+0]
        @!P3 FMAX R15, R17, R13
        AND   R7, R1, R2
        @P3 ATOM.S.OR R16, [R6+96], R7
        @!P2 BRA c3_t9, c3_j10
        @P3 SEL R14, R15, R13, P1
        ISETP.EQ P1, R19, R14
        OR R14, R13, R15
        FFMA R19, R19, R14, R16
        BRA   c3_j10, c3_j10
c3_t9:
        ST.S [R4+0], R15
c3_j10:
        BRA   c3_j8, c3_j8
c3_t7:
        @P3 IADD R17, R15, R12
c3_j8:
c3_j2:
        ST.S  [R4+256], R14
        BAR   3, 32
        LD.S  R17, [R4+256]
        BAR   4, 32
        @P2 FMUL R14, R12, R16
        FMUL R18, R17, R15
        @P2 LD.G2 R18, [R3+0]
        IMIN.U R18, R17, R17
        IMAD R15, R18, R17, R16
        DMUL R14, R12, R16
        DFMA R16, R12, R14, R18
        FFMA R16, R14, R16, R18
        IMAX.U R12, R18, R16
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t11, c3_j12
        IMIN R13, R15, R17
        BRA   c3_j12, c3_j12
c3_t11:
        IMIN R16, R19, R14
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t13, c3_j14
        DADD R14, R12, R14
        BRA   c3_j14, c3_j14
c3_t13:
        DMUL R12, R16, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t15, c3_j16
        DMUL R18, R12, R16
        BRA   c3_j16, c3_j16
c3_t15:
        DADD R16, R14, R18
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t17, c3_j18
        FADD R12, R14, R17
        BRA   c3_j18, c3_j18
c3_t17:
        DADD R14, R12, R18
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t19, c3_j20
        FMAX R19, R15, R14
        BRA   c3_j20, c3_j20
c3_t19:
        DMUL R16, R12, R16
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t21, c3_j22
        FADD R12, R13, R13
        BRA   c3_j22, c3_j22
c3_t21:
        HFMA2 R16, R14, R13, R12
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t23, c3_j24
        @!P0 SHR R14, R14, R19
        BRA   c3_j24, c3_j24
c3_t23:
        FMAX R13, R18, R17
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t25, c3_j26
        FMUL R13, R14, R15
        BRA   c3_j26, c3_j26
c3_t25:
        HADD2 R19, R15, R12
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t27, c3_j28
        F2I R14, R17
        BRA   c3_j28, c3_j28
c3_t27:
        DMUL R16, R18, R12
        @!P0 DFMA R14, R16, R16, R12
c3_j28:
        DFMA R12, R16, R12, R14
c3_j26:
        @!P1 MUFU.RCP R18, R18
c3_j24:
        DMUL R16, R18, R14
c3_j22:
        DADD R12, R12, R18
c3_j20:
        AND R18, R13, R15
c3_j18:
        FFMA R14, R14, R18, R17
c3_j16:
        MOVI R12, 0x00000001
c3_j14:
        DADD R18, R12, R12
c3_j12:
        ST.S  [R4+128], R17
        BAR   7, 0
        LD.S  R15, [R4+128]
        BAR   0, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t29, c3_j30
        HADD2 R13, R13, R17
        BRA   c3_j30, c3_j30
c3_t29:
        IMIN.U R14, R14, R16
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t31, c3_j32
        IADD R17, R17, R15
        BRA   c3_j32, c3_j32
c3_t31:
        HMUL2 R15, R16, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t33, c3_j34
        DMUL R18, R12, R12
        BRA   c3_j34, c3_j34
c3_t33:
        @P1 FMIN R18, R15, R15
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t35, c3_j36
        @!P2 SRA R19, R12, R13
        BRA   c3_j36, c3_j36
c3_t35:
        @!P0 FMUL R18, R12, R12
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t37, c3_j38
        @P1 HADD2 R18, R16, R19
        BRA   c3_j38, c3_j38
c3_t37:
        AND R13, R14, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t39, c3_j40
        @!P1 DADD R16, R14, R18
        BRA   c3_j40, c3_j40
c3_t39:
        OR R15, R14, R15
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t41, c3_j42
        IMUL R12, R16, R14
        BRA   c3_j42, c3_j42
c3_t41:
        FMUL R18, R14, R17
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t43, c3_j44
        SRA R16, R19, R13
        BRA   c3_j44, c3_j44
c3_t43:
        HFMA2 R17, R17, R15, R17
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t45, c3_j46
        IMUL R12, R16, R15
        BRA   c3_j46, c3_j46
c3_t45:
        AND R17, R14, R19
        I2F R15, R18
c3_j46:
        @!P3 DFMA R12, R12, R14, R14
c3_j44:
        @P1 DADD R14, R16, R14
c3_j42:
        @P3 SHL R16, R14, R19
c3_j40:
        MOVI R15, 0x00000001
c3_j38:
        @!P0 DMUL R14, R14, R18
c3_j36:
        FMIN R19, R17, R13
c3_j34:
        DMUL R16, R18, R12
c3_j32:
        MUFU.SQRT R12, R17
c3_j30:
        ST.S [R4+256], R17
        @!P2 LD.G2 R19, [R3+0]
        ST.G2 [R3+1920], R12
        DADD R18, R16, R14
        @P2 MOVI R18, 0x00000000
        @P1 AND R13, R16, R12
        @P0 BRA c3_t47, c3_j48
        MOVI  R7, 21
        ISETP.NE P3, R1, R7
        AND R18, R14, R15
        @P1 DFMA R16, R16, R12, R18
        BRA   c3_j48, c3_j48
c3_t47:
        MOVI  R7, 30
        ISETP.LT P2, R1, R7
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c3_l49:
        MOVI  R7, 3
        AND   R9, R16, R7
        IADD  R9, R9, R2
c3_l51:
        EXIT
        MUFU.RCP R12, R15
        @!P2 EXIT
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c3_l51, c3_e52
c3_e52:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l49, c3_e50
c3_e50:
c3_j48:
        LD.G2 R14, [R3+1920]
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
        EXIT
