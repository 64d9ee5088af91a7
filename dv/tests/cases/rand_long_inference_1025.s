; random kernels, full-inference, seed 1025
c0_entry:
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
        FSETP.LE P0, R21, R20
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        FSETP.GE P2, R14, R28
        MOVI  R7, 18
        ISETP.LT P3, R1, R7
        FADD R24, R12, R23
        FADD R18, R21, R29
        MOVI  R7, 21
        ISETP.GE P0, R1, R7
        SHR R27, R21, R20
        MOVI  R7, 1
        ISETP.GE P2, R1, R7
        @!P0 ST.G2 [R3+0], R19
        IDP4A.SU R24, R12, R31, R28
        IDP4A.SU R15, R19, R13, R17
        ISUB R17, R28, R14
        ST.S [R4+2400], R19
        ST.G2 [R3+1600], R18
        IDP4A R13, R12, R25, R13
        SHL R20, R24, R13
        @!P2 BRA c0_t1, c0_j2
        IDP4A R30, R14, R30, R24
        LD.S R27, [R4+800]
        @!P1 MOV R14, R22
        @!P1 IMIN R18, R31, R30
        IDP4A R13, R22, R25, R20
        IDP4A.SU R25, R13, R30, R22
        IDP4A R19, R24, R20, R29
        BRA   c0_j2, c0_j2
c0_t1:
        @!P2 AND R29, R23, R26
        FMAX R19, R15, R28
        IMAX R30, R22, R14
        @!P0 IMAX.U R30, R23, R27
        HADD2 R24, R31, R21
c0_j2:
        FSETP.NE P0, R28, R25
        @!P0 IDP4A.UU R30, R30, R28, R30
        ST.S  [R4+1600], R27
        BAR   5, 0
        LD.S  R16, [R4+1600]
        BAR   6, 0
        IDP4A.US R22, R17, R23, R13
        @!P0 BRA c0_t3, c0_j4
        @!P0 BRA c0_t5, c0_j6
        ST.G2 [R3+800], R17
        MOVI  R7, 8
        ISETP.LE P1, R1, R7
        IDP4A.US R27, R15, R22, R22
        @P1 BRA c0_t7, c0_j8
        FMIN R22, R19, R14
        ISUB R20, R29, R30
        BRA   c0_j8, c0_j8
c0_t7:
        IDP4A.SU R30, R26, R13, R30
        LD.G2 R21, [R3+0]
        LD.G2 R23, [R3+2400]
        ISETP.LE.U P2, R20, R12
        ST.G2 [R3+0], R29
        MOVI  R7, 18
        ISETP.NE P2, R1, R7
        IMIN R15, R14, R23
        IDP4A.SU R18, R31, R17, R12
c0_j8:
        BRA   c0_j6, c0_j6
c0_t5:
        LD.G2 R24, [R3+1600]
        FMIN R21, R25, R15
        LD.G2 R25, [R3+2400]
        ST.S [R4+0], R14
        @P3 IDP4A.UU R21, R18, R12, R18
        I2F.U R18, R29
        @!P3 LD.G2 R29, [R3+0]
        ISETP.LT.U P3, R19, R25
c0_j6:
        BRA   c0_j4, c0_j4
c0_t3:
        ST.S [R4+2400], R16
        MOV R15, R12
c0_j4:
        ST.S  [R4+2400], R18
        BAR   1, 0
        LD.S  R31, [R4+2400]
        BAR   2, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t9, c0_j10
        IADD R26, R16, R29
        BRA   c0_j10, c0_j10
c0_t9:
        IDP4A.US R22, R19, R13, R22
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t11, c0_j12
        SHR R31, R25, R27
        BRA   c0_j12, c0_j12
c0_t11:
        IMAD R27, R27, R16, R24
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t13, c0_j14
        SEL R24, R26, R21, P3
        BRA   c0_j14, c0_j14
c0_t13:
        FFMA R14, R18, R31, R20
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t15, c0_j16
        IMAX R29, R18, R29
        BRA   c0_j16, c0_j16
c0_t15:
        @P2 SEL R18, R18, R20, P3
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t17, c0_j18
        HFMA2 R19, R12, R15, R24
        BRA   c0_j18, c0_j18
c0_t17:
        @P0 SEL R26, R12, R21, P2
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t19, c0_j20
        MOV R24, R19
        BRA   c0_j20, c0_j20
c0_t19:
        @!P1 IDP4A.SU R20, R22, R26, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t21, c0_j22
        @P0 FMAX R31, R27, R17
        BRA   c0_j22, c0_j22
c0_t21:
        HADD2 R21, R26, R16
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t23, c0_j24
        @!P0 XOR R26, R28, R13
        BRA   c0_j24, c0_j24
c0_t23:
        SHL R28, R25, R21
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t25, c0_j26
        @P2 IMIN.U R17, R26, R31
        BRA   c0_j26, c0_j26
c0_t25:
        SEL R26, R16, R22, P3
        @P2 FMUL R29, R25, R25
c0_j26:
        @P2 SEL R23, R22, R30, P1
c0_j24:
        XOR R28, R20, R19
c0_j22:
        IMIN.U R25, R28, R31
c0_j20:
        @!P2 IMIN R14, R29, R26
c0_j18:
        HMUL2 R19, R22, R12
