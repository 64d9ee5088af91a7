; random kernels, pnr-compute, seed 2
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
        FSETP.LE P0, R15, R12
        FSETP.GE P1, R19, R12
        MOVI  R7, 8
        ISETP.GT P2, R1, R7
        MOVI  R7, 23
        ISETP.GE P3, R1, R7
        @P0 BRA c0_t1, c0_j2
        @!P3 MOVI R17, 0x7fffffff
        MOVI  R7, 3
        AND   R8, R18, R7
        IADD  R8, R8, R2
c0_l3:
        @P0 IMAD R12, R19, R14, R18
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l3, c0_e4
c0_e4:
        BRA   c0_j2, c0_j2
c0_t1:
        @!P0 BRA c0_t5, c0_j6
        FMIN R13, R13, R14
        FFMA R19, R19, R16, R19
        @!P0 DADD R14, R12, R16
        FSETP.LT P2, R19, R19
        ISETP.NE.U P1, R19, R12
        BRA   c0_j6, c0_j6
c0_t5:
        I2F.U R12, R18
c0_j6:
c0_j2:
        ST.S  [R4+384], R18
        BAR   5, 0
        LD.S  R15, [R4+384]
        BAR   6, 0
        @P3 BRA c0_t7, c0_j8
        DMUL R16, R18, R16
        ST.G2 [R3+8], R12
        BRA   c0_j8, c0_j8
c0_t7:
        ST.S [R4+576], R15
        @!P1 BRA c0_t9, c0_j10
        ISETP.LT.U P1, R18, R17
        FSETP.GT P1, R15, R14
        ST.G2 [R3+24], R15
        ISETP.GT P1, R16, R14
        FSETP.GT P2, R13, R13
        SHR R19, R15, R19
        BRA   c0_j10, c0_j10
c0_t9:
        AND R17, R19, R13
        @P3 FMAX R19, R12, R12
        MOVI  R7, 31
        ISETP.NE P1, R1, R7
c0_j10:
c0_j8:
        ST.S  [R4+192], R19
        BAR   7, 0
        LD.S  R18, [R4+192]
        BAR   0, 0
        DMUL R12, R16, R14
        MOV R15, R16
        ISETP.NE P1, R12, R19
        IMIN.U R14, R19, R13
        @P1 HFMA2 R13, R15, R12, R18
        ST.G2 [R3+16], R19
        MOVI  R7, 3
        AND   R8, R16, R7
        IADD  R8, R8, R2
c0_l11:
        IMIN.U R14, R13, R17
        HMUL2 R19, R19, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l11, c0_e12
c0_e12:
        ST.S  [R4+192], R15
        BAR   4, 0
        LD.S  R18, [R4+192]
        BAR   5, 0
        @P0 SEL R18, R15, R19, P3
        IMAD R15, R12, R19, R15
        MOVI  R7, 3
        AND   R8, R13, R7
        IADD  R8, R8, R2
c0_l13:
        EXIT
        FFMA R14, R15, R15, R15
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c0_l13, c0_e14
c0_e14:
        MOVI R18, 0x80000000
        MOVI  R7, 14
        ISETP.LE P2, R1, R7
        MOVI  R7, 11
        ISETP.LT P3, R1, R7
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
        MOVI  R7, 768
        IADD  R6, R5, R7
        FSETP.LE P0, R20, R16
        MOVI  R7, 1
        ISETP.LT P1, R1, R7
        FSETP.NE P2, R14, R12
        MOVI  R7, 7
        ISETP.GT P3, R1, R7
        LD.G2 R16, [R3+1152]
        IMAD R21, R18, R16, R19
        @!P1 LD.S R20, [R4+192]
        FSETP.LE P3, R16, R15
        ISETP.EQ.U P3, R16, R12
        DFMA R16, R20, R18, R14
        IMAD R15, R20, R13, R19
        IMAD R17, R15, R18, R13
        @P1 LD.G2 R19, [R3+0]
        I2F.U R21, R19
        @P3 HMUL2 R12, R21, R16
        @!P3 BRA c1_t1, c1_j2
        @!P2 BRA c1_t3, c1_j4
        ATOM.S.CAS R17, [R6+32], R19, R1
        DADD R16, R16, R18
        ST.G2 [R3+1152], R16
        ST.G2 [R3+1152], R16
        FADD R17, R18, R13
        @P3 BRA c1_t5, c1_j6
        ISETP.LT P1, R20, R12
        IMUL R14, R14, R12
        MOVI  R7, 7
        ISETP.LE P3, R1, R7
        IADD R20, R14, R15
        BRA   c1_j6, c1_j6
c1_t5:
        DADD R16, R14, R12
        FSETP.GT P3, R15, R17
        FADD R13, R15, R16
        ATOM.S.OR R13, [R6+64], R1
        ST.S [R4+576], R19
        @!P1 LD.G2 R21, [R3+1728]
        FSETP.EQ P0, R17, R13
        MOVI R15, 0xff800000
