=====================================
Ocotea-SM Instruction Set
=====================================

1 Execution model
=================

A CTA runs as warps of 32 threads. Each thread has up to 64 32-bit registers
(R0 to R63, the count set per CTA by its descriptor) and four one-bit
predicates (P0 to P3). Registers and shared memory of a new CTA read zero and
its predicates are clear. A warp executes one instruction at a time for its
active lanes, and the SIMT stack decides which lanes are active.

The program counter (PC) is an instruction index inside the CTA's code window.
Instruction n is the 64-bit little-endian word at byte address
``code_base + 8 * n``. Error records report the PC as the byte offset
``8 * n``.

Every instruction carries a guard. An unguarded instruction runs on every
active lane. A guarded instruction runs on the active lanes whose guard
predicate (inverted when negated) is true. An instruction whose guard is false
on every active lane has no effect, but a faulting encoding still faults.

2 Encoding
==========

2.1 Fields
----------

Every instruction is one 64-bit word. The fields are listed in the following
table. Register formats use ``rb``, ``rc`` and ``imm20`` in place of
``imm32``.

========== ========= ====================================================
Bits       Field     Use
========== ========= ====================================================
[63:56]    opcode    operation, section 2.2
[55]       gen       guard enable; 0 runs unguarded
[54]       gneg      guard negate
[53:52]    gpred     guard predicate P0 to P3
[51:48]    mod       modifier: condition, function, atomic operation, flags
[47:42]    rd        destination register, or destination predicate in [43:42]
[41:36]    ra        first source register, or address register
[35:32]    sub       memory space, or select predicate in [33:32]
[31:0]     imm32     immediate (MOVI, S2R, BRA, BAR)
[31:26]    rb        second source register (register formats)
[25:20]    rc        third source register (register formats)
[19:0]     imm20     signed byte offset (LD, ST, ATOM)
========== ========= ====================================================

2.2 Opcodes
-----------

The opcodes, their fields and their semantics are listed in the following
table. Every field that the table does not name for an opcode must be zero.
A lane's operands are written a, b and c for the values of ra, rb and rc.

======= ====== ================ ===========================================
Opcode  Name   Fields           Operation
======= ====== ================ ===========================================
0x00    NOP    none             no operation
0x01    EXIT   none             the executing lanes finish
0x02    BRA    imm32            branch, imm32 = {reconvergence PC, target PC}
0x03    BAR    mod, imm32       named barrier, mod[2:0] = ID, imm[10:0] = count
0x04    FENCE  none             memory fence
0x08    MOV    rd, ra           rd = a
0x09    MOVI   rd, imm32        rd = imm32
0x0A    S2R    rd, imm32        rd = special register imm[7:0]
0x0B    SEL    rd, ra, rb, sub  rd = P[sub[1:0]] ? a : b
0x10    IADD   rd, ra, rb       rd = a + b
0x11    ISUB   rd, ra, rb       rd = a - b
0x12    IMUL   rd, ra, rb       rd = low 32 bits of a * b
0x13    IMAD   rd, ra, rb, rc   rd = low 32 bits of a * b + c
0x14    SHL    rd, ra, rb       rd = a << b[4:0]
0x15    SHR    rd, ra, rb       rd = a >> b[4:0], zero fill
0x16    SRA    rd, ra, rb       rd = a >> b[4:0], sign fill
0x17    AND    rd, ra, rb       rd = a & b
0x18    OR     rd, ra, rb       rd = a | b
0x19    XOR    rd, ra, rb       rd = a ^ b
0x1B    IMIN   rd, ra, rb, mod  rd = min(a, b), mod[0] unsigned
0x1C    IMAX   rd, ra, rb, mod  rd = max(a, b), mod[0] unsigned
0x1D    ISETP  pd, ra, rb, mod  pd = a cond b, mod[2:0] cond, mod[3] unsigned
0x20    FADD   rd, ra, rb       rd = a + b (binary32)
0x21    FMUL   rd, ra, rb       rd = a * b (binary32)
0x22    FFMA   rd, ra, rb, rc   rd = a * b + c, one rounding (binary32)
0x23    FMIN   rd, ra, rb       rd = minimumNumber(a, b) (binary32)
0x24    FMAX   rd, ra, rb       rd = maximumNumber(a, b) (binary32)
0x25    FSETP  pd, ra, rb, mod  pd = a cond b (binary32), mod[2:0] cond
0x26    F2I    rd, ra, mod      rd = integer of a toward zero, mod[0] unsigned
0x27    I2F    rd, ra, mod      rd = binary32 of a, mod[0] unsigned
0x30    HADD2  rd, ra, rb       two binary16 additions
0x31    HMUL2  rd, ra, rb       two binary16 multiplications
0x32    HFMA2  rd, ra, rb, rc   two binary16 fused multiply-adds
0x38    MUFU   rd, ra, mod      rd = function mod[2:0] of a (binary32)
0x40    DADD   rd, ra, rb       register pairs, a + b (binary64), compute
0x41    DMUL   rd, ra, rb       register pairs, a * b (binary64), compute
0x42    DFMA   rd, ra, rb, rc   register pairs, a * b + c (binary64), compute
0x48    IDP4A  rd, ra, rb, rc   rd = c + four byte products, inference
0x50    LD     rd, ra, sub      rd = word at offset a + imm20 in space sub
0x51    ST     ra, rb, sub      word at offset a + imm20 in space sub = b
0x52    ATOM   rd, ra, rb, sub  atomic mod[2:0] at a + imm20, rd = old value
======= ====== ================ ===========================================