c0_j16:
        SHR R26, R12, R31
c0_j14:
        IDP4A.UU R25, R24, R31, R27
c0_j12:
        @!P1 FMIN R17, R18, R13
c0_j10:
        ISUB R12, R13, R21
        @!P1 F2I R15, R20
        ST.G2 [R3+0], R14
        MOVI  R7, 8
        ISETP.NE P2, R1, R7
        HMUL2 R19, R20, R17
        IADD R27, R26, R30
        HADD2 R19, R19, R19
        AND R21, R29, R30
        MOVI  R7, 3
        AND   R8, R24, R7
        IADD  R8, R8, R2
c0_l27:
        FSETP.GT P1, R28, R12
        IDP4A.UU R20, R20, R14, R28
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l27, c0_e28
c0_e28:
        @!P2 BRA c0_t29, c0_j30
        FADD R31, R26, R18
        MOVI  R7, 4
        ISETP.GT P3, R1, R7
        BRA   c0_j30, c0_j30
c0_t29:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t31, c0_j32
        I2F.U R12, R16
        BRA   c0_j32, c0_j32
c0_t31:
        HMUL2 R24, R16, R24
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t33, c0_j34
        HFMA2 R28, R14, R19, R13
        BRA   c0_j34, c0_j34
c0_t33:
        IMAX.U R13, R31, R25
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t35, c0_j36
        IMAD R22, R23, R14, R23
        BRA   c0_j36, c0_j36
c0_t35:
        IDP4A.SU R21, R29, R31, R24
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t37, c0_j38
        IMIN.U R18, R28, R15
        BRA   c0_j38, c0_j38
c0_t37:
        IDP4A.UU R19, R14, R23, R18
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t39, c0_j40
        @!P1 XOR R28, R17, R15
        BRA   c0_j40, c0_j40
c0_t39:
        @!P1 SHR R26, R12, R28
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c0_t41, c0_j42
        IADD R17, R21, R24
        BRA   c0_j42, c0_j42
c0_t41:
        IDP4A.UU R24, R30, R26, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c0_t43, c0_j44
        FMAX R15, R18, R30
        BRA   c0_j44, c0_j44
c0_t43:
        FFMA R30, R31, R29, R14
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c0_t45, c0_j46
        @!P1 SHL R13, R30, R14
        BRA   c0_j46, c0_j46
c0_t45:
        FFMA R20, R12, R26, R31
        IMAD R31, R22, R27, R24
c0_j46:
        SRA R30, R27, R29
c0_j44:
        @!P0 IMAX.U R28, R13, R18
c0_j42:
        FMIN R25, R13, R25
c0_j40:
        @!P1 IADD R26, R25, R22
c0_j38:
        @P0 FMIN R12, R15, R16
c0_j36:
        IMIN.U R30, R12, R12
c0_j34:
        MOV R23, R20
c0_j32:
c0_j30:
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
        MOVI  R7, 20
        ISETP.NE P0, R1, R7
        MOVI  R7, 22
        ISETP.LT P1, R1, R7
        FSETP.LT P2, R22, R13
        MOVI  R7, 5
        ISETP.GE P3, R1, R7
        MOVI R19, 0x7fffffff
        ST.S [R4+0], R14
        LD.G2 R23, [R3+8]
        ST.S [R4+768], R24
        MOVI  R7, 10
        ISETP.NE P3, R1, R7
        @!P2 IDP4A.US R19, R17, R24, R15
        AND R18, R16, R22
        @P2 MOV R22, R21
        IDP4A R15, R17, R14, R14
        ISETP.LE P0, R15, R18
        HADD2 R18, R16, R22
        @P1 LD.G2 R19, [R3+24]
        HADD2 R14, R12, R24
        SRA R18, R19, R24
        IMAX.U R17, R15, R22
        @P1 FADD R14, R13, R14
        MOVI  R7, 30
        ISETP.EQ P1, R1, R7
        @P2 BRA c1_t1, c1_j2
        FSETP.EQ P2, R20, R19
        @P3 IDP4A.UU R17, R23, R25, R25
        MOVI  R7, 17
        ISETP.GE P1, R1, R7
        IMAD R19, R25, R13, R25
        AND R13, R21, R17
        SEL R24, R19, R15, P3
        BRA   c1_j2, c1_j2
c1_t1:
        @!P1 ST.G2 [R3+24], R13
        IADD R12, R15, R18
        AND   R7, R1, R2
        ATOM.S.CAS R18, [R6+64], R7, R19
        @P3 I2F.U R17, R15
        IMIN.U R18, R17, R20
        IMUL R23, R21, R13
c1_j2:
        ST.S  [R4+768], R19
        BAR   4, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R21, [R11+768]
        BAR   5, 0
        ISETP.GT P1, R13, R19
        MUFU.COS R25, R25
        FMIN R20, R20, R21
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l3:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t5, c1_j6
        @P0 XOR R20, R24, R12
        BRA   c1_j6, c1_j6
c1_t5:
        @!P3 HFMA2 R20, R18, R21, R20
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t7, c1_j8
        FADD R25, R25, R15
        BRA   c1_j8, c1_j8
c1_t7:
        IDP4A.US R13, R24, R21, R16
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t9, c1_j10
        IMAX R13, R22, R17
        BRA   c1_j10, c1_j10
