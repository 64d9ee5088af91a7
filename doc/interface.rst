=====================================
Ocotea-SM Interface Specification
=====================================

1 Ports
=======

The block has one clock (``clk``) and one active-low asynchronous reset
(``rst_n``). Every port is synchronous to ``clk``. The ports are listed in the
following table.

======================= ====== ======= =========================================
Port                    Dir    Width   Use
======================= ====== ======= =========================================
clk                     in     1       clock, 400 MHz target
rst_n                   in     1       reset, asserted low, asynchronous
s_axis_cta_tvalid       in     1       descriptor beat valid
s_axis_cta_tready       out    1       descriptor beat accepted
s_axis_cta_tdata        in     64      descriptor beat
s_axis_cta_tlast        in     1       last beat of a descriptor
m_axis_done_tvalid      out    1       completion valid
m_axis_done_tready      in     1       completion accepted
m_axis_done_tdata       out    64      completion record
m_axi_aw*               out    AXI4    write address: id 8, addr 48, len, size,
                                       burst, lock, cache, prot
m_axi_w*                out    AXI4    write data: data 256, strb 32, last
m_axi_b*                in     AXI4    write response: id 8, resp
m_axi_ar*               out    AXI4    read address, as for writes
m_axi_r*                in     AXI4    read data: id 8, data 256, resp, last
s_apb_*                 in/out APB4    psel, penable, pwrite, paddr 12, pwdata
                                       32, pstrb, pprot, pready, prdata,
                                       pslverr
irq                     out    1       level interrupt
======================= ====== ======= =========================================

2 Reset
=======

Reset clears every control state: no CTA is resident, the completion and
error-record queues are empty, every register of section 6 takes its reset
value, and both caches are invalid. Register-file and array contents are not
cleared by reset, because every CTA's registers and shared memory are zeroed at
admission. The reset is synchronized inside the block, and its deassertion
takes effect two clock edges after ``rst_n`` rises.

While the internal reset is asserted, ``s_axis_cta_tready``,
``m_axis_done_tvalid``, every AXI valid output, ``m_axi_rready``,
``m_axi_bready`` and ``s_apb_pready`` are low, so no port transfers.
``s_axis_cta_tready`` and ``s_apb_pready`` come from a flop that the reset
clears and the first clock edge after the internal reset sets, so both are
also low in the first cycle after the internal reset ends. A descriptor beat
presented in that cycle is taken in the next one. An APB access whose setup
phase falls in that cycle completes in its access phase without a wait
state. A reset in the middle of traffic abandons every
outstanding AXI transaction, so the memory side must be reset together with
the block.

A reset also abandons a descriptor or an APB transfer that it cuts, and the
block keeps no part of either. The descriptor source and the APB requester
must be reset with the block. After the reset the source starts again with
beat 0 of a whole descriptor, and the requester starts a new transfer with its
setup phase. A source that instead sends the rest of a cut descriptor delivers
a descriptor of the wrong length, which is rejected with REJ_LENGTH and takes
its tag from the first beat delivered.

3 CTA descriptor
================

3.1 Beats
---------

A descriptor is exactly 14 beats of 64 bits, and TLAST marks beat 13. The
beats are listed in the following table. Every bit that the table does not
name must be zero.

===== ========= ================================================================
Beat  Bits      Field
===== ========= ================================================================
0     [31:0]    tag, returned in the completion and the error record
0     [42:32]   thread count, 1 to 1024
0     [49:43]   registers per thread, 1 to 64
0     [51:50]   array split: shared-memory quarters, 1 to 3
1     [15:0]    ctaid.x
1     [31:16]   ctaid.y
1     [47:32]   ctaid.z
1     [63:48]   entry PC, instruction index
2     [16:0]    shared-memory bytes
2     [47:32]   stack bytes per warp, a multiple of 32
3     [47:0]    code window base, 128-byte aligned
4     [19:0]    code window bytes, a multiple of 8, 8 to 524,280
5     [47:0]    window G0 base, 128-byte aligned
5     [48]      window G0 read permission
5     [49]      window G0 write permission
6     [31:0]    window G0 size in bytes
7, 8  as 5, 6   window G1
9, 10 as 5, 6   window G2
11,12 as 5, 6   window G3
13    [47:0]    stack region base, 128-byte aligned
===== ========= ================================================================

3.2 Admission
-------------

The checks made on a descriptor are listed in the following table, in the
order in which they are applied. The first failing check decides the cause.

============= ==================================================================
Cause         Condition
============= ==================================================================
REJ_LENGTH    TLAST on a beat other than beat 13, or no TLAST on beat 13. The
              block consumes beats up to and including the next TLAST.
REJ_FIELD     a reserved bit set; thread count 0 or above 1024; registers 0 or
              above 64; split 0; entry PC not below code bytes / 8; code bytes
              0, not a multiple of 8, or above 524,280; a window, code or stack
              base not 128-byte aligned; a window base plus size above 2^48; stack
              bytes not a multiple of 32
REJ_CAPACITY  warps above sub-cores x warp slots; register granules per warp
              times the warps placed in one sub-core above 64; shared bytes
              above split x array / 4
============= ==================================================================

A rejected descriptor is consumed. Its error record (warp 0, PC 0, lanes 0)
is queued and a completion with status REJECTED and the cause is sent.

A descriptor that passes every check but does not fit in the free resources
waits with ``s_axis_cta_tready`` low after its last beat until enough CTAs
finish. A descriptor whose split differs from the current split also waits
until no CTA is resident and the L1 has no miss or write outstanding. The L1
is then invalidated and the split changes. A waiting descriptor has no CTA
slot and is not resident, so a KILL_TAG write naming its tag has no effect
on it.

