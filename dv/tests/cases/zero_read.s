; ORs every register, the predicates and four shared words into one word per thread
        OR    R63, R63, R0
        OR    R63, R63, R1
        OR    R63, R63, R2
        OR    R63, R63, R3
        OR    R63, R63, R4
        OR    R63, R63, R5
        OR    R63, R63, R6
        OR    R63, R63, R7
        OR    R63, R63, R8
        OR    R63, R63, R9
        OR    R63, R63, R10
        OR    R63, R63, R11
        OR    R63, R63, R12
        OR    R63, R63, R13
        OR    R63, R63, R14
        OR    R63, R63, R15
        OR    R63, R63, R16
        OR    R63, R63, R17
        OR    R63, R63, R18
        OR    R63, R63, R19
        OR    R63, R63, R20
        OR    R63, R63, R21
        OR    R63, R63, R22
        OR    R63, R63, R23
        OR    R63, R63, R24
        OR    R63, R63, R25
        OR    R63, R63, R26
        OR    R63, R63, R27
        OR    R63, R63, R28
        OR    R63, R63, R29
        OR    R63, R63, R30
        OR    R63, R63, R31
        OR    R63, R63, R32
        OR    R63, R63, R33
        OR    R63, R63, R34
        OR    R63, R63, R35
        OR    R63, R63, R36
        OR    R63, R63, R37
        OR    R63, R63, R38
        OR    R63, R63, R39
        OR    R63, R63, R40
        OR    R63, R63, R41
        OR    R63, R63, R42
        OR    R63, R63, R43
        OR    R63, R63, R44
        OR    R63, R63, R45
        OR    R63, R63, R46
        OR    R63, R63, R47
        OR    R63, R63, R48
        OR    R63, R63, R49
        OR    R63, R63, R50
        OR    R63, R63, R51
        OR    R63, R63, R52
        OR    R63, R63, R53
        OR    R63, R63, R54
        OR    R63, R63, R55
        OR    R63, R63, R56
        OR    R63, R63, R57
        OR    R63, R63, R58
        OR    R63, R63, R59
        OR    R63, R63, R60
        OR    R63, R63, R61
        OR    R63, R63, R62
        S2R   R0, SR_TID
        MOVI  R1, 4
        SHL   R2, R0, R1
        LD.S  R3, [R2+0]
        LD.S  R4, [R2+4]
        LD.S  R5, [R2+8]
        LD.S  R6, [R2+12]
        OR    R63, R63, R3
        OR    R63, R63, R4
        OR    R63, R63, R5
        OR    R63, R63, R6
        MOVI  R7, 0x100
        @P0 OR R63, R63, R7
        @P1 OR R63, R63, R7
        @P2 OR R63, R63, R7
        @P3 OR R63, R63, R7
        MOVI  R1, 2
        SHL   R2, R0, R1
        ST.G0 [R2], R63
        EXIT