c1_t9:
        HADD2 R18, R14, R19
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t11, c1_j12
        IDP4A R17, R18, R24, R13
        BRA   c1_j12, c1_j12
c1_t11:
        HFMA2 R22, R24, R21, R13
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t13, c1_j14
        @!P0 ISUB R14, R14, R20
        BRA   c1_j14, c1_j14
c1_t13:
        FADD R13, R24, R19
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t15, c1_j16
        @!P1 MOVI R13, 0x00000001
        BRA   c1_j16, c1_j16
c1_t15:
        IMAX.U R22, R21, R13
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t17, c1_j18
        ISUB R15, R17, R17
        BRA   c1_j18, c1_j18
c1_t17:
        IDP4A R23, R16, R19, R20
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t19, c1_j20
        FFMA R23, R20, R24, R17
        BRA   c1_j20, c1_j20
c1_t19:
        HFMA2 R21, R21, R24, R19
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t21, c1_j22
        SEL R24, R25, R19, P2
        BRA   c1_j22, c1_j22
c1_t21:
        I2F.U R21, R23
        FMUL R23, R16, R24
c1_j22:
        IMAD R19, R14, R17, R14
c1_j20:
        @!P3 F2I R16, R13
c1_j18:
        IDP4A.US R20, R18, R16, R21
c1_j16:
        F2I R21, R15
c1_j14:
        @!P1 MUFU.RCP R13, R12
c1_j12:
        SRA R22, R17, R25
c1_j10:
        IMAD R25, R13, R24, R19
c1_j8:
        FMIN R25, R25, R13
c1_j6:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l3, c1_e4
c1_e4:
        ST.S  [R4+512], R21
        BAR   3, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R23, [R11+512]
        BAR   4, 64
        MOVI  R7, 2
        ISETP.NE P2, R1, R7
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c1_l23:
        @!P2 IDP4A.UU R22, R25, R19, R22
        ISUB R14, R18, R15
        MOVI  R7, 21
        ISETP.LE P0, R1, R7
        @P3 IMAX.U R23, R22, R23
        @!P3 HMUL2 R14, R14, R20
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l23, c1_e24
c1_e24:
        SEL R17, R17, R19, P3
        @!P2 BRA c1_t25, c1_j26
        ST.G2 [R3+8], R15
        FMAX R17, R16, R25
        BRA   c1_j26, c1_j26
c1_t25:
        IMAX R16, R20, R16
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c1_l27:
        MOVI  R7, 18
        ISETP.NE P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l27, c1_e28
c1_e28:
c1_j26:
        @P3 ST.G2 [R3+24], R21
        FMAX R22, R25, R12
        ST.S  [R4+256], R21
        BAR   5, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R20, [R11+256]
        BAR   6, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t29, c1_j30
        SHR R23, R19, R24
        BRA   c1_j30, c1_j30
c1_t29:
        IDP4A.SU R15, R25, R24, R24
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t31, c1_j32
        IMAD R16, R12, R17, R23
        BRA   c1_j32, c1_j32
c1_t31:
        HMUL2 R20, R19, R25
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t33, c1_j34
        HFMA2 R12, R13, R13, R18
        BRA   c1_j34, c1_j34
c1_t33:
        IDP4A.SU R20, R20, R25, R14
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t35, c1_j36
        FMUL R17, R17, R12
        BRA   c1_j36, c1_j36
c1_t35:
        FMIN R17, R20, R17
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t37, c1_j38
        FMIN R25, R12, R17
        BRA   c1_j38, c1_j38
c1_t37:
        IDP4A.UU R21, R12, R21, R17
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t39, c1_j40
        FMIN R12, R14, R22
        BRA   c1_j40, c1_j40
c1_t39:
        HMUL2 R25, R22, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c1_t41, c1_j42
        @!P0 MOVI R12, 0x7fc00000
        BRA   c1_j42, c1_j42
c1_t41:
        IMAX.U R22, R19, R18
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c1_t43, c1_j44
        ISUB R22, R24, R20
        BRA   c1_j44, c1_j44
c1_t43:
        FADD R12, R17, R22
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c1_t45, c1_j46
        MOVI R23, 0xffffffff
        BRA   c1_j46, c1_j46
c1_t45:
        @!P3 FFMA R18, R23, R18, R23
        @P0 FMIN R16, R14, R25
c1_j46:
        @P0 XOR R12, R12, R15
c1_j44:
        IDP4A.UU R14, R13, R25, R12
c1_j42:
        FMAX R23, R25, R12
c1_j40:
        SHR R22, R12, R13
c1_j38:
        FMIN R20, R16, R25
c1_j36:
        IDP4A R15, R25, R21, R17
c1_j34:
        IDP4A.UU R19, R12, R19, R13
c1_j32:
        FMAX R13, R22, R25
c1_j30:
        ST.G2 [R3+24], R18
        FFMA R23, R21, R16, R22
        ST.G2 [R3+8], R15
        IMIN R16, R19, R18
        @!P2 BRA c1_t47, c1_j48
        EXIT
        MOVI  R7, 27
        ISETP.GT P3, R1, R7
        MOVI  R7, 23
        ISETP.GT P2, R1, R7
        ISETP.NE.U P3, R14, R18
        MOVI R21, 0x7f800000
        ST.G2 [R3+8], R20
        @!P2 BRA c1_t49, c1_j50
        EXIT
        ATOM.S.ADD R14, [R6+64], R25
        AND   R7, R1, R2
        ATOM.S.XOR R23, [R6+96], R7
        IDP4A.US R12, R18, R23, R22
        BRA   c1_j50, c1_j50