3.3 Allocation and start
------------------------

An admitted CTA takes one of 16 CTA slots. Its warps, ceil(threads / 32) of
them, are placed round-robin over the sub-cores: warp i goes to sub-core
i mod sub-cores. The last warp's live lanes are the threads that exist. Each
warp takes ceil(registers / 8) granules of 8 registers in its sub-core. Shared
memory takes a contiguous range of 1 KB granules, first fit. The CTA's
registers and shared memory are written with zeros and its predicates are
cleared before any of its warps fetches.

The CTA is resident, and KILL_TAG can kill it, from the cycle after its CTA
slot is taken. A kill before its last warp has started stops the zeroing
after the rows already accepted, and none of its remaining warps starts. Its
warp slots, register granules and shared-memory range are then released as
for any killed CTA (section 5.2). Rows that were not zeroed are never read by
the killed CTA, and every CTA writes zeros into all the rows it is allocated
before its first warp starts.

3.4 Stack region
----------------

Each warp of a CTA owns a stack region of S bytes, the descriptor's stack
bytes per warp, starting at stack base + w x S for warp w of the CTA. The SIMT
stack keeps at most eight entries of a warp on chip and moves the others to
and from the region in groups of four. A region of S bytes holds S / 8
entries, so a warp's stack holds 8 + S / 8 entries in all, the bottom entry
included.

Stack position p (0 is the bottom entry) is stored in the 8 bytes at offset
8p of the region, in the two words listed in the following table.

====== ======== ================================================================
Offset Bits     Content
====== ======== ================================================================
8p     [15:0]   PC at which the entry continues
8p     [31:16]  reconvergence PC, 0 for the bottom entry
8p + 4 [31:0]   lane mask of the entry when it was stored below the top: the
                active lanes of the branch for the entry that the branch turned
                into its reconvergence entry, the active lanes whose guard was
                false for a not-taken entry
====== ======== ================================================================

Let T be the number of entries on the stack and N the number held in the
region, always a multiple of four. The entries at positions N to T - 1 are on
chip. Groups move by the following rules, which decide the region's final
image.

* After a diverging branch has updated the stack, if T - N is 8 or more and
  N + 4 is at most S / 8, positions N to N + 3 are written to the region and N
  grows by four. The branch issues its write before the warp issues another
  instruction.
* When a pop leaves T equal to N, positions N - 4 to N - 1 are read back
  before the warp continues, and N drops by four. A warp whose last lane exits
  reads nothing back.
* A diverging branch that would make T larger than 8 + S / 8, counted after
  any replacement of the top entry, faults with STACK_OVF instead. Its record
  holds the branch PC and the lanes active at the branch.

A write or read of a group is one access of eight words in one 32-byte block
through the local window. It passes the same checks as a data access. A
bus error on it faults the CTA with SLVERR or DECERR, and the record holds the
PC of the warp's last issued instruction (the branch for a write, the
instruction whose pop needed the read) and lanes 0x000000FF, the eight words
of the group. A read answered with a bus error writes nothing, and the warp
does not continue.

4 Completion record
===================

One completion is sent per descriptor on ``m_axis_done``. Its fields are
listed in the following table. Unnamed bits are zero.

======== ======== ===========================================================
Bits     Field    Value
======== ======== ===========================================================
[31:0]   tag      the descriptor's tag
[33:32]  status   0 OK, 1 FAULT, 2 REJECTED
[44:40]  cause    the recorded cause for FAULT and REJECTED, else 0
======== ======== ===========================================================

A CTA completes with status OK when every warp has executed EXIT for all of
its lanes and every write response of the CTA has returned. Completions leave
in the order in which CTAs finish. The block holds completions in a queue
while ``m_axis_done_tready`` is low. A CTA slot is not freed until the
CTA's completion has entered that queue, but its warps, registers and shared
memory are freed as soon as the CTA finishes.

5 Faults and error records
==========================

5.1 Causes
----------

The fault causes are listed in the following table.

===== ============= ===========================================================
Code  Name          Raised by
===== ============= ===========================================================
1     ILLEGAL       an illegal encoding, section 2.4 of the instruction set
2     REG_RANGE     a register index at or above the CTA's registers
3     PC_RANGE      a fetch at or beyond the end of the code window
4     ADDR_RANGE    an access outside its window or shared size
5     MISALIGNED    an access whose offset is not a multiple of 4
6     PERMISSION    an access without the window's permission
7     SLVERR        an AXI SLVERR on a data read, a write, a refill, or a
                    stack spill or fill
8     DECERR        an AXI DECERR on a data read, a write, a refill, or a
                    stack spill or fill
9     BAR_MISMATCH  a barrier count exceeded, or counts differing in a phase
10    BAR_TIMEOUT   no barrier progress for the watchdog limit
11    STACK_OVF     a SIMT stack push beyond its capacity, section 3.4
12    KILLED        a KILL_TAG write naming the CTA
13    ATOMIC        a global atomic without an exclusive monitor, or past the
                    retry limit
16    REJ_LENGTH    descriptor of the wrong length
17    REJ_FIELD     descriptor with a bad field
18    REJ_CAPACITY  descriptor that the empty SM can never hold
===== ============= ===========================================================

5.2 Containment
---------------

