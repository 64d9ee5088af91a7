; eight nested one-sided ifs: lane k leaves at level k + 1, and the eighth
; level diverges only in CTA 0, where it needs a ninth stack entry
        S2R   R0, SR_TID
        S2R   R1, SR_LANEID
        S2R   R9, SR_CTAID_X
        MOVI  R2, 0
        MOVI  R10, 0
        MOVI  R4, 1
        MOVI  R8, 7
        ISETP.NE P1, R9, R2
        @P1 MOVI R8, 31
        MOVI  R5, 0
        ISETP.LE P0, R1, R5
        @P0 BRA join0, join0
        IADD  R2, R2, R4
        MOVI  R5, 1
        ISETP.LE P0, R1, R5
        @P0 BRA join1, join1
        IADD  R2, R2, R4
        MOVI  R5, 2
        ISETP.LE P0, R1, R5
        @P0 BRA join2, join2
        IADD  R2, R2, R4
        MOVI  R5, 3
        ISETP.LE P0, R1, R5
        @P0 BRA join3, join3
        IADD  R2, R2, R4
        MOVI  R5, 4
        ISETP.LE P0, R1, R5
        @P0 BRA join4, join4
        IADD  R2, R2, R4
        MOVI  R5, 5
        ISETP.LE P0, R1, R5
        @P0 BRA join5, join5
        IADD  R2, R2, R4
        MOVI  R5, 6
        ISETP.LE P0, R1, R5
        @P0 BRA join6, join6
        IADD  R2, R2, R4
        ISETP.LE P0, R1, R8
        @P0 BRA join7, join7
        IADD  R2, R2, R4
join7:  IADD  R10, R10, R4
join6:  IADD  R10, R10, R4
join5:  IADD  R10, R10, R4
join4:  IADD  R10, R10, R4
join3:  IADD  R10, R10, R4
join2:  IADD  R10, R10, R4
join1:  IADD  R10, R10, R4
join0:  IADD  R10, R10, R4
        MOVI  R5, 3
        SHL   R6, R0, R5
        ST.G0 [R6], R2
        ST.G0 [R6+4], R10
        EXIT