c1_t49:
        F2I.U R20, R18
        FMAX R19, R15, R24
        IDP4A.UU R14, R16, R14, R16
        @!P1 LD.S R21, [R4+256]
        SEL R17, R22, R12, P1
        @!P1 ST.S [R4+0], R21
        @P2 F2I R12, R24
c1_j50:
        BRA   c1_j48, c1_j48
c1_t47:
        @!P2 BRA c1_t51, c1_j52
        IDP4A.US R24, R20, R17, R20
        MOVI  R7, 3
        AND   R8, R24, R7
        IADD  R8, R8, R2
c1_l53:
        IDP4A.SU R14, R13, R25, R25
        IDP4A R19, R12, R25, R14
        FFMA R12, R20, R17, R16
        FSETP.EQ P2, R21, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l53, c1_e54
c1_e54:
        BRA   c1_j52, c1_j52
c1_t51:
        @P1 LD.G2 R22, [R3+24]
        @!P2 IDP4A R15, R19, R19, R18
        ST.G2 [R3+24], R15
        IDP4A R18, R12, R23, R25
        @P2 BRA c1_t55, c1_j56
        FFMA R15, R23, R12, R25
        BRA   c1_j56, c1_j56
c1_t55:
        ST.G2 [R3+24], R13
        F2I R13, R20
        ST.G2 [R3+8], R15
        @!P1 EXIT
        IMIN R18, R14, R23
        FFMA R17, R23, R19, R16
c1_j56:
c1_j52:
c1_j48:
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
c2_entry:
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
        MOVI  R7, 1536
        IADD  R6, R5, R7
        FSETP.GT P0, R18, R21
        FSETP.GE P1, R26, R12
        MOVI  R7, 23
        ISETP.NE P2, R1, R7
        MOVI  R7, 11
        ISETP.GE P3, R1, R7
        FADD R21, R18, R21
        @!P1 FMAX R21, R16, R20
        FMIN R18, R27, R14
        @!P1 FMIN R17, R29, R18
        @P3 ST.G2 [R3+2304], R23
        IMAD R17, R20, R28, R26
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l1:
        MOVI  R7, 11
        ISETP.LE P1, R1, R7
        MOVI  R7, 3
        AND   R9, R18, R7
        IADD  R9, R9, R2
c2_l3:
        LD.G2 R23, [R3+0]
        F2I R21, R26
        MOVI  R7, 21
        ISETP.LE P2, R1, R7
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l1, c2_e2
c2_e2:
        IDP4A R27, R22, R12, R21
        LD.S R27, [R4+1152]
        IDP4A.SU R23, R16, R20, R18
        MOVI  R7, 5
        ISETP.EQ P2, R1, R7
        MOVI R14, 0x80000000
        IMIN.U R17, R28, R29
        FMIN R17, R29, R24
        ATOM.S.XOR R15, [R6+64], R1
        ST.G2 [R3+0], R28
        F2I.U R24, R26
        ISETP.LT P1, R24, R27
        ISETP.GE P2, R27, R17
        @P0 FFMA R28, R13, R12, R20
        MOVI  R7, 21
        ISETP.LT P1, R1, R7
        MOVI  R7, 30
        ISETP.LE P3, R1, R7
        ST.S  [R4+0], R29
        BAR   1, 0
        LD.S  R19, [R4+0]
        BAR   2, 0
        IMIN.U R14, R15, R15
        MOVI  R7, 3
        AND   R8, R22, R7
        IADD  R8, R8, R2
c2_l5:
        SHL R23, R21, R22
        IDP4A R23, R26, R22, R17
        MOVI  R7, 22
        ISETP.LE P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l5, c2_e6
c2_e6:
        HFMA2 R24, R23, R13, R26
        ISETP.LE P3, R26, R20
        IMIN R20, R26, R20
        @!P0 BRA c2_t7, c2_j8
        IDP4A.UU R20, R25, R12, R27
        IMUL R14, R18, R24
        ST.S [R4+384], R26
        F2I R22, R12
        FMUL R16, R19, R17
        @P2 MUFU.SQRT R12, R26
        BRA   c2_j8, c2_j8
c2_t7:
        IDP4A.SU R26, R24, R22, R18
        LD.G2 R13, [R3+768]
        LD.G2 R13, [R3+1536]
        @!P2 IDP4A.US R16, R13, R29, R18
        @!P1 IMAD R22, R21, R16, R29
        @!P2 BRA c2_t9, c2_j10
        @P3 OR R19, R29, R18
        ISUB R22, R20, R13
        ST.G2 [R3+2304], R23
        IADD R14, R19, R14
        FMAX R16, R29, R21
        @!P1 FMAX R12, R18, R15
        ISETP.GE P0, R29, R13
        LD.G2 R28, [R3+2304]
        BRA   c2_j10, c2_j10
c2_t9:
        IDP4A.SU R27, R17, R24, R24
        MOVI  R7, 1
        ISETP.GE P1, R1, R7
        IDP4A.UU R25, R26, R23, R20
