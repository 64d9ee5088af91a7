; random kernels, pnr-compute, seed 3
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
        MOVI  R7, 1280
        IADD  R6, R5, R7
        MOVI  R7, 16
        ISETP.GE P0, R1, R7
        MOVI  R7, 20
        ISETP.NE P1, R1, R7
        FSETP.EQ P2, R15, R15
        MOVI  R7, 21
        ISETP.LT P3, R1, R7
        FMAX R13, R31, R15
        IMAX R26, R24, R13
        FMAX R19, R28, R14
        @P0 BRA c0_t1, c0_j2
        IMAD R14, R14, R26, R31
        MOV R29, R18
        ISETP.LE P0, R26, R24
        MUFU.LG2 R13, R13
        BRA   c0_j2, c0_j2
c0_t1:
        ST.S [R4+640], R23
        @P0 FMIN R14, R13, R16
c0_j2:
        ISETP.NE P2, R23, R17
        FSETP.GT P2, R18, R24
        @P0 FMUL R15, R27, R13
        ST.S  [R4+640], R20
        BAR   3, 0
        LD.S  R29, [R4+640]
        BAR   4, 0
        IMAX.U R30, R13, R31
        F2I.U R12, R27
        @!P3 IMIN R12, R30, R13
        MOVI  R7, 29
        ISETP.LT P0, R1, R7
        FMAX R22, R20, R30
        FMAX R21, R17, R27
        @P3 FMUL R29, R23, R13
        @!P2 ST.G2 [R3+24], R24
        AND R22, R13, R13
        @P3 FMIN R14, R18, R17
        @P1 FADD R18, R19, R28
        FMIN R22, R15, R27
        @!P3 DMUL R28, R30, R28
        OR R31, R22, R16
        ST.S  [R4+960], R21
        BAR   7, 0
        LD.S  R16, [R4+960]
        BAR   0, 0
        FMIN R20, R25, R18
        IMAD R20, R29, R28, R26
        ST.G2 [R3+0], R20
        MOVI  R7, 29
        ISETP.GE P1, R1, R7
        FMIN R23, R28, R16
        FMIN R30, R28, R20
        DFMA R22, R20, R22, R16
        ST.G2 [R3+24], R17
        FSETP.GT P2, R14, R20
        ISETP.LE.U P1, R26, R29
        SEL R14, R18, R18, P0
        DFMA R30, R14, R20, R28
        SRA R14, R25, R24
        ISETP.LT.U P0, R27, R21
        ST.S  [R4+320], R27
        BAR   2, 0
        LD.S  R25, [R4+320]
        BAR   3, 0
        LD.G2 R20, [R3+12]
        DFMA R20, R24, R14, R18
        MOV R16, R21
        AND   R7, R1, R2
        ATOM.S.OR R26, [R6+32], R7
        ISETP.LE.U P2, R21, R16
        ISUB R25, R13, R30
        DMUL R18, R18, R24
        LD.G2 R16, [R3+24]
        MOVI R24, 0x2242f7df
        ISETP.NE.U P0, R27, R13
        @P2 HMUL2 R18, R28, R25
        MOVI  R7, 3
        ISETP.GE P0, R1, R7
        MOVI  R7, 30
        ISETP.EQ P0, R1, R7
        ISETP.EQ.U P1, R14, R12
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
        MOVI  R7, 2048
        IADD  R6, R5, R7
        FSETP.LT P0, R14, R13
        MOVI  R7, 11
        ISETP.GT P1, R1, R7
        FSETP.GT P2, R21, R14
        MOVI  R7, 7
        ISETP.LT P3, R1, R7
        SHL R18, R20, R21
        @P0 BRA c1_t1, c1_j2
        AND   R7, R1, R2
        ATOM.S.OR R22, [R6+96], R7
        MOVI R21, 0x80000000
        BRA   c1_j2, c1_j2
c1_t1:
        SHL R21, R25, R23
        ST.G2 [R3+24], R20
        IMUL R19, R15, R23
        @P1 DFMA R20, R20, R14, R18
        HFMA2 R12, R12, R24, R24
        ST.G2 [R3+0], R20
        DFMA R24, R24, R16, R12
        LD.G2 R18, [R3+12]
c1_j2:
        @!P2 BRA c1_t3, c1_j4
        HMUL2 R18, R12, R22
        HFMA2 R15, R18, R24, R16
        BRA   c1_j4, c1_j4