The first fault detected in a CTA kills it and fixes the recorded warp. When
several warps fault in one cycle, the warp on the lowest sub-core, then the
lowest warp slot, is recorded. A kill stops fetch and issue for every warp of
the CTA at once. Instructions that had already issued and are not memory
instructions run to completion.

A memory instruction of the killed CTA that has not yet reached the L1 is
dropped before it. A dropped instruction makes no L1 or shared-memory access,
writes no register, and no longer counts as in flight for the drain. An
instruction of the recorded warp that is older in program order than the
recorded fault is not dropped, because its fault can still replace the
record. It is checked against its window, and a global access also makes
its AXI accesses, so that a bus error on them is reported.

Once a memory instruction fails its window check (MISALIGNED, ADDR_RANGE or
PERMISSION), the load-store unit drops every later memory instruction of its
warp as the kill will drop it, without waiting for that kill. None of them
reaches the L1 or shared memory, however long the kill takes to arrive. The
fault is reported and recorded as usual, and the warp's older instructions,
kept ones included, run on.

A killed CTA's load lines, shared passes and instructions without access,
dropped or kept, and the markers of its dropped global atomics never wait
for a live CTA's instruction. Wherever one of them waits before the L1, in a load-store collector unit, in the load-store
unit's request stream or at its port, it leaves within a few cycles, even
while the requests ahead of it are held. A dropped load only needs room for
its empty last return on its sub-core's load-return port. A killed CTA's
instruction can therefore leave the collector, and its lines and passes the
stream, ahead of an older live instruction of another CTA. Instructions of
one warp always leave the collector in program order, and a live CTA's
instructions keep their order and the barrier and fence rules, because only
a killed CTA's requests pass and they write nothing that another CTA reads.
The following keep their place in the stream and can wait for the requests
ahead of them, live ones included.

* A global store that has reached the coalescer, described below. Each of
  its lines ends in its own AXI write, and the release bound counts from
  the write responses.
* The marker of a kept global atomic. The atomic's exclusive sequence starts
  after the marker has left the stream, and the release bound counts from
  the sequence's responses.

A shared atomic that has sent its read pass waits in the coalescer for that
pass's data before it sends its write pass. A killed CTA's started pass
pair goes to the L1 on the kept ready, so this wait never depends on live
work.

A load line or shared pass of a dropped instruction that waits at the L1
request port is withdrawn from it. The request valid may therefore fall
without a handshake, but only for a killed CTA's request. While the port
register holds a request that waits, the stage before it passes a kept load
line or a killed CTA's shared atomic pass to the port on the kept ready. It
retires without access a dead load line, a killed CTA's other shared passes
and beats without access, and the marker of a dropped global atomic, whose
lanes then return without an access.

An instruction whose lines or passes have started towards the L1 is cut
short as follows.

* A load, fill or shared atomic sends at most the lines or passes already on
  their way and returns no further lanes. A shared atomic first completes a
  read and write pass pair that it has started.
* A shared store writes at most the passes already on their way.
* A global store that has reached the coalescer, started or not, still sends
  every line, each with its AXI write, and the CTA then waits for each write
  response. Its lines can first wait behind other CTAs' requests, and the
  release bound is then counted from the last of these write responses.
* A global atomic sends no further exclusive read or write. An exclusive
  access that was already sent is answered, and the line it names is then
  either fully written or unchanged.

A request that the L1 has accepted is answered exactly once, so no response
is lost and no other CTA's request is disturbed. A global atomic's lanes
write no register.

The load-store unit reaches the L1 through a request port with three
readies, all driven from flops and never from the request. The live ready
is low while the L1's hold and pass registers in front of m2 are full, and
while a store of a killed CTA in the L1's kept register has not yet entered
m2. The kept ready is set in every cycle in which the live ready is set, and
also while the second entry of the L1's two-entry kept register is free, so
kept requests offered in consecutive cycles are taken one a cycle. The kept
store ready is set while the kept register is empty, no store waits in the
hold or pass register, and either two park-queue entries are free or no
store is parked or in m2 and the store buffer and write tracker have room.
A request is offered only in a cycle in which the L1 takes it, and it is
offered while the live ready is low only if its CTA is killed, a store line
on the kept store ready and any other request on the kept ready. The
load-store unit sees a kill one cycle after the L1 does, so the L1 always
sees such a CTA as killed. A request taken while the live ready is low goes
into the kept register. The load-store unit offers there every request of a
killed CTA that it does not withdraw: kept load lines, the store lines of a
killed CTA, the shared passes of the recorded warp, the passes of a shared
atomic pass pair that any warp of the CTA has started, and the exclusive
reads and writes of a kept global atomic. Other load lines and shared passes
of a killed CTA are withdrawn before the port and never offered.

A killed CTA's request in the kept, hold or pass register enters m2 ahead of
the parked requests that re-enter, and a request in the kept register also
enters ahead of the hold and pass registers. A kept load that waits in m2 for
a probe entry (section 7) changes places with a killed CTA's request at the
head of the kept register or in the hold register, because only killed CTAs'
probe reads free the entry. A killed CTA's load, shared pass or exclusive
access therefore reaches the L1 however much live work fills the park queue,
the hold and pass registers and the write tracker, and however many live
requests wake in the park queue. A store taken on the kept store ready
enters m2 at the next cycle in which m2 moves, ahead of the live loads in the
hold and pass registers, so the writes keep the order of the port and the
write responses follow it. A killed CTA's store line that finds both the
live ready and the kept store ready low waits in the load-store unit's port
register, and the CTA's load lines and shared passes behind it pass it on
the kept ready or are withdrawn.