c2_j10:
c2_j8:
        ST.S  [R4+1152], R12
        BAR   3, 96
        LD.S  R24, [R4+1152]
        BAR   4, 96
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t11, c2_j12
        XOR R26, R15, R24
        BRA   c2_j12, c2_j12
c2_t11:
        FFMA R21, R21, R16, R23
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t13, c2_j14
        IMAD R17, R16, R18, R28
        BRA   c2_j14, c2_j14
c2_t13:
        IMAX R28, R29, R18
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t15, c2_j16
        MOVI R28, 0x00000000
        BRA   c2_j16, c2_j16
c2_t15:
        @P1 FMAX R22, R28, R29
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t17, c2_j18
        HFMA2 R29, R25, R19, R17
        BRA   c2_j18, c2_j18
c2_t17:
        ISUB R19, R15, R15
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t19, c2_j20
        SHR R22, R15, R23
        BRA   c2_j20, c2_j20
c2_t19:
        @!P3 HFMA2 R24, R12, R23, R15
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t21, c2_j22
        IMAD R19, R20, R26, R18
        BRA   c2_j22, c2_j22
c2_t21:
        FADD R19, R22, R23
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t23, c2_j24
        @!P0 OR R17, R27, R22
        BRA   c2_j24, c2_j24
c2_t23:
        IMAX.U R20, R23, R21
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t25, c2_j26
        ISUB R29, R16, R12
        BRA   c2_j26, c2_j26
c2_t25:
        HMUL2 R27, R22, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t27, c2_j28
        HFMA2 R23, R25, R16, R25
        BRA   c2_j28, c2_j28
c2_t27:
        OR R13, R16, R27
        FADD R14, R12, R22
c2_j28:
        IDP4A.SU R25, R23, R26, R14
c2_j26:
        @!P3 IDP4A.UU R22, R22, R12, R20
c2_j24:
        XOR R17, R25, R12
c2_j22:
        MUFU.RSQ R27, R14
c2_j20:
        AND R19, R13, R20
c2_j18:
        ISUB R26, R23, R27
c2_j16:
        F2I R29, R22
c2_j14:
        XOR R14, R19, R24
c2_j12:
        MOVI  R7, 21
        ISETP.GE P3, R1, R7
        IMAX.U R28, R18, R15
        @P2 SEL R23, R13, R12, P0
        IMIN.U R12, R17, R14
        @!P0 BRA c2_t29, c2_j30
        IMIN.U R22, R19, R15
        IDP4A.UU R18, R17, R12, R13
        HFMA2 R18, R22, R12, R20
        ATOM.S.MIN R20, [R6+32], R1
        @!P1 ST.S [R4+1152], R14
        @!P1 ST.G2 [R3+1536], R13
        FMIN R27, R12, R19
        @!P1 MOVI R27, 0x80000001
        BRA   c2_j30, c2_j30
c2_t29:
        @P0 FADD R16, R16, R15
        IMIN R27, R14, R14
        IMUL R15, R23, R24
        HMUL2 R13, R19, R27
c2_j30:
        ISETP.LT.U P0, R18, R22
        ST.S [R4+1152], R17
        IDP4A.SU R16, R28, R19, R23
        @!P3 LD.G2 R12, [R3+768]
        IMAD R20, R28, R29, R19
        LD.S R19, [R4+768]
        @P0 BRA c2_t31, c2_j32
        IMAX.U R22, R18, R20
        @P2 HFMA2 R28, R12, R23, R13
        BRA   c2_j32, c2_j32
c2_t31:
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t33, c2_j34
        IMAX R18, R20, R20
        BRA   c2_j34, c2_j34
c2_t33:
        IDP4A.SU R15, R23, R27, R19
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t35, c2_j36
        @!P3 FADD R15, R26, R19
        BRA   c2_j36, c2_j36
c2_t35:
        MUFU.SIN R13, R17
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t37, c2_j38
        IMAD R28, R27, R28, R15
        BRA   c2_j38, c2_j38
c2_t37:
        F2I R14, R13
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t39, c2_j40
        @P2 I2F.U R28, R27
        BRA   c2_j40, c2_j40
c2_t39:
        ISUB R18, R16, R21
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t41, c2_j42
        FMIN R15, R13, R26
        BRA   c2_j42, c2_j42
c2_t41:
        SRA R13, R20, R23
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c2_t43, c2_j44
        IMIN.U R27, R13, R26
        BRA   c2_j44, c2_j44
c2_t43:
        HADD2 R26, R25, R16
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c2_t45, c2_j46
        SHL R29, R22, R13
        BRA   c2_j46, c2_j46
c2_t45:
        IMIN R12, R24, R29
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c2_t47, c2_j48
        SEL R21, R25, R14, P0
        BRA   c2_j48, c2_j48
c2_t47:
        MOV R14, R22
        MOV R26, R13
c2_j48:
        I2F.U R14, R12
c2_j46:
        FFMA R20, R12, R22, R16
c2_j44:
        IMAX.U R21, R28, R19
c2_j42:
        @!P2 IMAD R16, R21, R22, R25
c2_j40:
        @!P0 FFMA R12, R17, R29, R27
c2_j38:
        FFMA R27, R17, R28, R12
