; random kernels, full-compute, seed 1016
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
        MOVI  R7, 512
        IADD  R6, R5, R7
        FSETP.NE P0, R32, R27
        FSETP.GE P1, R27, R28
        FSETP.LE P2, R20, R19
        MOVI  R7, 30
        ISETP.NE P3, R1, R7
        ST.G2 [R3+12672], R24
        HADD2 R32, R13, R18
        SEL R31, R19, R14, P2
        SEL R12, R31, R22, P2
        @P3 BRA c0_t1, c0_j2
        F2I R24, R20
        ATOM.S.MAX R33, [R6+64], R1
        HMUL2 R31, R19, R28
        BRA   c0_j2, c0_j2
c0_t1:
        LD.S R20, [R4+0]
c0_j2:
        ST.G2 [R3+4224], R13
        @P1 LD.S R33, [R4+128]
        IMAD R30, R28, R15, R22
        ISETP.LE.U P3, R32, R28
        MOVI  R7, 31
        ISETP.GT P1, R1, R7
        @!P1 MUFU.COS R33, R29
        @P1 DMUL R18, R28, R24
        ST.S  [R4+128], R23
        BAR   0, 32
        LD.S  R24, [R4+128]
        BAR   1, 32
        ST.S [R4+0], R30
        @!P3 AND R22, R13, R28
        ST.G2 [R3+12672], R16
        XOR R16, R28, R16
        I2F R18, R14
        @!P0 DFMA R12, R16, R26, R16
        MOVI  R7, 7
        ISETP.NE P0, R1, R7
        HMUL2 R15, R21, R20
        @!P1 DMUL R32, R26, R24
        IMAD R20, R30, R20, R26
        MOVI  R7, 4
        ISETP.EQ P3, R1, R7
        ISETP.GT.U P0, R12, R25
        HMUL2 R31, R33, R18
        ISETP.LT P1, R14, R32
        XOR R14, R16, R16
        DFMA R32, R24, R30, R12
        I2F R22, R20
        ST.S  [R4+128], R27
        BAR   4, 0
        LD.S  R30, [R4+128]
        BAR   5, 0
        @P3 FMIN R15, R19, R26
        IMAX R33, R19, R33
        @!P1 FMAX R21, R32, R27
        @P1 BRA c0_t3, c0_j4
        ISETP.LE P0, R17, R30
        FMIN R31, R27, R14
        @!P1 ST.S [R4+0], R20
        MOVI  R7, 18
        ISETP.NE P1, R1, R7
        @!P0 FFMA R14, R25, R24, R12
        @P3 FMIN R12, R16, R21
        BRA   c0_j4, c0_j4
c0_t3:
        IMAX.U R33, R29, R32
c0_j4:
        ST.S [R4+384], R33
        IMAX.U R27, R20, R24
        ISETP.NE.U P2, R25, R30
        MOVI R13, 0xffffffff
        ST.G2 [R3+4224], R30
        ST.S  [R4+256], R15
        BAR   5, 0
        LD.S  R12, [R4+256]
        BAR   6, 0
        ATOM.G3.MAX.U R29, [R5+0], R1
        ATOM.G3.AND R19, [R5+0], R1
        ATOM.G3.MIN R17, [R5+0], R1
        ATOM.G3.MAX R32, [R5+64], R1
        LD.G2 R22, [R3+12672]
        IMAD R28, R14, R20, R28
        IMAX.U R25, R31, R32
        FMUL R20, R32, R14
        HADD2 R24, R21, R25
        ISETP.GE.U P0, R18, R15
        ST.S [R4+128], R25
        IMAX.U R19, R21, R27
        SEL R29, R32, R13, P1
        LD.S R17, [R4+256]
        MOVI  R7, 0
        ISETP.GE P1, R1, R7
        @P2 FMIN R20, R31, R18
        OR R15, R14, R21
        @!P0 ST.S [R4+384], R28
        IMUL R15, R32, R27
        @P2 MOVI R20, 0x7c00fc00
        @!P2 SRA R33, R12, R33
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
        EXIT
c1_entry:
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
        MOVI  R7, 1024
        IADD  R6, R5, R7
        MOVI  R7, 24
        ISETP.GE P0, R1, R7
        MOVI  R7, 10
        ISETP.LT P1, R1, R7
        FSETP.LE P2, R13, R19
        MOVI  R7, 1
        ISETP.LT P3, R1, R7
        IADD R20, R19, R21
        @P2 BRA c1_t1, c1_j2
        IMAD R16, R19, R17, R14
        MOVI  R7, 24
        ISETP.GE P0, R1, R7
        BRA   c1_j2, c1_j2
c1_t1:
        DFMA R16, R14, R14, R12
        SRA R16, R13, R17
