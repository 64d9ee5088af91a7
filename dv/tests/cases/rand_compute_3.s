; random kernels, full-compute, seed 3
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
        FSETP.NE P0, R19, R15
        MOVI  R7, 4
        ISETP.GE P1, R1, R7
        MOVI  R7, 1
        ISETP.LT P2, R1, R7
        MOVI  R7, 14
        ISETP.NE P3, R1, R7
        LD.G2 R12, [R3+8]
        SHR R12, R25, R14
        IMUL R21, R16, R18
        I2F R24, R12
        @!P3 SHL R16, R21, R12
        ISETP.LT.U P3, R18, R22
        DADD R24, R12, R20
        @P3 BRA c0_t1, c0_j2
        IMIN.U R15, R24, R19
        DADD R20, R16, R14
        BRA   c0_j2, c0_j2
c0_t1:
        HFMA2 R20, R21, R24, R25
        IMAD R21, R12, R18, R22
        @!P2 IMUL R13, R18, R21
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c0_l3:
        ISUB R20, R16, R18
        DADD R18, R22, R22
        ISETP.NE P2, R19, R24
        XOR R12, R19, R25
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l3, c0_e4
c0_e4:
c0_j2:
        ST.S  [R4+800], R23
        BAR   0, 0
        LD.S  R16, [R4+800]
        BAR   1, 0
        ST.G2 [R3+16], R15
        XOR R16, R25, R23
        DFMA R20, R24, R22, R12
        ST.G2 [R3+16], R14
        @!P1 ATOM.S.MAX R17, [R6+0], R15
        DMUL R12, R14, R22
        DFMA R14, R22, R20, R18
        @P3 BRA c0_t5, c0_j6
        FFMA R24, R17, R13, R16
        XOR R14, R21, R20
        HFMA2 R23, R22, R19, R19
        BRA   c0_j6, c0_j6
c0_t5:
        @!P1 FMIN R14, R19, R17
        IMAD R25, R20, R16, R18
c0_j6:
        HFMA2 R15, R20, R24, R25
        HFMA2 R23, R18, R12, R25
        @!P1 FMAX R16, R17, R21
        FMAX R18, R13, R24
        DMUL R24, R12, R20
        LD.G2 R12, [R3+16]
        ATOM.S.ADD R22, [R6+0], R23
        FSETP.EQ P0, R15, R21
        ISETP.EQ.U P2, R19, R13
        ST.S  [R4+2400], R20
        BAR   7, 0
        LD.S  R13, [R4+2400]
        BAR   0, 0
        FADD R14, R21, R13
        DFMA R22, R20, R24, R12
        FMUL R21, R16, R22
        ST.G2 [R3+8], R20
        ATOM.S.MIN.U R16, [R6+0], R1
        AND R17, R19, R21
        MOV R20, R25
        @P1 BRA c0_t7, c0_j8
        IMAD R19, R23, R25, R18
        HADD2 R22, R25, R14
        BRA   c0_j8, c0_j8
c0_t7:
        FMAX R24, R21, R12
c0_j8:
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c0_l9:
        @!P1 FMIN R23, R18, R22
        @P2 EXIT
        MOVI  R7, 3
        ISETP.LE P2, R1, R7
        ST.G2 [R3+8], R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l9, c0_e10
c0_e10:
        HMUL2 R12, R22, R20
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
c1_entry:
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
        MOVI  R7, 3
        ISETP.GE P0, R1, R7
        FSETP.GT P1, R24, R25
        MOVI  R7, 24
        ISETP.LT P2, R1, R7
        MOVI  R7, 5
        ISETP.GE P3, R1, R7
        @P1 BRA c1_t1, c1_j2
        @P0 BRA c1_t3, c1_j4
        @!P3 BRA c1_t5, c1_j6
        MOVI  R7, 3
        AND   R8, R23, R7
        IADD  R8, R8, R2
c1_l7:
        SEL R20, R16, R15, P0
        MOVI  R7, 6
        ISETP.LE P3, R1, R7
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l7, c1_e8
c1_e8:
        BRA   c1_j6, c1_j6
c1_t5:
        FMIN R13, R15, R21
c1_j6:
        BRA   c1_j4, c1_j4
c1_t3:
        @!P0 FADD R22, R24, R27
c1_j4:
        BRA   c1_j2, c1_j2
c1_t1:
        @P0 DADD R12, R18, R16
        LD.G2 R24, [R3+320]
