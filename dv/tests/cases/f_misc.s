; faulting kernels selected by entry point
; 0: register range, R8 with 8 registers per thread
        S2R   R0, SR_TID
        IADD  R3, R8, R0
        EXIT
; 3: lanes 16-31 beyond a 64-byte window
        S2R   R0, SR_TID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G0 R3, [R2]
        EXIT
; 8: lanes 3 and 5 misaligned, lanes 16-31 also out of range
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        MOVI  R4, 3
        MOVI  R5, 5
        MOVI  R6, 1
        ISETP.EQ P0, R0, R4
        @P0 IADD R2, R2, R6
        ISETP.EQ P1, R0, R5
        @P1 IADD R2, R2, R6
        LD.G0 R3, [R2]
        EXIT
; 20: store to a read-only window
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        ST.G0 [R2], R0
        EXIT
; 25: load answered with a bus error, then an illegal word in program order
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        LD.G1 R3, [R2]
        IADD  R4, R3, R3
        .raw 0x0500000000000000
        EXIT
; 32: store answered with a bus error
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        ST.G1 [R2], R0
        EXIT
; 37: warp 0 misaligned, warp 1 out of its window
        S2R   R0, SR_WARPID
        S2R   R1, SR_LANEID
        MOVI  R2, 2
        SHL   R3, R1, R2
        MOVI  R4, 0
        ISETP.EQ P0, R0, R4
        @P0 IADD R3, R3, R0
        @P0 MOVI R5, 2
        @P0 IADD R3, R3, R5
        @!P0 MOVI R5, 0x1000
        @!P0 IADD R3, R3, R5
        LD.G0 R6, [R3]
        EXIT
; 50: counts that differ in one phase, 32 from warp 1 and 64 from warp 0
        S2R   R0, SR_WARPID
        MOVI  R1, 0
        ISETP.EQ P0, R0, R1
        @P0 BAR 1, 64
        @!P0 BAR 1, 32
        EXIT
; 56: four nested divergent branches need nine stack entries
        S2R   R0, SR_LANEID
        MOVI  R1, 1
        AND   R2, R0, R1
        ISETP.NE P0, R2, R1
        @P0 BRA l1, j1
l1:     MOVI  R1, 2
        AND   R2, R0, R1
        ISETP.NE P0, R2, R1
        @P0 BRA l2, j2
l2:     MOVI  R1, 4
        AND   R2, R0, R1
        ISETP.NE P0, R2, R1
        @P0 BRA l3, j3
l3:     MOVI  R1, 8
        AND   R2, R0, R1
        ISETP.NE P0, R2, R1
        @P0 BRA l4, j4
l4:     NOP
j4:     NOP
j3:     NOP
j2:     NOP
j1:     EXIT
; 78: branch past the end of the code window
        BRA   4000, 4000
; 79: global atomic, faults only without an exclusive monitor
        S2R   R0, SR_LANEID
        MOVI  R1, 2
        SHL   R2, R0, R1
        ATOM.G0.ADD R3, [R2], R0
        EXIT