ATOM also reads rc for compare-and-swap; for every other atomic operation the
rc field must be zero. ISETP and FSETP write the predicate named by
``rd[1:0]`` and need ``rd[5:2]`` zero.

2.3 Modifier values
-------------------

The compare conditions of ISETP and FSETP (mod[2:0]) are listed in the
following table. Values 6 and 7 are illegal.

===== ==== ==================================================================
Value Name Result
===== ==== ==================================================================
0     EQ   a equal to b (false if either is NaN)
1     NE   not EQ (true if either is NaN)
2     LT   a less than b (false if either is NaN)
3     LE   a less than or equal to b (false if either is NaN)
4     GT   b less than a (false if either is NaN)
5     GE   b less than or equal to a (false if either is NaN)
===== ==== ==================================================================

ISETP compares signed values unless mod[3] is set. FSETP needs mod[3] zero.

The MUFU functions (mod[2:0]) are listed in the following table. Value 7 is
illegal and mod[3] must be zero.

===== ===== ========================
Value Name  Result
===== ===== ========================
0     RCP   1 / a
1     RSQ   1 / sqrt(a)
2     SQRT  sqrt(a)
3     LG2   log2(a)
4     EX2   2 to the power a
5     SIN   sin(a), a in radians
6     COS   cos(a), a in radians
===== ===== ========================

The atomic operations (mod[2:0]) are listed in the following table. Every
operation returns the old value in rd. mod[3] selects unsigned comparison and
is legal for MIN and MAX only.

===== ===== ===================================
Value Name  New value
===== ===== ===================================
0     ADD   old + b
1     MIN   min(old, b)
2     MAX   max(old, b)
3     AND   old & b
4     OR    old | b
5     XOR   old ^ b
6     EXCH  b
7     CAS   b if old equals c, else old
===== ===== ===================================

The memory spaces (sub) are listed in the following table. Values 5 to 15
are illegal.

===== ====== ===========================================
Value Name   Space
===== ====== ===========================================
0     G0     global window 0
1     G1     global window 1
2     G2     global window 2
3     G3     global window 3
4     S      the CTA's shared memory
===== ====== ===========================================

The special registers of S2R (imm[7:0]) are listed in the following table.
Other values are illegal and imm[31:8] must be zero.

===== ========= ===================================================
Value Name      Value per lane
===== ========= ===================================================
0     TID       thread index in the CTA, 32 * warp index + lane
1     LANEID    lane index, 0 to 31
2     WARPID    warp index in the CTA
3     CTAID_X   descriptor ctaid.x
4     CTAID_Y   descriptor ctaid.y
5     CTAID_Z   descriptor ctaid.z
6     NTID      descriptor thread count
===== ========= ===================================================

IDP4A forms four products of the bytes of a and b in the same positions and
adds them to c with 32-bit wrap-around. mod[0] treats the bytes of a as
unsigned and mod[1] the bytes of b. mod[3:2] must be zero.

2.4 Illegal encodings
---------------------

A word is an illegal encoding (cause ILLEGAL) when any of the following holds:

* the opcode is not in the table of section 2.2, or belongs to the other build
  (DADD, DMUL and DFMA in the inference build, IDP4A in the compute build);
* a field the opcode does not use is not zero (see section 2.2);
* gen is 0 and gneg or gpred is not zero;
* a modifier, space, special register or predicate value is outside the
  tables of section 2.3;
* a register of a DADD, DMUL or DFMA pair (rd, ra, rb, rc) is odd;
* a BAR ID has mod[3] set, or its count is not a multiple of 32, or exceeds
  1024, or imm[31:11] is not zero.