A killed CTA's global loads and exclusive reads never wait in the L1's park
queue (section 8.1), and its stores wait there only behind an older waiting
store or for write room. From the cycle after the kill reaches the L1, those
of its loads and exclusive reads that are parked, and its parked stores with
no older store parked, leave the queue ahead of every other request, oldest
first, and the L1 takes no new request until they have left. A store that
waits for write room leaves only once a write tracker entry is free or a
write response or store buffer pop has come. Each of them, and each one that
reaches the L1 later, is treated as follows.

* A load that is not kept is answered without data and makes no access.
* A kept load that hits is read and answered with the line's data, which
  write-back discards.
* A kept load that misses, or that would otherwise wait, sends a probe read
  (section 7) and is answered with the probe's response and without data.
  It never merges into an MSHR.
* A store, kept or not, is written at once when no older store waits in the
  queue and the write tracker and store buffer have room. Behind an older
  waiting store it waits for that store, whatever its CTA, because stores
  reach AXI in the order of the port, which is the order in which the
  load-store unit matches their write responses. The last free entry of the
  16 in the write tracker is kept for killed CTAs' stores, so a live store
  waits while fewer than two entries are free. A killed CTA's store that
  finds no free entry or no store buffer room waits in the queue until a
  write response or a store buffer pop. The store updates the line when the
  line is valid in the L1. A fill of its line that has not yet been
  installed, whether still reading or waiting to be served, is marked so that
  it installs nothing, and a serve that would install the line in the cycle
  of the store installs nothing either.
* An exclusive read that finds a store of its own CTA to the line in the
  hold, pass or kept register or the park queue, or with its write
  outstanding, waits in a one-entry register beside m2. After its CTA's next
  write response of the line it re-enters m2 ahead of other requests and is
  looked up again. Otherwise it is sent as soon as the exclusive reader is
  free, past the fills, writes and parked requests of other CTAs on its
  line. A line
  that hits is invalidated, as for a live CTA's exclusive read, and a fill of
  the line that has not yet been installed is marked as for a store. Its
  exclusive write never parks either.

A kept load therefore counts the drain from its own probe read, a kept
atomic from its own exclusive read and write, and a store from its own write
response. That response returns after the responses of every older write,
because ordinary writes share ID 0. A killed CTA's kept stores and atomics
take effect on a line in its warp's program order. Its atomic's exclusive
read is sent only after the write responses of the CTA's older stores to the
line, and a younger store of the CTA to the line waits in the load-store unit
until the atomic's lanes have their results, as it does for any atomic of
the line. A killed CTA's loads write no register and their bus errors are
ordered by sequence number, so their order against the CTA's own stores and
atomics is free. A killed CTA's requests may pass other CTAs' requests of
the line. A live load served by a fill that a killed CTA's store or
exclusive read marked therefore receives the line's data from before or after
that CTA's writes, because the writes and the fill's read are not ordered on
AXI.

Every issued instruction carries a per-warp sequence number. Until the drain
ends, a fault of the recorded warp that is older in program order replaces the
record. The record therefore names, for the recorded warp, its first fault in
program order among the instructions that issued. A checker must accept, for
a faulting CTA, the first fault in program order of any of its warps.

The drain ends when none of the CTA's warps has an instruction in flight or a
memory response outstanding. Then the CTA's warps, registers and shared
memory are freed, its record is queued, and its completion with status FAULT
is sent. Faulting CTAs never change the memory image of other CTAs, because
every access is checked against the faulting CTA's own windows, and a write
that the memory rejects invalidates its line in the L1.

Every AXI response that a killed CTA waits for is accepted and used, and none
is dropped. The CTA is released at most 64 cycles after the later of its kill
and its last outstanding AXI response. A killed CTA's load that waits in the
L1 for a line read whose RLAST beat has arrived, or that hits, is answered
ahead of the loads of live CTAs and without data, so the lines that wait to
be served for other CTAs do not delay its release. A bus error on the read
is still reported for it and can replace its record. A live CTA's load on
the same line returns the line's data in the usual order. The response of a read is its beat
with RLAST, and the response of a write is its B. The transactions that
count for a CTA are listed in the following table.

=================== ===========================================================
Transaction         Counts for the CTA when
=================== ===========================================================
data read           a load, atomic read or stack fill of the CTA to the same
                    line is pending in the L1 when the RLAST beat arrives. A
                    load is pending from its acceptance by the L1 until the L1
                    returns its data. A read that another CTA allocated
                    therefore counts when a load of the CTA merged into its
                    MSHR or waits for its line.
write               the write carries a store line, an exclusive write or a
                    stack spill of the CTA
probe read          the probe read was sent for a kept load of the CTA
instruction refill  never. A kill stops fetch, the response to a fetch of a
                    killed warp is dropped, and no warp of the CTA waits for a
                    refill.
=================== ===========================================================

The CTA is released in the cycle in which the launch unit frees the last of
its warp slots on the warp-free port of a sub-core. Each warp slot returns its
register granules in the cycle in which it is freed, and the shared-memory
range returns no later than the first warp slot. A CTA killed during
admission frees each warp slot it was allocated, including those whose warps
never started, and has no AXI response outstanding, so its bound counts from
the kill. The release is internal. While the completion queue is empty and
the record queue has room, ``m_axis_done_tvalid`` rises with the CTA's
completion 3 cycles after the release, unless a rejected descriptor's
completion is queued ahead of it.
From outside, STATUS[4:0] drops only when the CTA slot is freed, which also
waits for room in the record and completion queues. The drain checker of the
testbench measures every drain and prints the largest of a run as ``drain max
N cycles`` at the end of the simulation.