c1_j2:
        HFMA2 R15, R20, R26, R18
        ST.G2 [R3+320], R23
        @P1 BRA c1_t9, c1_j10
        FMAX R13, R16, R27
        ISUB R12, R14, R23
        FMAX R12, R23, R26
        @P3 DFMA R20, R16, R14, R26
        LD.G2 R16, [R3+960]
        MOVI  R7, 8
        ISETP.EQ P1, R1, R7
        ST.G2 [R3+640], R23
        OR R24, R14, R25
        BRA   c1_j10, c1_j10
c1_t9:
        AND R26, R18, R22
c1_j10:
        @!P1 ST.G2 [R3+960], R13
        SEL R21, R17, R24, P2
        IMUL R16, R16, R24
        IADD R23, R21, R17
        MOVI  R7, 3
        AND   R8, R15, R7
        IADD  R8, R8, R2
c1_l11:
        ATOM.S.AND R25, [R6+64], R1
        ST.S [R4+0], R15
        LD.G2 R25, [R3+960]
        ST.G2 [R3+640], R20
        @!P1 DADD R20, R22, R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l11, c1_e12
c1_e12:
        MOVI  R7, 3
        AND   R8, R25, R7
        IADD  R8, R8, R2
c1_l13:
        ST.G2 [R3+960], R16
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l13, c1_e14
c1_e14:
        MOVI  R7, 18
        ISETP.GE P0, R1, R7
        ISETP.GE P1, R27, R17
        DFMA R18, R18, R22, R24
        ISETP.GT P3, R21, R18
        HMUL2 R18, R27, R13
        @!P0 MOV R27, R20
        ST.S  [R4+320], R12
        BAR   7, 0
        LD.S  R22, [R4+320]
        BAR   0, 0
        ST.G2 [R3+0], R14
        FFMA R15, R13, R20, R16
        @!P1 BRA c1_t15, c1_j16
        FMAX R22, R23, R12
        @!P1 BRA c1_t17, c1_j18
        LD.G2 R16, [R3+640]
        @P2 BRA c1_t19, c1_j20
        LD.S R16, [R4+640]
        @P3 FADD R20, R24, R19
        @!P2 IMIN.U R24, R22, R25
        MOVI R19, 0x7c00fc00
        FSETP.GE P0, R15, R18
        LD.S R20, [R4+0]
        FFMA R19, R23, R21, R23
        BRA   c1_j20, c1_j20
c1_t19:
        ST.G2 [R3+960], R13
        @P0 HADD2 R18, R13, R14
c1_j20:
        BRA   c1_j18, c1_j18
c1_t17:
        OR R20, R23, R15
        ST.G2 [R3+0], R23
        FMAX R15, R20, R17
        AND R16, R15, R22
        @P0 MOVI R12, 0x7c00fc00
c1_j18:
        BRA   c1_j16, c1_j16
c1_t15:
        HMUL2 R27, R24, R22
        LD.G2 R16, [R3+0]
        MOV R27, R14
        ST.G2 [R3+960], R23
        FMAX R22, R19, R17
c1_j16:
        MUFU.SIN R24, R23
        IADD R23, R14, R12
        @P2 LD.S R19, [R4+320]
        @!P1 ST.S [R4+0], R24
        IMIN R15, R24, R17
        @P2 FMUL R21, R12, R25
        @P1 BRA c1_t21, c1_j22
        @P1 FMIN R19, R24, R24
        FMIN R25, R19, R27
        FADD R21, R22, R25
        MUFU.RSQ R23, R17
        DMUL R16, R18, R12
        IMAX R24, R26, R22
        BRA   c1_j22, c1_j22
c1_t21:
        @!P3 ST.S [R4+960], R16
        @P2 BRA c1_t23, c1_j24
        FADD R18, R15, R27
        @!P3 BRA c1_t25, c1_j26
        AND R12, R14, R17
        AND R14, R19, R25
        DADD R20, R16, R26
        ISETP.EQ P0, R24, R12
        IMAX.U R14, R25, R14
        BRA   c1_j26, c1_j26
c1_t25:
        FFMA R14, R13, R14, R15
        DADD R14, R14, R24
        IMIN R20, R21, R23
        SEL R24, R26, R13, P0
c1_j26:
        BRA   c1_j24, c1_j24
c1_t23:
        @P2 EXIT
        @P0 ISUB R22, R23, R24
c1_j24:
c1_j22:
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        FSETP.EQ P0, R24, R17
        FSETP.NE P1, R14, R17
        MOVI  R7, 25
        ISETP.GE P2, R1, R7
        MOVI  R7, 1
        ISETP.GE P3, R1, R7
        @P0 BRA c2_t1, c2_j2
        DADD R22, R24, R18
        BRA   c2_j2, c2_j2