A register index at or above the CTA's registers per thread is a register
range fault (cause REG_RANGE) for every register the instruction reads or
writes, both registers of a pair included. An illegal encoding takes
precedence over a register range fault. Both are raised when the instruction
reaches issue, whatever its guard.

3 Arithmetic
============

Floating-point results follow IEEE 754 with round-to-nearest-even, and
subnormal inputs and outputs are kept. Results are bit-exact with Berkeley
SoftFloat 3e built with its RISC-V specialization, as packaged by the Python
module softfloatpy. Every NaN result is therefore the canonical quiet NaN
(0x7FC00000 for binary32, 0x7E00 for binary16, 0x7FF8000000000000 for
binary64) and NaN payloads are never propagated. Exception flags are not
recorded.

FMIN and FMAX return the other operand when exactly one operand is a NaN,
return the canonical NaN when both are, and order -0 below +0.

F2I rounds toward zero and saturates. A NaN converts to 0x7FFFFFFF (signed)
or 0xFFFFFFFF (unsigned), and a negative value converts to 0 when unsigned.
I2F rounds to nearest even.

HADD2, HMUL2 and HFMA2 operate independently on the binary16 halves in bits
[15:0] and [31:16] of each register.

DADD, DMUL and DFMA read and write register pairs. The even register holds
bits [31:0] and the next register bits [63:32] of the binary64 value.

MUFU results are approximations. The reciprocal, reciprocal square root and
square root are within 1 ulp, log2 and exp2 within 2 ulp, and sine and cosine
within an absolute error of 2^-21 for arguments in [-pi, pi]. Outside that
range sine and cosine only lie in [-1, 1]. Subnormal inputs are read as zero
of the same sign before any other rule applies, and a result whose magnitude
is below 2^-126 before the final rounding is flushed to zero of the same
sign. The special inputs give the results in the
following table, where every NaN is the canonical NaN.

======== =========================================================================
Function Special inputs and results
======== =========================================================================
RCP      +-0 gives +-inf, +-inf gives +-0
RSQ      +-0 gives +-inf, +inf gives +0, a negative value or -inf gives NaN
SQRT     +-0 gives +-0, +inf gives +inf, a negative value or -inf gives NaN
LG2      +-0 gives -inf, +inf gives +inf, a negative value or -inf gives NaN,
         1 gives +0
EX2      +-0 gives 1, +inf or a value of 128 or more gives +inf, -inf or a value
         of -128 or less gives +0
SIN      NaN or +-inf gives NaN, a magnitude below 2^-12 gives the input
COS      NaN or +-inf gives NaN, a magnitude below 2^-12 gives 1
======== =========================================================================

A NaN input gives NaN for every function.

4 Control flow
==============

4.1 Branches
------------

BRA carries the target PC in imm[15:0] and the reconvergence PC in
imm[31:16]. When the guard is true on every active lane the warp continues
at the target, and when it is false on every active lane the warp continues
at PC + 1. Otherwise the branch diverges. The current top entry of the SIMT
stack continues at the reconvergence PC with the full mask, and two entries
are pushed. The not-taken entry (PC + 1, lanes whose guard is false) goes
first, and the taken entry (target, lanes whose guard is true) goes on top,
so the taken path runs first. Both pushed entries carry the branch's
reconvergence PC.

Two rules keep the stack short. A pushed entry whose PC equals its
reconvergence PC is left out, because it would be popped at once. When the
branch's reconvergence PC equals the reconvergence PC of the top entry, the
top entry is replaced by the pushed entries instead of being kept, because the
entry below it already continues at that PC. A loop whose lanes leave one by
one therefore needs no more entries than its first divergence.

When a warp's next PC equals the reconvergence PC of its top entry, that
entry is popped and the warp continues with the entry below it. The stack
holds 8 + S / 8 entries per warp, the bottom entry included, where S is the
CTA's stack bytes per warp, and entries beyond eight live in the warp's stack
region as the interface specification describes. A push that would make the
stack larger, counted after any replacement, is a stack overflow fault
(cause STACK_OVF). Its record holds the branch's PC and the lanes active at
the branch. When both pushed entries
are left out, the warp continues at the reconvergence PC. The bottom entry
has no reconvergence PC and is never popped.

4.2 EXIT
--------

EXIT removes the executing lanes from the warp's live mask. Every stack entry
is masked with the live mask when it reaches the top, and an entry whose
mask becomes empty is popped. A warp retires when its live mask is empty. EXIT
waits until every load and store that the warp issued earlier has completed.

4.3 Barriers and fences
-----------------------