5.2.1 Where a killed CTA's instructions wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The places where an instruction of a killed CTA can still wait after the
kill are listed in the following table with their bounds. A bound counts
clock cycles from the later of the kill and the instruction's arrival at
the place, and only the cycles that its condition names. The checker named
in the last column asserts the bound in every simulation. A wait that can
last as long as live work ends in an AXI access of the waiting CTA, and the
release bound counts from that access's response, so the table names the
access and no checker bounds the wait. No request without an AXI access of
its own waits for live work. A killed CTA's request can still wait for the
probe reads or write responses of another killed CTA (known issues K49 and
K50).

==================== ============================== ==================================== ==================
Place                Waits for                      Bound                                Checker
==================== ============================== ==================================== ==================
I-buffer and issue   nothing, its entries are       no instruction of the CTA issues     oc_issue_chk
                     dropped at the kill            after the kill
Operand collector    its own operand reads; a       reads land within 24 cycles, and a   oc_opcoll_arb_chk,
                     dropped unit that has not      ready unit of the CTA is offered at  oc_opcoll_chk
                     started is freed               once, ahead of an older live one
Execution units and  its result's turn at a bank     taken at most 23 cycles after the    oc_writeback_chk
write-back           write port, where it is        result is first presented
                     dropped
Load-store port and  a dropped instruction, room    12 cycles in which the load return   oc_lsu_kill_chk
stream               for its empty return           has room, and a port offering it is
                                                    taken within 24 such cycles
Load-store request   a kept load line in the        4 cycles at each place, counting     oc_lsu_kill_chk
stages               coalescer or the side          only cycles with the kept ready and
                     register beside m4, a load     room on the lane-abort, empty-return
                     line, shared pass or beat      and fault ports, in which neither
                     without access in m4, or a     the exclusive sequencer nor the kept
                     load line or shared pass in    engine takes the port
                     the port register: the kept
                     ready and those ports
Kept register and    a kept instruction, the kept   6 cycles in which the engine is      oc_lsu_kept_chk
kept engine          engine                         free, per place, and 6 cycles with
                                                    the L1 kept ready and return room,
                                                    per engine step. The engine can be
                                                    busy with another killed CTA's kept
                                                    lines that wait in the L1 for probe
                                                    entries (known issue K49)
Load-store m4, store a global store line or the     own AXI access: until the request    none
line or atomic       marker of a kept global        ahead of it leaves, which can wait
marker               atomic: the request in the     for live work, then its own write or
                     port register                  exclusive sequence
Load-store port      a global store line of the     own AXI access: until the L1 holds   none
register, store line CTA: the live ready or the     no store in its hold and pass
                     kept store ready, and a global registers and has park or write room
                     atomic of its line, which can  for it, and until the atomic's last
                     be another CTA's               lane on the line has its result,
                                                    then its own write
Load table and       a completed load of the CTA or 22 counted cycles (38 in the pnr     oc_lsu_return_chk
return credits       an empty return, its turn at   configuration)
                     the return port
Store credit at the  a kept global store or spill   killed CTAs' work only: live stores  oc_lsu_wrtrack_chk
sub-core port        while every store credit of    hold at most 16 credits, so the 4
                     its sub-core is held           credits kept for killed work are
                                                    held by killed CTAs' stores
                                                    (known issue K50)
Exclusive sequencer  a kept global atomic: the      own AXI access: until the global     none
                     sequence and the waiting       atomics ahead of it, which can be
                     global atomics ahead of it     live, have their last lane results,
                                                    each sequence taking up to
                                                    ATOM_RETRY + 1 exclusive reads and
                                                    writes, then its own exclusive read
L1 request port,     the second entry of the kept   the requests ahead of it in the kept oc_l1_chk
kept ready           register, which only killed    register
                     CTAs' requests hold
L1 kept register     a request: killed entries      enters m2 in the first cycle in      oc_l1_chk
                     leaving the park queue, the    which m2 moves, no killed entry
                     exclusive read wait register   leaves the park queue and the wait
                     and m2                         register does not enter. A kept load
                                                    in m2 that waits for a probe entry
                                                    changes places with the head entry
L1 exclusive read    a kept atomic's exclusive      own AXI access: the write response   oc_l1_chk
wait register        read: a write response of its  of its CTA's store, then enters m2
                     own CTA's store to the line    in the first cycle in which m2 moves
                                                    and no killed entry leaves the park
                                                    queue
L1 park queue,       a store of the CTA behind an   own AXI access: the older store's    none
behind a store       older waiting store, which can fill and serve, or the oldest
                     be live                        outstanding write response when it
                                                    waits for write tracker room, then
                                                    its own write
L1 park queue, write a store of the CTA while no    own AXI access: a write response,    none
room                 write tracker entry or store   which can follow live writes'
                     buffer room is free            responses on ID 0, or a store buffer
                                                    pop, then its own write
Return credit at the a load, fill or atomic of the  killed CTAs' work only: live loads   oc_lsu_kept_chk,
sub-core port        CTA while every credit of its  hold at most the live credits, so    oc_lsu_return_chk
                     sub-core is held               the 4 credits kept for killed work
                                                    are held by killed CTAs
                                                    (known issue K49)
L1 hold and pass     a request that m2 admits:      enters m2 in the first cycle in      oc_l1_chk
registers            killed entries leaving the     which m2 moves, no killed entry
                     park queue, the wait and kept  leaves the park queue and neither
                     registers and m2               the wait nor the kept register
                                                    enters