c2_t1:
        HMUL2 R24, R24, R19
c2_j2:
        MOVI R20, 0xff800000
        @P1 LD.G2 R17, [R3+1280]
        ST.G2 [R3+1280], R22
        ISUB R19, R22, R12
        MOVI  R7, 29
        ISETP.NE P3, R1, R7
        SEL R12, R20, R12, P2
        MOVI  R7, 19
        ISETP.NE P0, R1, R7
        FSETP.EQ P1, R25, R27
        @P3 DMUL R18, R12, R24
        FMAX R17, R17, R26
        MOVI  R7, 19
        ISETP.LT P3, R1, R7
        @!P3 IMAD R16, R14, R14, R14
        ST.S  [R4+960], R24
        BAR   6, 0
        LD.S  R20, [R4+960]
        BAR   7, 0
        ATOM.S.EXCH R13, [R6+0], R12
        @!P2 ST.G2 [R3+1280], R20
        DADD R24, R18, R18
        MOVI R17, 0x7fc00000
        DFMA R22, R14, R22, R26
        DMUL R14, R24, R18
        ST.S [R4+960], R15
        MOVI  R7, 1
        ISETP.LE P1, R1, R7
        @P1 DADD R18, R18, R24
        ATOM.S.ADD R27, [R6+96], R1
        MOVI  R7, 13
        ISETP.GT P2, R1, R7
        XOR R12, R21, R27
        MOVI  R7, 25
        ISETP.EQ P1, R1, R7
        LD.G2 R15, [R3+1280]
        DMUL R16, R20, R12
        HADD2 R16, R17, R16
        ST.S  [R4+960], R27
        BAR   5, 0
        LD.S  R12, [R4+960]
        BAR   6, 0
        FSETP.LT P0, R21, R12
        ST.G2 [R3+1920], R22
        F2I R27, R23
        @!P0 FADD R12, R19, R24
        @!P3 BRA c2_t3, c2_j4
        ST.G2 [R3+1920], R17
        EXIT
        FFMA R20, R23, R20, R21
        FMUL R25, R24, R24
        EXIT
        FMAX R23, R20, R20
        LD.G2 R13, [R3+1280]
        BRA   c2_j4, c2_j4
c2_t3:
        @P0 FFMA R12, R20, R25, R22
c2_j4:
        MOVI  R7, 18
        ISETP.NE P3, R1, R7
        @P0 IMIN R26, R21, R17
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
c3_entry:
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
        MOVI  R7, 768
        IADD  R6, R5, R7
        MOVI  R7, 19
        ISETP.GT P0, R1, R7
        FSETP.GT P1, R25, R21
        MOVI  R7, 19
        ISETP.GE P2, R1, R7
        MOVI  R7, 8
        ISETP.GE P3, R1, R7
        ISETP.NE P2, R20, R32
        FMIN R22, R27, R25
        MUFU.RCP R16, R22
        IMAX.U R24, R17, R15
        IMAD R18, R19, R28, R31
        DMUL R18, R18, R22
        FMIN R26, R27, R30
        FMAX R31, R30, R14
        @P1 FADD R15, R25, R18
        FADD R17, R26, R23
        @P3 BRA c3_t1, c3_j2
        LD.S R27, [R4+192]
        @P0 ST.S [R4+0], R18
        @P1 BRA c3_t3, c3_j4
        @P0 LD.S R28, [R4+384]
        ISETP.LT P0, R16, R19
        ST.S [R4+384], R33
        FMAX R17, R24, R30
        ATOM.S.CAS R20, [R6+0], R1, R1
        DMUL R18, R20, R24
        IADD R25, R28, R27
        BRA   c3_j4, c3_j4
c3_t3:
        MOVI  R7, 10
        ISETP.LT P0, R1, R7
        MOVI  R7, 10
        ISETP.NE P0, R1, R7
        ST.G2 [R3+0], R30
        HMUL2 R27, R15, R25
        MUFU.RCP R17, R14
        @P0 DMUL R26, R32, R22
c3_j4:
        BRA   c3_j2, c3_j2
c3_t1:
        FSETP.GT P1, R30, R17
        MOVI  R7, 3
        AND   R8, R31, R7
        IADD  R8, R8, R2
c3_l5:
        @!P2 DADD R22, R18, R26
        ST.G2 [R3+768], R29
        ST.S [R4+0], R32
        FMUL R27, R27, R23
        ISETP.LE P0, R32, R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l5, c3_e6