c2_j36:
        F2I R15, R28
c2_j34:
c2_j32:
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
        MOVI  R7, 5
        ISETP.NE P0, R1, R7
        MOVI  R7, 14
        ISETP.LT P1, R1, R7
        MOVI  R7, 28
        ISETP.GE P2, R1, R7
        MOVI  R7, 3
        ISETP.GT P3, R1, R7
        FSETP.NE P2, R20, R16
        @!P1 BRA c3_t1, c3_j2
        @!P1 FFMA R18, R18, R12, R29
        @!P0 BRA c3_t3, c3_j4
        ST.G2 [R3+40], R19
        FMUL R28, R22, R17
        MOVI  R7, 7
        ISETP.NE P3, R1, R7
        ISETP.GE.U P3, R12, R29
        FFMA R18, R25, R20, R26
        @!P0 ST.S [R4+384], R27
        SHL R25, R29, R18
        BRA   c3_j4, c3_j4
c3_t3:
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c3_l5:
        OR R26, R19, R16
        FMUL R23, R25, R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l5, c3_e6
c3_e6:
c3_j4:
        BRA   c3_j2, c3_j2
c3_t1:
        @P2 ST.G2 [R3+0], R19
        IDP4A.US R25, R25, R29, R28
        @P2 LD.S R22, [R4+384]
        ST.G2 [R3+20], R23
        IMAX R28, R28, R13
        FADD R29, R26, R24
c3_j2:
        ST.S  [R4+0], R12
        BAR   2, 32
        LD.S  R27, [R4+0]
        BAR   3, 32
        IDP4A.US R27, R28, R19, R25
        @!P0 HFMA2 R22, R23, R20, R17
        HFMA2 R19, R23, R19, R17
        @!P3 ST.S [R4+128], R26
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c3_l7:
        LD.G2 R22, [R3+0]
        ST.G2 [R3+20], R15
        ST.S [R4+128], R27
        ISETP.EQ P0, R12, R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l7, c3_e8
c3_e8:
        IDP4A.SU R20, R27, R21, R29
        @P2 FMAX R13, R27, R17
        ST.G2 [R3+20], R17
        MOVI  R7, 23
        ISETP.GE P0, R1, R7
        ST.S  [R4+0], R15
        BAR   6, 32
        LD.S  R28, [R4+0]
        BAR   7, 32
        LD.G2 R26, [R3+60]
        IDP4A.SU R22, R27, R27, R16
        @P3 IDP4A.SU R20, R14, R21, R20
        HMUL2 R22, R23, R14
        @P2 BRA c3_t9, c3_j10
        MOVI  R7, 18
        ISETP.LE P0, R1, R7
        SHR R16, R29, R27
        @!P0 IDP4A R14, R28, R19, R28
        FADD R29, R23, R26
        HADD2 R28, R16, R23
        BRA   c3_j10, c3_j10
c3_t9:
        @!P0 MOVI R21, 0xffffffff
        SHL R19, R16, R21
        @!P3 IMIN R18, R19, R16
c3_j10:
        LD.G2 R18, [R3+0]
        OR R23, R23, R22
        FSETP.LT P1, R23, R23
        MOVI  R7, 10
        ISETP.GT P0, R1, R7
        ST.S  [R4+0], R26
        BAR   4, 32
        LD.S  R21, [R4+0]
        BAR   5, 32
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t11, c3_j12
        IMAD R16, R24, R18, R18
        BRA   c3_j12, c3_j12
c3_t11:
        FFMA R13, R20, R13, R27
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t13, c3_j14
        AND R18, R15, R14
        BRA   c3_j14, c3_j14
c3_t13:
        IDP4A.US R22, R23, R27, R20
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t15, c3_j16
        @!P0 IMAD R16, R15, R18, R15
        BRA   c3_j16, c3_j16
c3_t15:
        @P1 MUFU.COS R23, R16
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t17, c3_j18
        IDP4A R25, R27, R25, R28
        BRA   c3_j18, c3_j18
c3_t17:
        @!P3 MOVI R24, 0x7fc00000
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t19, c3_j20
        @P1 FMIN R16, R14, R29
        BRA   c3_j20, c3_j20
c3_t19:
        @P1 MUFU.SQRT R27, R19
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t21, c3_j22
        MOVI R19, 0xff800000
        BRA   c3_j22, c3_j22
c3_t21:
        IDP4A.US R12, R12, R27, R17
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c3_t23, c3_j24
        FMUL R15, R18, R19
        BRA   c3_j24, c3_j24
c3_t23:
        SHL R20, R25, R27
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c3_t25, c3_j26
        SEL R18, R26, R19, P0
        BRA   c3_j26, c3_j26
c3_t25:
        @!P0 FFMA R26, R20, R28, R24
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c3_t27, c3_j28
        F2I.U R15, R23
        BRA   c3_j28, c3_j28
c3_t27:
        @P0 FADD R19, R22, R17
        IADD R16, R27, R13
c3_j28:
        FMUL R12, R23, R17
c3_j26:
        @P1 FMUL R19, R25, R19
c3_j24:
        @!P3 IDP4A.UU R24, R19, R17, R13
c3_j22:
        @!P3 HADD2 R19, R28, R16
c3_j20:
        HFMA2 R29, R22, R29, R23