L1 park queue        its turn to leave through m2   24 cycles in which m2 moves          oc_l1_park_chk
m2                   m3, a probe FIFO entry, a      m3: 2 cycles in a row; probe entry:  oc_l1_chk
                     store buffer entry (an         the killed CTAs' probe reads, then
                     exclusive write) or the        its own probe read, while other
                     exclusive reader               killed CTAs' requests pass it; store
                                                    buffer entry: the 2 writes ahead of
                                                    it leaving on AW and W; exclusive
                                                    reader: the answer of the exclusive
                                                    read ahead of it
m2, behind a kept    a request of the CTA behind a  other killed CTAs' probe reads,      none
load from the park   kept load that left the park   which are not its own (known issue
queue                queue at the kill and waits    K49)
                     for a probe entry, which it
                     does not pass
MSHR and serve queue the last beat of a fill that   answered within 3 cycles of the      oc_l1_chk
                     it merged into before the kill later of the kill and the last beat,
                                                    a hit within 8 cycles of acceptance
Probe FIFO           its probe read                 its own AXI response                 oc_l1_park_chk
Write tracker        its write response, which      its own AXI response, which can      oc_drain_chk
                     returns after the older writes follow live writes' responses
                     on ID 0
Release engine       earlier finished CTAs          n + 2 cycles after the drain ends, n oc_drain_chk
                                                    being the CTA's warps in its fullest
                                                    sub-core
Completion and       room in the queues             not counted, because only the CTA    oc_drain_chk
record queues                                       slot waits
==================== ============================== ==================================== ==================

5.3 Error record
----------------

Error records wait in a 16-entry queue and are read through APB. The record
fields are listed in the following table. A record is never dropped, because
a CTA slot is held until its record is queued.

=========== ======== ======================================================
Register    Bits     Field
=========== ======== ======================================================
ERR_TAG     [31:0]   CTA tag
ERR_INFO    [4:0]    warp index inside the CTA
ERR_INFO    [12:8]   cause
ERR_PC      [31:0]   PC as a byte offset in the code window
ERR_LANES   [31:0]   lanes that fault with the recorded cause
=========== ======== ======================================================

A KILLED record holds warp 0, PC 0 and lanes 0.

6 APB registers
===============

The registers are 32 bits wide at the byte offsets in the following table.
Reads of unmapped offsets return zero with ``pslverr`` set, and writes to
them are ignored with ``pslverr`` set. ``pready`` is high from the second
cycle after reset, so every access completes in its access phase. RO registers ignore writes.
Bits that the table does not name read 0 and ignore writes.

=========== ============= ====== =========== ====================================================
Offset      Name          Access Reset       Fields
=========== ============= ====== =========== ====================================================
0x000       ID            RO     0x4F43534D  block identifier
0x004       CONFIG        RO     per build   [3:0] sub-cores, [8:4] warp slots, [16:9] array KB,
                                             [17] build (1 = inference)
0x008       CTRL          RW     0x0         [0] INVALIDATE: write 1 to invalidate both caches,
                                             reads 1 until done and during the L1
                                             invalidation of a split change; writing 0 has
                                             no effect
0x00C       STATUS        RO     0x0         [4:0] CTA slots in use, [8] a descriptor waits, [9]
                                             invalidate busy, [10] records pending
0x010       IRQ_STATUS    W1C    0x0         [0] error record queued (rejections included), [1]
                                             descriptor rejected; an event in the cycle of a
                                             clear wins
0x014       IRQ_ENABLE    RW     0x0         [1:0] enables for IRQ_STATUS
0x018       STARVE_BOUND  RW     0x40        [15:0] scheduler starvation bound, cycles
0x01C       BAR_WATCHDOG  RW     0xF4240     [31:0] barrier watchdog limit, cycles; 0 disables
                                             the watchdog
0x020       ATOM_RETRY    RW     0x10        [7:0] global atomic retry limit
0x024       KILL_TAG      WO     -           a write kills every CTA with the tag whose release has
                                             not begun, one whose warps have all exited included;
                                             reads 0
0x028       VERSION       RO     0x00010000  [31:16] major version (1), [15:0] minor version (0)
0x040       ERR_COUNT     RO     0x0         [4:0] records queued
0x044       ERR_TAG       RO     0x0         head record, section 5.3; 0 when empty
0x048       ERR_INFO      RO     0x0         head record; 0 when empty
0x04C       ERR_PC        RO     0x0         head record; 0 when empty
0x050       ERR_LANES     RO     0x0         head record; 0 when empty
0x054       ERR_POP       WO     -           any write removes the head record; no effect when
                                             empty; reads 0
0x080 + 8n  CNT_LO        RO     0x0         counter n, bits [31:0]
0x084 + 8n  CNT_HI        RO     0x0         counter n, bits [63:32]
=========== ============= ====== =========== ====================================================

The byte strobes apply to IRQ_STATUS and the RW registers. A write to CTRL,
KILL_TAG, ERR_POP or a counter acts whatever its strobes, and KILL_TAG takes
all 32 bits of ``pwdata``. Unmapped or unaligned offsets set ``pslverr``. ``prdata`` is driven in the access phase.

The counters are listed in the following table. A write to any counter
offset clears all counters.

=== ================================================================
n   Counter
=== ================================================================
0   clock cycles
1   warp instructions issued
2   FP32/INT32 lane half-warp cycles, two for each instruction from
    MOV to HFMA2 that has an executing lane
