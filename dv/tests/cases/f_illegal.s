; one illegal word per entry point; every CTA starts at a different one
        .raw 0x0500000000000000   ; 0: opcode not in the table
        .raw 0x0000040000000000   ; 1: NOP with rd set
        .raw 0x0040000000000000   ; 2: guard disabled with negate set
        .raw 0x4000042040000000   ; 3: DADD with an odd destination pair
        IDP4A R1, R2, R3, R4      ; 4: opcode of the other build
        .raw 0x0301000000000030   ; 5: BAR count not a multiple of 32
        .raw 0x38b7042000000000   ; 6: MUFU function 7 under a false guard
        .raw 0x1d02102008000000   ; 7: ISETP with rd[5:2] set
        .raw 0x5005042000000000   ; 8: LD from space 5
        .raw 0x0a00040000000007   ; 9: S2R of an unknown special register