c1_j6:
        BRA   c1_j4, c1_j4
c1_t3:
        LD.G2 R14, [R3+576]
        @!P2 DADD R12, R16, R16
c1_j4:
        BRA   c1_j2, c1_j2
c1_t1:
        DMUL R18, R12, R12
        @!P3 IMAD R18, R14, R12, R18
        @!P2 ST.G2 [R3+576], R20
        @!P2 BRA c1_t7, c1_j8
        ST.G2 [R3+576], R18
        MOVI  R7, 24
        ISETP.LT P2, R1, R7
        @!P2 BRA c1_t9, c1_j10
        HADD2 R16, R19, R16
        DADD R16, R14, R14
        MOV R16, R13
        OR R16, R19, R20
        IMIN.U R13, R15, R18
        BRA   c1_j10, c1_j10
c1_t9:
        @!P3 DMUL R14, R20, R20
        MOVI  R7, 13
        ISETP.NE P0, R1, R7
        FFMA R19, R21, R14, R12
        FSETP.GE P0, R12, R15
c1_j10:
        BRA   c1_j8, c1_j8
c1_t7:
        MOV R18, R16
        DADD R16, R14, R12
        FSETP.GT P1, R18, R20
        ST.G2 [R3+0], R14
        FADD R17, R16, R15
        IMAX.U R19, R20, R16
        IMAD R20, R12, R15, R19
c1_j8:
c1_j2:
        ST.S  [R4+0], R17
        BAR   0, 0
        LD.S  R16, [R4+0]
        BAR   1, 0
        DADD R14, R12, R20
        AND   R7, R1, R2
        ATOM.S.AND R17, [R6+32], R7
        FSETP.LT P0, R18, R16
        MOVI  R7, 21
        ISETP.NE P3, R1, R7
        IMUL R21, R20, R12
        LD.G2 R19, [R3+0]
        IADD R16, R21, R18
        DMUL R18, R16, R18
        @!P1 BRA c1_t11, c1_j12
        @P0 FMAX R17, R18, R19
        @P0 LD.S R12, [R4+0]
        @!P3 FFMA R19, R13, R18, R12
        ISETP.LE.U P0, R16, R20
        @!P3 BRA c1_t13, c1_j14
        DMUL R20, R18, R12
        @!P3 ST.S [R4+384], R20
        LD.G2 R13, [R3+1728]
        BRA   c1_j14, c1_j14
c1_t13:
        SRA R12, R18, R18
        MOVI R12, 0x80000000
        @!P3 LD.G2 R20, [R3+1728]
        FADD R13, R16, R15
        @P0 BRA c1_t15, c1_j16
        ST.S [R4+384], R12
        @P1 FADD R14, R13, R20
        LD.S R14, [R4+192]
        FMIN R15, R15, R16
        MOVI  R7, 3
        AND   R8, R14, R7
        IADD  R8, R8, R2
c1_l17:
        MOVI R17, 0x7f800000
        I2F.U R14, R13
        AND R13, R15, R13
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l17, c1_e18
c1_e18:
        BRA   c1_j16, c1_j16
c1_t15:
        @!P3 LD.S R12, [R4+576]
        MOVI  R7, 19
        ISETP.NE P3, R1, R7
        MOVI  R7, 3
        AND   R8, R20, R7
        IADD  R8, R8, R2
c1_l19:
        LD.S R19, [R4+576]
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l19, c1_e20
c1_e20:
c1_j16:
c1_j14:
        BRA   c1_j12, c1_j12
c1_t11:
        ST.G2 [R3+1152], R16
        I2F R17, R18
        IMAX R17, R20, R16
        EXIT
        @P0 FADD R15, R15, R15
        @P0 BRA c1_t21, c1_j22
        IMAX R20, R20, R16
        XOR R12, R18, R16
        @P1 BRA c1_t23, c1_j24
        ATOM.S.OR R20, [R6+96], R1
        MUFU.SIN R12, R19
        ST.S [R4+384], R19
        @P1 IMIN R12, R13, R15
        IMUL R21, R21, R14
        BRA   c1_j24, c1_j24
c1_t23:
        MOVI  R7, 3
        AND   R8, R19, R7
        IADD  R8, R8, R2
c1_l25:
        FSETP.NE P0, R16, R18
        LD.S R15, [R4+192]
        EXIT
        LD.G2 R20, [R3+0]
        @!P2 HMUL2 R21, R15, R15
        EXIT
        ISUB  R8, R8, R2
        ISETP.GT P3, R8, R10
        @P3 BRA c1_l25, c1_e26
c1_e26:
c1_j24:
        BRA   c1_j22, c1_j22
c1_t21:
        @!P2 IMIN R19, R20, R13
        OR R12, R21, R20
        FMIN R18, R16, R20
        IMAD R15, R20, R20, R12
        IMIN R20, R12, R20
        OR R18, R21, R17
        SEL R14, R19, R14, P0
c1_j22:
c1_j12:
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
