; half the lanes exit, then a barrier counts every thread of the CTA
        S2R   R0, SR_LANEID
        MOVI  R1, 16
        ISETP.GE P0, R0, R1
        @P0 EXIT
        BAR   2, 0
        EXIT