3   L1 load hits (lines)
4   L1 load misses (lines)
5   shared-memory passes
=== ================================================================

Each load line that the L1 takes, stack fills and a killed CTA's lines
included, counts once when its lookup completes, or for a parked line when it
leaves the park queue. A hit counts in counter 3 and any other outcome in
counter 4.

``irq`` is high while any IRQ_STATUS bit is set together with its enable.

7 AXI4 master
=============

Every transaction is an INCR burst of beats of 32 bytes (``awsize`` and
``arsize`` 5) inside one 128-byte line. It starts at its line's address and
has 4 beats, and a write strobes only the bytes it writes. ``lock``,
``cache`` and ``prot`` are 0 except for global atomics, which use exclusive
accesses (``arlock``/``awlock`` 1). The IDs are listed in the following
table.

========== ============ ==========================================================
ID         Channels     Use
========== ============ ==========================================================
0 to 63    AR, R        line fill of MSHR n
0          AW, W, B     ordinary line write, responses in order
64         AR, R, AW,   exclusive read and write of a global atomic, at most one
           W, B         outstanding
65         AR, R        probe read of a kept load, responses in order
128 + n    AR, R        instruction refill of miss entry n
========== ============ ==========================================================

A probe read (``OC_AXI_ID_PROBE``) is sent for a load of a killed CTA that
is kept and would otherwise allocate or merge into an MSHR or wait in the
park queue (section 5.2). It reads the 4 beats of the load's line with
``arlen`` 3, ``arsize`` 5, ``arburst`` INCR and ``arlock``, ``arcache`` and
``arprot`` 0. Its beats are accepted like any other beats and their data is
discarded, so a probe read writes neither the array nor the L1 and takes no
MSHR or serve-queue entry. It can be sent while a fill or a write of the
same line is outstanding. Its response is the first SLVERR or DECERR among
its beats, or OKAY, and it returns to the kept load after the beat with
RLAST. An error faults the load's lanes on that line, as an error on a fill
does, and can replace the record. Probe reads are sent in the order of
their loads, and because they share one ID their responses return in that
order. At most 8 are outstanding. A kept load that finds 8 outstanding
waits in m2 until the oldest returns, and a killed CTA's request behind it
takes its place in m2 meanwhile (section 5.2). The read address channel takes a
waiting exclusive read first, then the oldest probe read, then fills and
instruction refills.

A global atomic is performed line by line. Each line is read with an
exclusive 4-beat read, the lanes on the line are applied, and the words that
its lanes address are written with an exclusive write. The exclusive read
invalidates the line in the L1, and so does the exclusive write, which also
marks a fill of the line that has not yet been installed so that it installs
nothing. No copy of the line read before the exclusive write therefore stays
in the L1 after it. A write answered OKAY instead of
EXOKAY is retried from the read, up to ATOM_RETRY times for each line. The instruction
faults with ATOMIC and every executing lane when an exclusive read is answered
OKAY (a slave without an exclusive monitor), or when the write still fails
after ATOM_RETRY retries. A line whose read or write is answered SLVERR or
DECERR is not retried, and the instruction faults after its last line as a
load does.
Read responses may return in any order across IDs and interleave. The block
accepts every response. ``rready`` drops while the L1 serve queue is full,
and for one cycle after two cycles in a row in which a read of the bank array
that a load waits for lost banks to fill beats.

8 Requests that meet
====================

8.1 Park queue
--------------

Load-store requests enter the L1 in the order in which the load-store unit
sends them. A global load or store that the L1 cannot complete when it is
looked up waits in a park queue of 8 entries, and the requests behind it go
on, so a request to another line or a shared-memory pass can pass a waiting
request, and its response, read or write can come first. A waiting request
counts as entered for barriers and fences. A request waits in the following
cases.

* A load misses and no MSHR is free, or an older miss already waits for
  one. A new miss never takes an MSHR ahead of a waiting miss.
* A load misses on a line whose MSHR already holds four targets, or whose
  line is waiting to be served.
* A load misses while every way of its set is reserved, or while a write to
  its line is outstanding.
* A store, or the exclusive read of a global atomic, finds its line being
  filled or waiting to be served, or finds a write to the line outstanding
  (atomic only), or finds the store buffer full or fewer than two write
  tracker entries free (store only). Of these, a killed CTA's store waits
  only for write room, and only while no write tracker entry is free or the
  store buffer is full.
* A load or store finds an exclusive sequence in progress on its line, from
  the exclusive read to the final EXOKAY or the fault, or to the kill of its
  CTA while none of its accesses is on AXI. No load merges into an exclusive
  read, and a retried exclusive read or the exclusive write passes the
  requests that wait on the line. The sequence of a killed CTA's kept atomic
  therefore ends once its exclusive read is answered, and a live load can
  then fill the line before the exclusive write, which drops that copy
  (section 7).
* An older request to the same line is waiting.
* A store finds an older store waiting. Stores therefore reach AXI, and
  their write responses return, in the order in which the L1 accepted them.

Requests of live CTAs to one line are completed in the order in which the
L1 accepted them, whatever their warps. A waiting request is looked up again,
ahead of new requests of live CTAs, after an event that can end its wait: an
MSHR is released, a line takes its last beat, a line is installed or
released by the serve queue (which also releases its reserved way), a write
response returns, or an exclusive sequence ends. It keeps its entry until it completes, so it
never needs a free entry to wait again and never falls behind a younger
request of its line. Each released MSHR goes to the oldest miss that waits
for one, which allocates it in the cycle after the release, so its read
address can follow in the next cycle. With more misses than MSHRs the read
channel can therefore stay as busy as with one miss per MSHR.

