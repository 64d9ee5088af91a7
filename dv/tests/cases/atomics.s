; shared and global atomics: all lanes on one word, then per-lane words
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        MOVI  R2, 2
        SHL   R3, R0, R2
        MOVI  R4, 0
        MOVI  R5, 1
        IADD  R6, R1, R5
; every lane of every warp on shared word 0 and global word 0
        ATOM.S.ADD  R7, [R4+0], R6
        ATOM.G0.ADD R8, [R4+0], R6
; signed and unsigned min and max against a lane-dependent value
        MOVI  R9, 16
        ISUB  R10, R1, R9
        ATOM.S.MIN   R11, [R4+4], R10
        ATOM.S.MAX.U R12, [R4+8], R10
        ATOM.G0.MAX  R13, [R4+4], R10
        ATOM.G0.MIN.U R14, [R4+8], R10
; bitwise and exchange
        SHL   R15, R5, R1
        ATOM.S.OR   R16, [R4+12], R15
        ATOM.S.XOR  R17, [R4+16], R15
        ATOM.G0.AND R18, [R4+12], R10
        ATOM.G0.EXCH R19, [R4+16], R6
; compare-and-swap chain: lane i succeeds when the word holds i
        ATOM.S.CAS  R20, [R4+20], R6, R1
        ATOM.G0.CAS R21, [R4+20], R6, R1
; per-thread words, no sharing
        ATOM.G1.ADD R22, [R3+0], R6
        MOVI  R2, 5
        SHL   R23, R0, R2
        ST.G2 [R23+0], R7
        ST.G2 [R23+4], R8
        ST.G2 [R23+8], R11
        ST.G2 [R23+12], R12
        ST.G2 [R23+16], R16
        ST.G2 [R23+20], R17
        ST.G2 [R23+24], R20
        ST.G2 [R23+28], R21
        BAR   0, 0
        @P0 BRA never, never
        S2R   R24, SR_WARPID
        ISETP.EQ P1, R24, R4
        ISETP.EQ P2, R1, R4
        @!P1 EXIT
        @!P2 EXIT
        LD.S  R25, [R4+0]
        LD.S  R26, [R4+4]
        LD.S  R27, [R4+8]
        LD.S  R28, [R4+12]
        LD.S  R29, [R4+16]
        LD.S  R30, [R4+20]
        ST.G3 [R4+0], R25
        ST.G3 [R4+4], R26
        ST.G3 [R4+8], R27
        ST.G3 [R4+12], R28
        ST.G3 [R4+16], R29
        ST.G3 [R4+20], R30
never:  EXIT