c3_e6:
c3_j2:
        ST.S  [R4+576], R20
        BAR   2, 0
        LD.S  R28, [R4+576]
        BAR   3, 0
        FMAX R20, R16, R17
        FMUL R13, R13, R26
        DFMA R28, R28, R30, R12
        DMUL R14, R28, R32
        IMIN R25, R18, R13
        AND R29, R13, R33
        MOVI  R7, 11
        ISETP.EQ P3, R1, R7
        MOVI  R7, 15
        ISETP.NE P0, R1, R7
        ST.G2 [R3+1152], R33
        DADD R20, R22, R26
        I2F.U R21, R18
        @P1 IMIN R29, R30, R18
        DMUL R32, R32, R30
        ST.G2 [R3+1152], R33
        MUFU.RCP R26, R33
        LD.G2 R18, [R3+768]
        @!P0 DMUL R20, R24, R32
        ST.S [R4+576], R28
        @!P0 BRA c3_t7, c3_j8
        MOVI  R7, 1
        ISETP.EQ P0, R1, R7
        SHL R28, R30, R26
        IMAD R20, R15, R33, R14
        HFMA2 R23, R20, R21, R14
        MOVI  R7, 25
        ISETP.GT P2, R1, R7
        BRA   c3_j8, c3_j8
c3_t7:
        MOVI  R7, 15
        ISETP.LE P3, R1, R7
c3_j8:
        ISETP.LT.U P0, R24, R24
        MOVI  R7, 2
        ISETP.NE P2, R1, R7
        ST.S  [R4+192], R16
        BAR   3, 0
        LD.S  R24, [R4+192]
        BAR   4, 0
        MOVI  R7, 3
        AND   R8, R26, R7
        IADD  R8, R8, R2
c3_l9:
        @!P3 AND R25, R23, R22
        ST.S [R4+192], R17
        @!P2 BRA c3_t11, c3_j12
        @P0 DFMA R22, R32, R14, R22
        @!P1 BRA c3_t13, c3_j14
        @P1 ATOM.S.MAX R27, [R6+64], R1
        BRA   c3_j14, c3_j14
c3_t13:
        SEL R15, R26, R32, P0
        MUFU.LG2 R21, R13
        @P2 HADD2 R18, R22, R30
c3_j14:
        BRA   c3_j12, c3_j12
c3_t11:
        @P1 BRA c3_t15, c3_j16
        SRA R23, R12, R18
        DMUL R30, R20, R22
        DADD R20, R22, R16
        FSETP.NE P0, R13, R23
        FFMA R18, R20, R14, R26
        FADD R27, R29, R33
        BRA   c3_j16, c3_j16
c3_t15:
        FFMA R24, R23, R29, R31
        FFMA R24, R13, R17, R23
        LD.G2 R33, [R3+768]
        SEL R25, R27, R16, P3
        @!P0 I2F R19, R33
c3_j16:
c3_j12:
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c3_l9, c3_e10
c3_e10:
        ST.S  [R4+576], R25
        BAR   0, 0
        LD.S  R16, [R4+576]
        BAR   1, 0
        DADD R12, R16, R32
        XOR R31, R14, R22
        FADD R32, R17, R15
        FFMA R20, R22, R18, R27
        ST.G2 [R3+768], R22
        @!P0 BRA c3_t17, c3_j18
        ISUB R28, R24, R26
        EXIT
        LD.G2 R14, [R3+1152]
        BRA   c3_j18, c3_j18
c3_t17:
        IMIN.U R22, R33, R23
        @!P3 FADD R32, R22, R22
        LD.S R32, [R4+192]
c3_j18:
        FFMA R30, R28, R31, R23
        @P3 HADD2 R29, R17, R24
        ST.S [R4+0], R18
        DMUL R32, R18, R24
        HADD2 R12, R31, R16
        @!P1 BRA c3_t19, c3_j20
        FSETP.LE P2, R33, R30
        ISETP.GT.U P1, R26, R13
        BRA   c3_j20, c3_j20
c3_t19:
        LD.S R16, [R4+576]
        IMIN R23, R33, R26
        @P1 IMAD R25, R29, R33, R13
        @P0 LD.G2 R22, [R3+384]
        LD.G2 R14, [R3+1152]
        MOVI  R7, 1
        ISETP.GT P0, R1, R7
        MOVI R31, 0x00000001
c3_j20:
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
        ST.G1 [R11+3072], R28
        ST.G1 [R11+3264], R29
        ST.G1 [R11+3456], R30
        ST.G1 [R11+3648], R31
        ST.G1 [R11+3840], R32
        ST.G1 [R11+4032], R33
        EXIT