While every entry is held by a waiting request or by a new request that may
still wait, the next global request waits in front of the lookup. One more
request is taken behind it. If that request never waits in the queue (a
shared pass, a killed CTA's load or exclusive read, or a killed CTA's store
while no store is parked, in the lookup or held and the store buffer and
write tracker have room) it enters the lookup ahead of the held one, and
otherwise the L1 takes no further request until the held one enters.
Waiting entries can always be looked up again, so the queue never blocks
itself. A killed CTA's loads and exclusive reads never wait in the queue,
its stores wait only behind an older waiting store or for write room, and
its parked entries leave at the kill (section 5.2).

8.2 Outcomes
------------

The outcome where two requests meet on one address or resource is listed in
the following table.

================================== =============================================
Case                               Outcome
================================== =============================================
lanes of one load on one word      every lane reads the same value
lanes of one store on one word     the highest lane's value is written
lanes of one atomic on one word    applied in lane order, each lane returns the
                                   value before its own update
lanes of one global atomic on      one exclusive read and write per line and
several words of one line          attempt
global atomic then load or store   the load or store waits in the park queue
to its line                        until the exclusive sequence ends with
                                   EXOKAY or the fault, then misses in the L1
global atomic after a load miss,   the exclusive read waits until the fill is
fill or write of its line          done or the write answered, then
                                   invalidates the line in the L1
kept global atomic of a killed CTA the exclusive read is sent at once; the fill
after another CTA's load miss,     installs nothing, and live loads served by
fill, write or parked request of   it return the line from before or after
its line                           the atomic's write
kept global atomic of a killed CTA the exclusive read waits for the store's
after a store of its own CTA to    write response, so the atomic applies to
its line                           the stored words
live load between the exclusive    misses and returns the line from before the
read and write of a killed CTA's   write. The write invalidates the line or
kept atomic                        marks its pending fill to install nothing,
                                   so later loads return the written words
global atomic and another global   the second waits until the first has
atomic                             finished; loads and stores to other lines
                                   go on
kill during a global atomic        no further exclusive access is sent; those
                                   already sent are answered
store then load, same warp         the load returns the stored value (program
                                   order per warp)
two warps, no barrier or fence     order is free
arrivals at one barrier in one     taken one at a time, lowest sub-core first.
cycle                              An arrival after the one that closes a phase
                                   opens the next phase and waits for it. The
                                   first mismatch in this order is recorded,
                                   and later arrivals at the barrier in that
                                   cycle are ignored
closing arrival at a barrier in    the arrival wins: the barrier releases and
the cycle in which the watchdog    no BAR_TIMEOUT is recorded. An arrival one
expires                            cycle later finds the CTA faulted
shared accesses on one bank        one row per bank per pass; lanes on one word
                                   share a pass; other rows take further passes
load miss on a line with an MSHR   merges as another target of the MSHR
fifth load miss on a line with an  waits until the line is installed, then
MSHR                               hits; no second read of the line is sent
load miss with every MSHR busy     waits without holding other requests and
                                   takes a released MSHR in the order of the
                                   waiting misses
load miss to a set whose ways are  waits until the serve queue releases a way
all reserved                       of the set, then misses
load miss on a line being written  waits for the write response, then misses
store to a line with a fill        waits until the fill is done, then updates
pending                            the line if it was installed
store, load, store to one line     completed in that order whatever waits
with the park queue full           between them; later requests wait at the
                                   L1 port
kept load of a killed CTA that     one probe read on ID 65, answered with its
misses or would wait               response and no data
store of a killed CTA to a line    written at once on ID 0 unless an older
with a fill pending                store waits or no write tracker entry is
                                   free; the fill installs nothing, and live
                                   loads served by it return the line from
                                   before or after the store
store of a killed CTA after its    the store waits in the load-store unit
own CTA's global atomic of the     until the atomic's lanes have their
line                               results, so the exclusive write comes
                                   first
store of a killed CTA behind an    written after the older store, in port
older waiting store of another CTA order, and answered after it
fill answered SLVERR or DECERR     installs nothing; every target faults its CTA
write answered SLVERR or DECERR    faults the storing CTA and invalidates the
                                   line in the L1
loads of several sub-cores while   the other sub-cores' loads return as before;
one sub-core takes no returns      that sub-core's loads wait at its port once
                                   its return credits are in use
load, fill or atomic of a killed   is taken on a credit kept for killed
CTA at a port whose return credits instructions; a dropped one returns without
are all held by live loads         data, and a kept one takes a kept load-table
                                   entry
kill with responses in flight      responses are accepted and used; the killed
                                   CTA's results are discarded with its slots
kill with the CTA's memory         every instruction that the L1 has not
instructions waiting before the    accepted is dropped without access, except
L1 behind other CTAs' requests     an older instruction of the recorded warp,
                                   whose fault may replace the record
load of a killed CTA and loads of  the killed CTA's load is answered first,
live CTAs waiting on L1 lines      without data, once its line's RLAST has
                                   arrived; the live loads return the line's
                                   data in the order the lines arrived
descriptor with another split      waits until no CTA is resident and the L1 is
                                   idle, then the L1 is invalidated
INVALIDATE with fills in flight    the fills serve their loads but install no
                                   line; admission waits until done
results of several units for one   FP32/INT32 results first, and every other
register bank                      result is written within the write-back
                                   bounds of the microarchitecture
                                   specification, section 5
================================== =============================================