c1_t3:
        LD.G2 R18, [R3+0]
        @P1 DMUL R18, R18, R18
c1_j4:
        IMIN.U R16, R19, R23
        ST.G2 [R3+36], R13
        ST.G2 [R3+12], R22
        @!P0 IADD R23, R16, R15
        IMAD R13, R17, R17, R14
        ISETP.LE.U P3, R19, R19
        ST.S  [R4+0], R23
        BAR   2, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R25, [R11+0]
        BAR   3, 0
        SHL R17, R20, R12
        @P1 ST.S [R4+0], R23
        ST.S [R4+1024], R12
        F2I R18, R22
        @P2 XOR R14, R17, R22
        DADD R22, R18, R22
        @P3 BRA c1_t5, c1_j6
        LD.S R20, [R4+0]
        BRA   c1_j6, c1_j6
c1_t5:
        ST.G2 [R3+24], R25
        ST.G2 [R3+0], R13
        HADD2 R13, R15, R20
c1_j6:
        DMUL R12, R14, R18
        IADD R24, R18, R22
        AND R13, R19, R20
        ISETP.GE.U P3, R12, R21
        @!P3 FADD R25, R12, R12
        MOVI  R7, 17
        ISETP.NE P0, R1, R7
        SHR R16, R20, R19
        MOVI  R7, 29
        ISETP.LE P3, R1, R7
        ISETP.LE P2, R18, R15
        DMUL R16, R12, R12
        SEL R24, R18, R13, P1
        ISETP.LT P2, R12, R20
        @P3 F2I.U R13, R19
        ST.S  [R4+512], R22
        BAR   7, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R12, [R11+512]
        BAR   0, 128
        IADD R17, R14, R20
        @!P1 MOVI R22, 0x7c00fc00
        IMAD R16, R19, R25, R14
        @!P3 DADD R18, R22, R16
        @!P1 BRA c1_t7, c1_j8
        @!P3 ST.G2 [R3+12], R16
        ST.G2 [R3+36], R16
        @P3 FMUL R22, R20, R12
        FSETP.NE P1, R13, R18
        BRA   c1_j8, c1_j8
c1_t7:
        ISETP.NE P1, R16, R15
        FSETP.EQ P3, R22, R25
        @!P1 DMUL R18, R18, R22
        @!P3 MOVI R23, 0x80000001
        ISUB R22, R14, R13
        DMUL R24, R14, R20
c1_j8:
        @!P0 DFMA R24, R24, R14, R12
        FFMA R14, R24, R18, R14
        ST.G2 [R3+36], R23
        DADD R12, R18, R18
        DFMA R22, R14, R22, R12
        ISETP.LT.U P0, R19, R18
        FMIN R13, R19, R13
        @!P2 HMUL2 R17, R12, R25
        MOVI  R7, 3
        ISETP.LT P1, R1, R7
        ST.S  [R4+0], R12
        BAR   1, 128
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R12, [R11+0]
        BAR   2, 128
        @P1 MOV R25, R13
        @P0 BRA c1_t9, c1_j10
        F2I R15, R25
        @P2 BRA c1_t11, c1_j12
        @!P3 BRA c1_t13, c1_j14
        MUFU.LG2 R25, R17
        @!P1 DADD R22, R14, R14
        I2F R18, R25
        EXIT
        MOVI  R7, 10
        ISETP.EQ P1, R1, R7
        EXIT
        BRA   c1_j14, c1_j14
c1_t13:
        AND R17, R19, R14
c1_j14:
        BRA   c1_j12, c1_j12
c1_t11:
        ISETP.GE P1, R15, R21
        @P2 FADD R17, R17, R12
        F2I.U R22, R16
        MOVI  R7, 24
        ISETP.GE P2, R1, R7
        @P3 BRA c1_t15, c1_j16
        @P2 ST.G2 [R3+24], R15
        BRA   c1_j16, c1_j16
c1_t15:
        FMUL R21, R14, R19
        FMIN R24, R14, R18
        FFMA R14, R22, R13, R23
        DMUL R24, R12, R12
        @!P0 EXIT
        @P3 FMIN R15, R22, R25
c1_j16:
c1_j12:
        BRA   c1_j10, c1_j10
c1_t9:
        @!P3 F2I.U R24, R23
        @!P3 IMAD R19, R23, R17, R13
c1_j10:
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