c1_j2:
        @P2 ST.S [R4+768], R19
        IADD R14, R18, R18
        FSETP.LE P1, R17, R20
        ST.G2 [R3+0], R21
        @P3 ST.G2 [R3+1024], R16
        @P2 SHR R14, R12, R12
        ST.S  [R4+512], R12
        BAR   1, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R21, [R11+512]
        BAR   2, 0
        HMUL2 R13, R16, R17
        ST.G2 [R3+0], R16
        FFMA R16, R20, R20, R17
        LD.S R13, [R4+256]
        ISETP.NE.U P0, R19, R18
        @!P0 LD.G2 R21, [R3+1536]
        HFMA2 R14, R18, R21, R12
        SHR R20, R18, R13
        SHR R16, R12, R12
        DADD R14, R12, R18
        ISETP.GE P2, R15, R14
        HMUL2 R21, R16, R19
        HFMA2 R19, R14, R17, R15
        ST.S  [R4+512], R14
        BAR   5, 64
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R13, [R11+512]
        BAR   6, 64
        AND R20, R12, R12
        ISETP.GT P0, R19, R12
        HFMA2 R14, R18, R15, R13
        IMIN R14, R18, R16
        @!P0 HFMA2 R21, R12, R18, R21
        ST.G2 [R3+0], R18
        ISETP.LT.U P3, R18, R18
        ST.G2 [R3+1536], R19
        @P2 XOR R16, R20, R21
        FMIN R21, R16, R12
        MOVI  R7, 7
        ISETP.LT P0, R1, R7
        MOVI R21, 0x00000001
        @P3 ST.S [R4+512], R20
        ST.S  [R4+0], R17
        BAR   5, 0
        MOVI  R7, 32
        XOR   R11, R0, R7
        MOVI  R7, 2
        SHL   R11, R11, R7
        LD.S  R15, [R11+0]
        BAR   6, 0
        DFMA R20, R12, R20, R14
        FMUL R12, R15, R14
        LD.S R19, [R4+512]
        HFMA2 R15, R17, R18, R12
        @P1 ST.G2 [R3+1536], R20
        SEL R13, R18, R14, P3
        @!P1 BRA c1_t3, c1_j4
        @P0 SHR R15, R13, R12
        ST.G2 [R3+1536], R16
        MOVI  R7, 24
        ISETP.GE P2, R1, R7
        BRA   c1_j4, c1_j4
c1_t3:
        AND R20, R17, R16
c1_j4:
        FSETP.GT P0, R19, R21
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
        MOVI  R7, 7
        ISETP.GT P0, R1, R7
        MOVI  R7, 21
        ISETP.GE P1, R1, R7
        FSETP.LT P2, R23, R21
        MOVI  R7, 18
        ISETP.GE P3, R1, R7
        MOVI R13, 0x31f40572
        @!P1 BRA c2_t1, c2_j2
        FSETP.NE P0, R17, R20
        ST.G2 [R3+0], R20
        @P1 MUFU.RSQ R12, R15
        ISETP.GT P3, R18, R20
        XOR R18, R14, R13
        AND   R7, R1, R2
        ATOM.S.EXCH R19, [R6+32], R7
        LD.S R20, [R4+384]
        BRA   c2_j2, c2_j2
c2_t1:
        DFMA R14, R22, R22, R12
        DFMA R14, R22, R14, R12
        HMUL2 R16, R13, R12
        @!P0 IMAD R15, R17, R20, R19
        MOVI  R7, 3
        AND   R8, R12, R7
        IADD  R8, R8, R2
c2_l3:
        HFMA2 R15, R22, R18, R17
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c2_l3, c2_e4
c2_e4:
c2_j2:
        ST.S  [R4+0], R21
        BAR   1, 0
        LD.S  R18, [R4+0]
        BAR   2, 0
        MOVI  R7, 30
        ISETP.NE P1, R1, R7
        LD.S R22, [R4+256]
        DFMA R22, R18, R18, R14
        @!P3 BRA c2_t5, c2_j6
        LD.G2 R16, [R3+4]
        FFMA R19, R23, R21, R18
        @P3 FADD R15, R19, R13
        DADD R12, R18, R22
        @!P2 SEL R14, R19, R16, P3
        FSETP.GE P3, R17, R19
        OR R17, R14, R20
        ST.S [R4+128], R12
        BRA   c2_j6, c2_j6
c2_t5:
        @!P0 ST.G2 [R3+4], R16
        MOVI  R7, 18
        ISETP.LE P2, R1, R7
        @P0 SHL R22, R23, R22
        HMUL2 R12, R16, R12
        MOVI  R7, 22
        ISETP.LE P2, R1, R7
        DMUL R22, R20, R22
        ST.G2 [R3+0], R18
c2_j6:
        ST.S  [R4+128], R17
        BAR   5, 32
        LD.S  R19, [R4+128]
        BAR   6, 32
        @P1 BRA c2_t7, c2_j8
        HMUL2 R22, R18, R18
        @!P2 FMUL R14, R15, R23
        MUFU.EX2 R17, R21
        DFMA R16, R20, R18, R12
        BRA   c2_j8, c2_j8
c2_t7:
        @P0 BRA c2_t9, c2_j10
        @P3 BRA c2_t11, c2_j12
        ST.G2 [R3+4], R21
        EXIT
        @P0 LD.S R23, [R4+128]
        DFMA R18, R16, R16, R22
        BRA   c2_j12, c2_j12
c2_t11:
        XOR R13, R17, R23
c2_j12:
        @!P0 MOV R16, R20
        BRA   c2_j10, c2_j10
c2_t9:
        @!P1 LD.G2 R16, [R3+4]
        LD.G2 R12, [R3+12]
c2_j10:
c2_j8:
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