c3_j18:
        @!P2 HFMA2 R27, R27, R21, R16
c3_j16:
        IMIN R29, R25, R26
c3_j14:
        IDP4A R17, R13, R18, R12
c3_j12:
        IMAX.U R20, R24, R21
        FADD R28, R28, R23
        @!P0 BRA c3_t29, c3_j30
        LD.G2 R25, [R3+20]
        FADD R27, R24, R13
        BRA   c3_j30, c3_j30
c3_t29:
        @!P2 ST.G2 [R3+20], R28
        @P1 ST.G2 [R3+0], R28
        @!P3 IDP4A.SU R15, R18, R22, R19
        HFMA2 R12, R23, R17, R23
        IADD R16, R25, R18
        @P3 ST.G2 [R3+40], R16
        @P0 IDP4A R19, R21, R12, R18
        @P3 ST.S [R4+128], R13
c3_j30:
        ST.G2 [R3+40], R27
        MOVI  R7, 10
        ISETP.NE P1, R1, R7
        FMAX R12, R24, R29
        ISETP.LE P0, R22, R16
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
        MOVI  R7, 3200
        IADD  R6, R5, R7
        MOVI  R7, 22
        ISETP.LT P0, R1, R7
        MOVI  R7, 25
        ISETP.NE P1, R1, R7
        MOVI  R7, 21
        ISETP.GT P2, R1, R7
        MOVI  R7, 18
        ISETP.GT P3, R1, R7
        IDP4A.US R12, R16, R12, R15
        @P0 MUFU.COS R19, R16
        FSETP.GE P0, R19, R14
        IMAD R18, R18, R19, R17
        IMIN R19, R18, R13
        MOVI R18, 0x80000001
        @!P0 SRA R18, R13, R19
        IMAD R15, R17, R13, R15
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c4_l1:
        MOVI  R7, 3
        AND   R9, R13, R7
        IADD  R9, R9, R2
c4_l3:
        @!P3 AND R14, R13, R16
        FMUL R12, R17, R16
        MOVI  R7, 11
        ISETP.GT P1, R1, R7
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t5, c4_j6
        SHL R18, R13, R13
        BRA   c4_j6, c4_j6
c4_t5:
        IDP4A.UU R16, R13, R14, R14
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t7, c4_j8
        IMAX.U R18, R14, R14
        BRA   c4_j8, c4_j8
c4_t7:
        SHL R13, R19, R15
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t9, c4_j10
        IDP4A.UU R19, R12, R15, R15
        BRA   c4_j10, c4_j10
c4_t9:
        @!P2 XOR R13, R15, R12
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t11, c4_j12
        @!P2 FMUL R14, R16, R14
        BRA   c4_j12, c4_j12
c4_t11:
        IMIN.U R19, R16, R13
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t13, c4_j14
        ISUB R14, R19, R13
        BRA   c4_j14, c4_j14
c4_t13:
        IDP4A.UU R16, R15, R15, R19
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t15, c4_j16
        IDP4A.US R15, R15, R15, R16
        BRA   c4_j16, c4_j16
c4_t15:
        @!P0 IDP4A.UU R15, R14, R13, R13
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t17, c4_j18
        HFMA2 R12, R14, R14, R14
        BRA   c4_j18, c4_j18
c4_t17:
        SEL R13, R16, R12, P2
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t19, c4_j20
        FMIN R14, R14, R18
        BRA   c4_j20, c4_j20
c4_t19:
        FFMA R16, R19, R15, R17
        FMUL R13, R19, R16
c4_j20:
        IMAD R17, R13, R15, R14
c4_j18:
        @P0 MOVI R12, 0x7fffffff
c4_j16:
        HFMA2 R13, R12, R14, R17
c4_j14:
        @!P0 FFMA R14, R15, R13, R14
c4_j12:
        MOVI R15, 0x7fc00000
c4_j10:
        @P2 FFMA R12, R19, R18, R19
c4_j8:
        FFMA R13, R17, R17, R17
c4_j6:
        ISUB  R9, R9, R2
        ISETP.GT P3, R9, R10
        @P3 BRA c4_l3, c4_e4
c4_e4:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l1, c4_e2
c4_e2:
        ST.S  [R4+1600], R18
        BAR   0, 0
        LD.S  R16, [R4+1600]
        BAR   1, 0
        FADD R17, R18, R13
        SRA R14, R13, R14
        ISETP.LE P1, R19, R19
        @!P3 IDP4A R17, R19, R13, R19
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t21, c4_j22
        FADD R15, R14, R19
        BRA   c4_j22, c4_j22
c4_t21:
        XOR R15, R14, R12
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t23, c4_j24
        MOVI R12, 0x80000000
        BRA   c4_j24, c4_j24
c4_t23:
        HMUL2 R14, R16, R14
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t25, c4_j26
        IDP4A.UU R15, R12, R16, R15
        BRA   c4_j26, c4_j26
c4_t25:
        MOVI R14, 0x7c00fc00
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t27, c4_j28
        IDP4A R16, R19, R13, R13
        BRA   c4_j28, c4_j28
c4_t27:
        @!P0 FMIN R12, R12, R13
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t29, c4_j30
        @P2 IDP4A.SU R15, R13, R16, R16
        BRA   c4_j30, c4_j30