Each CTA has eight named barriers. BAR carries the barrier ID in mod[2:0]
and a thread count in imm[10:0], where 0 means every thread of the CTA. Each
warp that arrives adds the number of its executing lanes. When the sum reaches
the count, every waiting warp continues, and the next arrival opens a new
phase. A sum that exceeds the count, or an arrival whose count differs from
the first arrival of the same phase, is a barrier-count mismatch (cause
BAR_MISMATCH). Warps that arrive together are taken one at a time, in the
order that the interface specification gives. The count fields are compared
as encoded, so 0 and the CTA's thread count are different counts. A count of 0
includes threads that have exited, so such a barrier after an EXIT can only
end with the watchdog. A BAR whose guard is false on every active lane does not
arrive. The mismatch record names the arriving warp, its BAR PC and its
executing lanes. The timeout record names the waiting warp with the lowest
index in the CTA, its BAR PC and the lanes it arrived with. A warp's arrival
counts only after its earlier memory instructions have entered the memory pipeline, so
their results are visible to every warp that passes the barrier.

FENCE waits until the warp's earlier memory instructions have entered the
memory pipeline.

5 Memory
========

Every access is one 32-bit word. The offset of a lane is a + imm20 (32-bit
arithmetic, imm20 sign-extended). A global window has a 48-bit base, a size
in bytes and read and write permissions, all from the descriptor. Shared
memory has the size that the descriptor asks for. The checks of one lane, in
order of precedence, are listed in the following table.

========== =============================================== ============
Cause      Condition                                       Precedence
========== =============================================== ============
MISALIGNED offset[1:0] is not zero                         1 (highest)
ADDR_RANGE offset + 4 exceeds the window or shared size    2
PERMISSION a load or atomic without read permission, or    3
           a store or atomic without write permission
========== =============================================== ============

When any executing lane fails a check, the instruction performs no access
for any lane. Its fault carries the highest-precedence cause among the failing
lanes, and the lane mask holds every lane that fails with that cause. Shared
memory has both permissions.

An AXI error on a data read or a write faults the instruction after all its
lines have been answered. The cause is DECERR when any line was answered with
DECERR, otherwise SLVERR, and the lane mask holds every lane whose line was
answered with an error. The data of a load that faults is not written. The
lines of a faulting store that were answered without error are written, and
the lines answered with an error hold whatever the memory kept.

Lanes of one instruction that access the same word behave as follows. Loads
all read the same value. For stores, the highest-numbered lane's value is
written. Atomics are applied one lane at a time in lane order, and each lane
gets the value that the previous lane left.

A warp's memory instructions take effect in program order, and a warp sees
its own earlier stores. Between warps, order is guaranteed only across a
barrier or a fence.

6 Assembly language
===================

A source line holds at most one instruction, a label (``name:``), or both.
Comments start with ``;`` or ``//``. Mnemonics and register names are not
case sensitive. An instruction is written as an optional guard, the mnemonic
with dotted modifiers, and comma-separated operands. Immediates are decimal
or hexadecimal (``0x``) and may be negative. The directive ``.raw VALUE``
emits a 64-bit word as it is.

The operand forms are listed in the following table.

=========================== =================================================
Form                        Example
=========================== =================================================
guard                       ``@P1 IADD R1, R2, R3``, ``@!P0 BRA L1, L2``
register, predicate         ``R0`` to ``R63``, ``P0`` to ``P3``
special register            ``SR_TID``, ``SR_LANEID``, ``SR_WARPID``,
                            ``SR_CTAID_X``, ``SR_CTAID_Y``, ``SR_CTAID_Z``,
                            ``SR_NTID``
memory operand              ``[R2]``, ``[R2+16]``, ``[R2-4]``
compare                     ``ISETP.LT.U P1, R2, R3``, ``FSETP.GE P0, R1, R2``
unsigned                    ``IMIN.U``, ``IMAX.U``, ``F2I.U``, ``I2F.U``
select                      ``SEL R1, R2, R3, P1``
special function            ``MUFU.RSQ R1, R2``
dot product                 ``IDP4A.US R1, R2, R3, R4`` (a unsigned, b signed)
load and store              ``LD.G0 R1, [R2+16]``, ``ST.S [R2], R3``
atomic                      ``ATOM.G1.ADD R1, [R2], R3``,
                            ``ATOM.S.CAS R1, [R2], R3, R4``,
                            ``ATOM.G0.MIN.U R1, [R2], R3``
branch                      ``BRA TARGET, RECONVERGE`` (labels or numbers)
barrier                     ``BAR 1, 64`` (ID, thread count)
others                      ``MOVI R1, 0x3F800000``, ``S2R R0, SR_TID``,
                            ``EXIT``, ``FENCE``, ``NOP``
=========================== =================================================
