; gatom_kill.s: two CTAs share words through global atomics on their own
; halves, each returned value masked to its own half
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R2, SR_CTAID_X
        S2R   R3, SR_WARPID
        MOVI  R30, 0
        MOVI  R31, 1

; own half: shift 16 * ctaid, mask 0xFFFF there
        MOVI  R4, 4
        SHL   R4, R2, R4
        MOVI  R5, 0xFFFF
        SHL   R5, R5, R4

; shared words: warp * 8 + lane % 8, four lanes of a warp on each
        MOVI  R6, 7
        AND   R6, R1, R6
        MOVI  R7, 8
        IMAD  R6, R3, R7, R6
        MOVI  R7, 2
        SHL   R6, R6, R7

; operands in the own half: lane + 1, one bit per lane % 16, and its complement
        IADD  R8, R1, R31
        SHL   R8, R8, R4
        MOVI  R7, 15
        AND   R9, R1, R7
        SHL   R9, R31, R9
        SHL   R9, R9, R4
        MOVI  R7, -1
        XOR   R10, R9, R7

; signed and unsigned operands for the private words
        MOVI  R7, 16
        ISUB  R11, R1, R7
        MOVI  R7, 0x10000001
        IMUL  R11, R11, R7
        MOVI  R7, 3
        AND   R12, R1, R7

; results: 16 words per thread, slot = iteration % 2
        MOVI  R7, 64
        IMUL  R13, R0, R7

; iterations: 3 for CTA 0, 40 for CTA 1
        MOVI  R7, 37
        MOVI  R14, 3
        IMAD  R14, R2, R7, R14
        MOVI  R15, 0

loop:
        MOVI  R7, 1
        AND   R16, R15, R7
        MOVI  R7, 32
        IMAD  R16, R16, R7, R13

        ATOM.G0.ADD R20, [R6], R8
        AND   R20, R20, R5
        ST.G1 [R16], R20
        ATOM.G0.OR R20, [R6+128], R9
        AND   R20, R20, R5
        ST.G1 [R16+4], R20
        ATOM.G0.XOR R20, [R6+256], R9
        AND   R20, R20, R5
        ST.G1 [R16+8], R20
        ATOM.G0.AND R20, [R6+384], R10
        AND   R20, R20, R5
        ST.G1 [R16+12], R20

; private words of this CTA: ordering, exchange and compare-and-swap
        ATOM.G2.MIN R20, [R6], R11
        ST.G1 [R16+16], R20
        ATOM.G2.MIN.U R20, [R6+128], R11
        ST.G1 [R16+20], R20
        ATOM.G2.MAX R20, [R6+256], R11
        ST.G1 [R16+24], R20
        ATOM.G2.MAX.U R20, [R6+384], R11
        ST.G1 [R16+28], R20
        ATOM.G2.CAS R20, [R6+512], R1, R12
        ATOM.G2.EXCH R21, [R6+640], R0

        IADD  R15, R15, R31
        ISETP.LT P0, R15, R14
        @P0 BRA loop, done
done:
        MOVI  R7, 2
        SHL   R17, R0, R7
        ST.G3 [R17], R20
        ST.G3 [R17+256], R21
        EXIT