c4_t29:
        IADD R14, R14, R15
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t31, c4_j32
        HMUL2 R12, R19, R15
        BRA   c4_j32, c4_j32
c4_t31:
        IDP4A.US R14, R17, R14, R14
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t33, c4_j34
        I2F R18, R16
        BRA   c4_j34, c4_j34
c4_t33:
        FMIN R16, R14, R18
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t35, c4_j36
        @!P2 SEL R15, R18, R16, P0
        BRA   c4_j36, c4_j36
c4_t35:
        OR R12, R19, R14
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t37, c4_j38
        HMUL2 R18, R12, R15
        BRA   c4_j38, c4_j38
c4_t37:
        MOVI R17, 0x80000001
        @!P0 IMAD R14, R16, R12, R17
c4_j38:
        @P1 IDP4A.SU R18, R14, R13, R16
c4_j36:
        HFMA2 R18, R13, R19, R18
c4_j34:
        FMUL R17, R15, R17
c4_j32:
        FMAX R19, R13, R12
c4_j30:
        SRA R19, R17, R16
c4_j28:
        @!P0 XOR R13, R17, R14
c4_j26:
        FMIN R19, R17, R12
c4_j24:
        IADD R12, R15, R15
c4_j22:
        ST.S  [R4+2400], R19
        BAR   4, 0
        LD.S  R19, [R4+2400]
        BAR   5, 0
        MOVI  R7, 0
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t39, c4_j40
        HFMA2 R12, R19, R15, R14
        BRA   c4_j40, c4_j40
c4_t39:
        @P1 FMIN R18, R14, R18
        MOVI  R7, 2
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t41, c4_j42
        MOVI R16, 0x00000001
        BRA   c4_j42, c4_j42
c4_t41:
        IDP4A R16, R12, R19, R12
        MOVI  R7, 4
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t43, c4_j44
        @!P3 FADD R17, R17, R16
        BRA   c4_j44, c4_j44
c4_t43:
        FFMA R13, R17, R18, R15
        MOVI  R7, 6
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t45, c4_j46
        OR R15, R17, R16
        BRA   c4_j46, c4_j46
c4_t45:
        IDP4A.US R16, R14, R19, R16
        MOVI  R7, 8
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t47, c4_j48
        IDP4A.US R19, R16, R14, R15
        BRA   c4_j48, c4_j48
c4_t47:
        SEL R14, R15, R13, P3
        MOVI  R7, 10
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t49, c4_j50
        @P0 HMUL2 R12, R17, R12
        BRA   c4_j50, c4_j50
c4_t49:
        FADD R14, R17, R18
        MOVI  R7, 12
        ISETP.GT P0, R1, R7
        @P0 BRA c4_t51, c4_j52
        @!P1 IDP4A R16, R15, R19, R15
        BRA   c4_j52, c4_j52
c4_t51:
        FMAX R13, R13, R15
        MOVI  R7, 14
        ISETP.GT P1, R1, R7
        @P1 BRA c4_t53, c4_j54
        HFMA2 R17, R16, R19, R16
        BRA   c4_j54, c4_j54
c4_t53:
        IMAD R19, R13, R16, R18
        MOVI  R7, 16
        ISETP.GT P2, R1, R7
        @P2 BRA c4_t55, c4_j56
        @P3 IMUL R19, R18, R17
        BRA   c4_j56, c4_j56
c4_t55:
        SHR R17, R13, R19
        IDP4A.SU R14, R19, R12, R15
c4_j56:
        OR R18, R19, R12
c4_j54:
        IMIN R12, R14, R17
c4_j52:
        HADD2 R14, R12, R13
c4_j50:
        I2F R18, R16
c4_j48:
        MUFU.RSQ R18, R15
c4_j46:
        AND R14, R16, R16
c4_j44:
        FFMA R13, R18, R14, R13
c4_j42:
        @P1 IADD R18, R13, R18
c4_j40:
        @P0 IMAX R15, R15, R14
        @!P2 ST.G2 [R3+2400], R16
        IDP4A.UU R12, R13, R15, R12
        @P2 MOVI R17, 0x00000000
        FADD R12, R13, R13
        MOVI  R7, 3
        AND   R8, R17, R7
        IADD  R8, R8, R2
c4_l57:
        IMAD R14, R19, R19, R12
        MOVI  R7, 14
        ISETP.GT P3, R1, R7
        LD.G2 R17, [R3+800]
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c4_l57, c4_e58
c4_e58:
        ISETP.GT P2, R14, R15
        @!P0 BRA c4_t59, c4_j60
        IDP4A R17, R12, R15, R14
        BRA   c4_j60, c4_j60
c4_t59:
        OR R15, R16, R15
c4_j60:
        ST.G2 [R3+2400], R18
        LD.S R16, [R4+1600]
        LD.G2 R18, [R3+800]
        @!P1 IDP4A.SU R12, R12, R19, R16
        @P2 ST.S [R4+800], R19
        FADD R16, R19, R18
        IDP4A.UU R16, R17, R18, R13
        MOVI  R7, 26
        ISETP.EQ P1, R1, R7
        FSETP.NE P2, R14, R15
        @P3 F2I R14, R12
        LD.G2 R17, [R3+2400]
        ISETP.LE.U P1, R16, R17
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
        EXIT
