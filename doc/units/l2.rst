.. ===========================================================================
.. l2.rst : L2 instruction cache and cache control window
.. ===========================================================================

L2 Instruction Cache
====================

.. sectnum::

Design
------

``rdn_l2`` is a 128 KiB, 4-way set-associative instruction cache with
64-byte lines and 512 sets. A line address (``l1_req_addr``, byte address
bits 31:6) splits into a 9-bit set index (bits 8:0) and a 17-bit tag (bits
25:9). The storage is listed in the table below.

==================  ===========================  ================================
Array               Organization                 Protection
==================  ===========================  ================================
Data                8 banks of 2048 x 72         SECDED per 64-bit word
Tags                4 arrays of 512 x 25, one    SECDED over the tag padded to
                    per way                      64 bits
Line state          one array of 512 x 23,       SECDED, 7 check bits over the
                    one word per set             16 state bits
Replacement         flops, 3-bit tree per set    none
==================  ===========================  ================================

Bank ``b`` holds word ``b`` (bytes ``8b`` to ``8b+7``) of every line at row
``{set, way}``, so one access reads or writes a whole line. A fill writes
two banks per AXI beat.

Requests pass a five-stage pipeline, one request a cycle.

=====  ========================================================================
Stage  Work
=====  ========================================================================
A      arbitration between the request sources, tag and line state read
B      SECDED decode of the four tags and of the line state, read of the
       set's replacement flops, forwarding of line state writes
C      tag compare, MSHR match, victim choice, lock count, decision, line
       state write, data read
D      SECDED decode of the eight data words
E      response status, L1 beats, corrected write-back, poisoning
=====  ========================================================================

The sources are served in this order: fill completions, the L1 request, the
refetch of a poisoned line, the control window (invalidate walker and lock
walker), and the next-line prefetcher. Each source holds its request until
stage C gives a verdict. A request that cannot proceed (no free MSHR, no
replaceable way, or a fill of its line that an invalidate has cancelled) is
retried after the next MSHR is freed. The pipeline never waits on a retry,
so completions always pass and no request can block another for good.

Four MSHRs hold the misses. MSHR ``n`` owns AXI read ID ``n`` and issues
one 64-byte aligned INCR burst of four 16-byte beats. Beats may arrive
interleaved across IDs. Each MSHR records the waiting requesters: the L1
request, the lock walker (with its slot and whether it locks or pins) and a
cancel flag. When the last beat is written, the MSHR enters the pipeline as
a completion, which installs the line, answers L1 by reading the line back,
and frees the MSHR.

The line state word of a set holds the valid, refetch, lock and pin bits
of its four ways, in the layout below. It sits in a RAM of its own behind
the one-read one-write wrapper (four register file tiles of 128 x 64)
rather than beside the tags. The four tag arrays are one-port, one per way,
so a state write there would take the read port from stage A and would
need the tag of the way, which the poison mark of stage E does not have. A
state change always rewrites the whole set, which is what stage C holds,
and the separate write port lets stage A read another set in the same
cycle.

=======  ================================================================
Bits     Field
=======  ================================================================
3:0      valid, bit ``n`` for way ``n``
7:4      refetch
11:8     lock
15:12    pin
22:16    SECDED check bits of bits 15:0
=======  ================================================================

The replacement trees stay in flops. They hold 1,536 bits, below the
4,096 bits that the RAM wrapper keeps in flops, and are written by every
L1 hit, so in a RAM they would take the write port on most cycles. The
line state and replacement rules of a read-modify-write are given in Line
state updates. Timing of the unit within the whole design is given in
Redondo-DSP Synthesis, as measured by ``make synth``.

The unit is built from the modules listed below.

====================  ======================================================
Module                Contents
====================  ======================================================
``rdn_l2``            instances and the run flag
``rdn_l2_lookup``     stage B and C registers, stage control, stage C
                      effects, source and MSHR instances
``rdn_l2_read``       stage D and E registers, data array writes, L1
                      response
``rdn_l2_front``      L1, refetch and prefetch source registers, stage A
                      arbiter
``rdn_l2_tags``       tag arrays with SECDED
``rdn_l2_sets``       line state and replacement tree of stages B to E,
                      poison mark, line state writes
``rdn_l2_state``      line state array with SECDED, write forwarding,
                      invalidate and clearing walks
``rdn_l2_decide``     stage C decision and next line state
``rdn_l2_data``       data banks with SECDED
``rdn_l2_mshr``       MSHRs and AXI read port
``rdn_l2_cmdq``       L1 command queue
``rdn_l2_ctrl``       control window, invalidate walker and lock walker
``rdn_l2_events``     error events and bus error logging
====================  ======================================================

Normal operation
----------------

L1 has one request outstanding. ``l1_req_ready`` is low from the accepted
request until its last beat, and for the first cycle after reset. A hit
returns beat 0 five cycles after the request is accepted and beat 1 in the
next cycle. Every response is two consecutive beats with one status: beat 0
carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63.

A request whose line is already in an MSHR joins it, so every line is read
from AXI once however many sources ask for it. A miss allocates a free MSHR
and reserves its victim way at once. The victim is an invalid way if there is
one, else the pseudo-LRU choice among the ways that are neither locked,
pinned nor reserved. Hits are served while misses are outstanding.

An L1 demand request (hit or miss) arms the prefetcher with the next line
when ``CTRL.PF_EN`` is set. A prefetch that hits, joins or finds no free MSHR
or way is dropped. An MSHR allocated by the prefetcher is marked as such
until its fill completes, also when L1 or the lock walker joins it.

L2 is inclusive of L1. When a valid or refetch-pending line is evicted, L2
queues ``RDN_L1_CMD_INV_LINE`` without force for it. L1 commands leave one
at a time, and the next is sent only after ``l1_cmd_done``. Their order is
kept, except that a lock command waits behind queued invalidates. A line
that L1 holds is therefore an L2 hit, and an L1 parity repair never goes to
AXI (see Verification for the measured repair latency).

Replacement order
-----------------

Each set has a three-bit tree (``plru_reg``). Bit 0 chooses the pair of
ways (0 for ways 0 and 1, 1 for ways 2 and 3), bit 1 chooses within ways 0
and 1 (0 for way 0), and bit 2 within ways 2 and 3 (0 for way 2). When every
way may be replaced, the victim is the way that the bits point at. A way
that may not be replaced is skipped: a pair with no replaceable way is left
for the other pair, and in a pair with one replaceable way that way is
taken. An invalid way that may be replaced goes ahead of the tree, the
lowest-numbered one first.

A way is touched by pointing the bits on its path away from it: bit 0 to
the other pair and the pair's own bit to the other way of the pair. The
events that touch a way are listed below. Every other decision leaves the
tree as it is.

======================================  ======================
Event                                   Way touched
======================================  ======================
L1 request (demand or refetch) hits     the way hit
a miss allocates a way                  the way allocated
a completion installs its fill          the way installed
======================================  ======================

A prefetch that hits, a request that joins an MSHR, a lock walker hit, an
invalidate, a retried request and a fill that is not installed leave the
tree unchanged. After reset the tree is zero, so four misses to one set fill
ways 0 to 3 in order and leave way 0 as the next victim.

Line states
-----------

Each way is in one of the states below. A way is also reserved while an MSHR
fills it.

=======  =======  ============  =============================================
Valid    Refetch  Lock or pin   Meaning
=======  =======  ============  =============================================
0        0        0             invalid
1        0        any           valid line
0        1        any           refetch-pending: the data had an
                                uncorrectable error or a locked refill ended
                                in a bus error; the tag, lock and pin are
                                kept and the next fill of the line goes into
                                this way
=======  =======  ============  =============================================

At most three ways of a set carry a lock or pin, counting locks that MSHRs
will grant when their fills complete. A refetch-pending or reserved way that
keeps its lock counts.

Line state updates
------------------

Every change of the line state rewrites the word of one set. The writers
are stage C (its decision, when it changes the word or corrects a check bit
error in it), the poison mark of stage E and the invalidate walk. At most
one of them writes in a cycle. A write is registered and reaches the array
in the next cycle, with fresh check bits.

Accesses to one set are never stalled for a read-modify-write. Every write
is forwarded to each request that holds the same set in stage B, C, D or E,
and to the read of a request that left stage A in the write's cycle or the
cycle before. A request therefore decides in stage C on the state left by
every decision taken before it, also when the two requests are granted in
consecutive cycles. The replacement flops are written by stage C in its
decision cycle and the write is forwarded into stage B, so the same holds
for the tree. The rules cover every pair of sources: L1 demand and refetch,
the poisoned-line refetch, the prefetcher, the lock walker, invalidate by
line and fill completions. For example, a miss that follows a lock of the
same set by one cycle never takes the locked way, two misses to one set in
consecutive cycles take two different ways, and an L1 request to a line
granted in the cycle after its completion hits.

The poison mark of stage E is dropped in a cycle in which stage C writes
the line state or decides on the same set, and while the invalidate walk
runs. The next read of the line then finds the error again.

Invalidate walk
~~~~~~~~~~~~~~~

An INV_ALL command clears the line state set by set. When the command
reaches stage C and the L1 command queue has room, stage C holds it, and
the walk reads one set each cycle, from set 0 to set 511, and writes each
set back in the cycle after its read. The cycles below are counted from
the first cycle of the command in stage C (cycle 0).

=========  ================================================================
Cycle      Event
=========  ================================================================
0          the command enters stage C and starts the walk
1 to 512   set ``n`` is read in cycle ``n`` + 1
2 to 513   set ``n`` is written in cycle ``n`` + 2
514        the command's decision: it leaves stage C and queues
           ``RDN_L1_CMD_INV_ALL`` with its force, and stage A grants again
           (completions first)
515        a request held in stage B during the walk enters stage C, and a
           request granted in cycle 514 enters stage B
516        a request granted in cycle 514 enters stage C
=========  ================================================================

The command thus occupies stage C for ``SETS`` + 3 = 515 cycles.

At each set the walk clears the valid and refetch bits of every way that is
neither locked nor pinned. A forced walk clears every bit of the word. The
outstanding fills of the set are cancelled under the same rule: a fill
whose way is locked or pinned is kept unless the command is forced. A
cancelled fill completes as after an invalidate by line (its requesters
are answered and the line is not installed).

While the walk runs, stage A grants nothing, so a request already in stage
B waits there and sees every set write of the walk. An L1 request is taken
as usual (``l1_req_ready`` does not change) and waits in its source
register. It is granted in cycle 514 at the earliest (cycle 515 when a
completion waits too), and a hit then returns beat 0 four cycles after its
grant, in cycle 518. The AXI beats of outstanding fills are taken and
written to the data array as usual, and a fill whose last beat arrives
during the walk waits as a completion and is the first request granted
after the walk (completions go first). In the first cycle after the walk,
every unlocked line that was present before the command is gone, so an L1
request to it misses, and a locked or pinned line still hits.

A single-bit error found by the walk is corrected in the word it writes. A
double-bit error clears the set, locks and pins included, cancels every
fill of the set and is reported as for a double-bit error of the line
state (see Errors), with the address of set ``n`` and a zero tag.

After reset the same walk clears every set to zero, with nothing read.
It takes ``SETS`` = 512 cycles, during which stage A grants nothing.

Cache control window
--------------------

The window is ``RDN_WIN_CACHE`` (``0x02000``). The offsets are defined in
``rtl/include/rdn_l2_regs.vh``. Every register is 32 bits, reads return zero
in unlisted bits, and the registers are listed below.

======  =======  ======  =======  ============================================
Offset  Name     Access  Reset    Fields
======  =======  ======  =======  ============================================
0x000   CTRL     RW      0x1      bit 0 PF_EN: next-line prefetch enable
0x004   CMD      RW      0x0      bits 1:0 OP, bit 4 FORCE; a write starts
                                  the command
0x008   START    RW      0x0      first byte address of the range
0x00C   END      RW      0x0      last byte address of the range
0x010   STATUS   RO      0x0      bit 0 BUSY, bit 1 REFUSED, bit 2 FAILED
======  =======  ======  =======  ============================================

The commands are listed below. A range covers the lines from START bits
31:6 to END bits 31:6, and is empty when START is above END.

==  ===========  ============================================================
OP  Name         Action
==  ===========  ============================================================
0   INV_ALL      invalidate every line, except locked and pinned lines unless
                 FORCE is set, by the invalidate walk; then
                 ``RDN_L1_CMD_INV_ALL`` with the same force
1   INV_RANGE    invalidate each line of the range under the same rule, and
                 send ``RDN_L1_CMD_INV_LINE`` for each with the same force
2   LOCK_L2      preload and lock each line of the range in L2
3   LOCK_L1      preload and pin each line of the range in L2, then send
                 ``RDN_L1_CMD_LOCK_LINE`` for it
==  ===========  ============================================================

BUSY is set from the CMD write until the command has finished in L2 and L1
has reported every command it was sent as done. A CMD write while BUSY, a
write to STATUS and any access to an unlisted offset are answered with
``rb_err``, and such a CMD write is ignored. REFUSED and FAILED are cleared
when a command starts. REFUSED is set when a lock or pin is refused because
the set already has three, and FAILED when a walker fill ends in a bus error
(the line is then not locked). A refused pin sends no lock command to L1. A
forced invalidate removes locks and pins without an error event.

The lock walker keeps up to four lines in flight. A line that hits is locked
at once, and a line that misses is locked when its fill installs. For LOCK_L1
each pinned line then gets one lock command to L1, which fetches the line
with ``RDN_L1_REQ_LOCK`` and hits.

Errors
------

Errors are reported as one-cycle events on the four error sources of the
unit, with the address of the line (for tag errors, the address of the
request, which shares its set).

================================  =============================================  =================  ==========
Fault                             Action                                         Source             Class
================================  =============================================  =================  ==========
single-bit data error             corrected in flight (status corrected), whole  RDN_ERR_L2_DATA    correctable
                                  line re-encoded and written back
double-bit data error             status poisoned, way made refetch-pending,     RDN_ERR_L2_DATA    uncorrectable
                                  line refetched into the same way
single-bit tag error              corrected, tag written back                    RDN_ERR_L2_TAG     correctable
double-bit tag error              way invalidated, lock and pin lost, L1 sent    RDN_ERR_L2_TAG     uncorrectable
                                  a non-forced ``RDN_L1_CMD_INV_ALL``
lock or pin lost to a tag error   as above                                       RDN_ERR_LOCK       uncorrectable,
                                                                                                    syndrome 0x01
single-bit line state error       corrected, word written back                   RDN_ERR_L2_TAG     correctable
double-bit line state error       every way of the set invalidated, its locks    RDN_ERR_L2_TAG     uncorrectable
                                  and pins lost, L1 sent a non-forced
                                  ``RDN_L1_CMD_INV_ALL``
lock or pin lost to a line state  always reported with a double-bit line state   RDN_ERR_LOCK       uncorrectable,
error                             error                                                             syndrome 0x01
fourth lock or pin in a set       refused, STATUS.REFUSED set                    RDN_ERR_LOCK       correctable,
                                                                                                    syndrome 0x02
SLVERR or DECERR on a fill        status bus error to L1; not installed, a       RDN_ERR_L2_BUS     uncorrectable
                                  locked or pinned way stays refetch-pending;
                                  logged at completion unless L1 demand or
                                  refetch is the only requester
bus error taken by a bundle       L1 report on ``l1_fault_valid``, logged        RDN_ERR_L2_BUS     uncorrectable
                                  unless the read was logged at completion
SLVERR or DECERR on a fill that   not installed, nobody answered; a joined       none               none
the prefetcher allocated          requester is served by a second read
================================  =============================================  =================  ==========

Line state errors are found by every access that reads the word in stage
A, and by the invalidate walk. Their events carry the line state syndrome,
zero-extended to eight bits, and the address of the request. A double-bit
error leaves the locks and pins of the set unknown, so a lost lock is
reported whether or not the set held one. The lines of the set are read
again from AXI at their next access. When the tags and the line state of
one access both have errors, one ``RDN_ERR_L2_TAG`` event is reported, with
the line state syndrome. A fill outstanding in a set whose word had a
double-bit error keeps its way and installs as usual.

Data errors are found only by reads: L1 requests, completions that answer L1
and lock walker hits. A prefetch that hits does not read the line. The data
syndrome reported is that of the lowest word in error. L2 does not know
whether the fetch that read a poisoned line is on the executed path, so the
event is logged and the line refetched either way.

A bus error on a demand or refetch fill that only L1 waits for is answered
to L1 but not logged, because the fetch may belong to a flushed path. L1
reports the line on ``l1_fault_valid`` and ``l1_fault_line`` when a bundle
takes the error at WB (Redondo-DSP Fetch Unit and L1 Instruction Cache,
section Misses and fills), and L2 logs the report. A report that meets a
completion event in the same cycle is logged one cycle later. A fill that the lock walker, an L2 lock or
pin, or an L1 lock preload waits for is logged at completion. When L1 also
waits for such a fill, L2 keeps its line, drops the later report of that
line, and forgets the line when L1 requests it again. Each failed read that
a bundle takes or that a command waits for is therefore logged exactly
once, and a failed read that no bundle takes and no command waits for is
not logged.

A fill that the prefetcher allocated and that ends in a bus error is
dropped without an event. Without a joined requester its way is released,
and a later demand for the line misses and reads it again. When L1 or the
lock walker has joined it, the MSHR keeps its way and its requesters, clears
its prefetch mark and reads the line again with the same ID. That second
read is an ordinary fill, so its answer, bus error included, reaches the
requesters and is logged as above. A bus error therefore reaches L1 only
from a read that L1 or the walker caused, however the demand and the
prefetch meet in time.

The refetch of a poisoned line is made by a one-entry register. While it is
busy, a further poisoned line stays refetch-pending, and its next access
refetches it. A tag double-bit error loses the line address, so L2 cannot
name the line for L1 and invalidates every unlocked L1 line instead, which
keeps L1 inside L2.

Collisions and order
--------------------

The outcomes below hold wherever two operations meet on one line or
resource.

* An invalidate (range or all) that meets an outstanding fill lets it
  complete: the joined requesters are answered, but the line is not
  installed and its way is released. A request for that line waits until the
  cancelled fill is gone and then misses.
* A non-forced invalidate skips a locked or pinned line, also while it is
  being refetched. A forced one unlocks it and cancels the refetch.
* An eviction that finds the four-entry L1 command queue full owes L1 one
  non-forced ``RDN_L1_CMD_INV_ALL`` instead, so stage C never waits on L1.
* A request that looks up a line in the same cycle as an uncorrectable data
  error of that line is marked in stage E may hit the old copy and get a
  poisoned response too. When the mark is dropped (see Line state updates),
  the next read finds the error again.
* A single-bit write-back is dropped when the way was reallocated in the
  meantime.
* The order of answers between different sources is free. The L1 answers
  are in request order because L1 has one request outstanding.

Reset
-----

``rst_n`` clears every replacement bit, the MSHRs, the queues and the
control window, and starts the walk that clears the line state array (see
Invalidate walk). Fills in flight are forgotten, so
the AXI side (``rdn_axi_master`` and the interconnect) must be reset in the
same cycles. No request is taken during reset or in the first cycle after
it. An L1 request taken while the clearing walk runs waits for it to end.
The tag and data arrays are not cleared and are never read before a
line is installed.

Protocol model
--------------

``dv/model/l2_protocol.m`` models the L1, L2 and AXI fill, refetch, lock,
pin and invalidate protocol as messages. It has two lines in one set of two
ways (so one way is lockable), two MSHRs with one AXI ID each, one L1 line
state per line, one-message channels, at most two injected faults (L1
parity, L2 data, L2 tag, AXI SLVERR) per run, and a lock walker that takes
one line per command. A message that its receiver does not expect is an
error. It checks that a granted lock is never lost except by a forced
invalidate or a reported tag error, that an L1-locked line is pinned in L2,
that L1 stays inside L2, that L1 never installs a poisoned or bus-error
fill, that each fill reaches its requesters exactly once, that a line has
one MSHR, and that L1 requests, MSHRs and the walker always finish
(liveness). ``make model`` runs it with rumur. It explores 6.7 million
states and proves the liveness properties in 140 to 225 seconds on two cores
(449 MB), close to the five-minute limit of the run.

The model found the following, and each is now a rule of the design and a
case of the testbench.

======================================  ====================================  ======================
Counterexample                          Fix                                   Test
======================================  ====================================  ======================
A tag double-bit error drops a line     L2 sends a non-forced                 phase 5 of ``tb_l2``
that L1 still holds, and L2 no longer   ``RDN_L1_CMD_INV_ALL``
knows its address
Two L1 commands in flight give two      one L1 command outstanding until      ``cmd_one_open`` in
``l1_cmd_done`` pulses that cannot be   ``l1_cmd_done``                       ``rdn_l2_sva``, random
told apart                                                                    ready and done delays
======================================  ====================================  ======================

The decisions taken while writing it are these. A request never joins a
fill that an invalidate has cancelled. Lock and pin grants that MSHRs still
hold count against the three lockable ways. A locked or pinned refetch that
ends in a bus error keeps the way refetch-pending. L1 marks a fill that
meets one of its invalidates as not to be installed, except the refetch of a
locked way under a non-forced invalidate. Eviction invalidates must not
make stage C wait, because L1 may be waiting for an L2 answer before it
takes a command.

The model leaves out the data path and its timing (a fill is one message),
replacement order, the command queue depth and its overflow, invalidate by
range, the prefetcher's next-line rule (it may prefetch either line), walker
concurrency, and reset. A three-line version was not run, because two lines
and two ways never need an eviction while a lock command waits, which is the
case that led to the last decision above.

Verification
------------

``dv/l2/tb_l2`` runs ``rdn_l2`` with ``rdn_axi_master`` against an AXI
memory model (random ready, latency of 2 to 24 cycles, beats of different IDs
interleaved, SLVERR on demand), a model of L1 that checks every beat against
memory, and random DMA reads and writes. The phases are listed below.

=====  ======================================================================
Phase  Checks
=====  ======================================================================
1      random demand and refetch requests over sets with more lines than
       ways, straight runs that join their own prefetches, DMA beside them
2      one AXI read per line when the prefetcher, the lock walker and L1 ask
       for it at once
3      bus errors on 15 % of fills: status bus error only for a line whose
       fill failed, half of the answers reported as taken by a bundle, one
       event per report with its line and none for the others
4      single-bit data error corrected and written back, double-bit error
       poisoned, logged once and refetched with one AXI read and no further
       request, as after a wrong-path fetch, and then a hit
5      single- and double-bit tag errors, L1 invalidated after a lost tag,
       lost lock reported
6      three locks kept through thrashing and a non-forced invalidate, a
       fourth refused, a locked line refetched after a double-bit error and
       after a failed refetch, the walker on a refetch-pending locked line,
       forced invalidate unlocks
7      L1 preload pins the line in L2, and the repair of a pinned line whose
       L2 copy is poisoned
8      inclusion: repairs of lines that L1 holds never read AXI and answer
       within 12 cycles
9      an invalidate that meets a fill delivers it without installing, and a
       request for that line waits and reads it again
10     reset in mid-traffic three times, then a request in the first cycle
       after reset
11     locks and pins by hit, a fourth owner refused by hit, a miss that waits
       for a way, a miss that waits for an MSHR, a forced invalidate that
       meets a fill
12     register fields, register errors, a CMD write while busy, a 64-line
       preload
13     replacement order: four fills of one set, a prefetch hit on way 1
       that leaves way 0 the victim, then an L1 hit on way 2 that makes way
       1 the next victim, observed by the invalidates sent to L1
14     prefetch bus errors with ``PF_EN`` set: a failed prefetch that nobody
       joined is dropped without an event and the next demand reads the
       line again; an L1 demand and a lock walker that joined a slow failed
       prefetch get the second read (good, and locked); a second read that
       fails too reaches L1 as a bus error, logged once when it is reported
15     demand bus errors: an answer that is not reported logs nothing and
       the next demand reads the line again; a reported demand or refetch
       answer logs one event; a failed L1 lock preload logs at completion; an
       L1 demand joined to a failed walker fill logs one event, its report
       none, and a new read of the line logs its own; a report driven in the
       cycle of a completion event, and reports at 0 to 11 cycles after the
       failed burst, each logged once with its line
16     back-to-back accesses to one set: three locked lines, then L1 demand
       and refetch misses to the set, prefetches into it from the set
       below, lock walker hits and invalidates by line, with AXI latency of
       2 to 6 cycles so that completions meet them; the locked lines are
       never read again
17     invalidate walk: stage C holds the command 515 cycles, an L1 request
       made during the walk misses after it, a prefetch fill ending during
       the walk is cancelled and not installed, a locked line is kept, one
       ``RDN_L1_CMD_INV_ALL`` is sent; a completion that waited is granted
       in the cycle the command leaves stage C and a waiting L1 request in
       the next cycle, and it misses
18     line state errors: a single-bit error corrected, reported once and
       written back; a double-bit error on a locked line reported as a tag
       and a lock loss, L1 invalidated, the line read again; a double-bit
       and a single-bit error found by the same walk
=====  ======================================================================

``rdn_l2_sva`` checks the L1, command and AXI handshakes, one line per ID,
one MSHR per line, no way reserved twice, no valid reserved way, at most
three owners per set, locks only on held lines, and no bus error report
while another waits. ``rdn_axi_sva`` checks
the AXI rules listed in the AXI master section. The results are listed
below.

==========================================  ===============================
Run                                         Result
==========================================  ===============================
Verilator, seeds 1 to 8                     pass
Verilator, random initial state             pass
four-state simulator, seed 1                pass
four-state simulator, random start          pass
L1 repair latency (phase 8)                 6 to 7 cycles
Line coverage of rtl/l2 and rtl/axi         97.7 % (1307 of 1338)
Protocol model                              no error, 6.7 million states
==========================================  ===============================

The simulation results are those of the design with the line state array
and phases 16 to 18, run by ``make sim`` and ``make sim4`` with
``TB=l2/tb_l2``. The protocol model was not run again, because it leaves
out the storage of the line state. The coverage figure was measured before
the second read of a failed prefetch was added and before the line state
moved into its array, and has not been measured since. The lines not covered
then were retries that need an exact collision: an L1 or
refetch request to a refetch-pending line while every MSHR is busy, a walker
lookup that meets a cancelled fill or is refused on a joined or
refetch-pending line, and an invalidate that finds the L1 command queue
full. Sixteen one-line faults were planted in the L2, its decision logic,
the slice and the master (ignoring locks, pins, joins, cancels or refetches,
dropping write-backs, tag writes or eviction invalidates, passing poisoned
data as good, lifting the outstanding limit or the lock limit, and a slice
that never stalls), and the testbench fails on each. Three more were planted
in the bus error events of a copy (a report lost when it meets a completion
event, every failed fill logged at completion, and the report of a shared
error logged again), and seed 1 fails on each.

Known limitations
-----------------

* An INV_ALL command stops stage A for its 515 cycles, so every L1 miss
  and lock walker line waits for the walk to end.
* A poison mark of stage E is dropped whenever stage C writes the line
  state in that cycle, also for another set, so a line that meets such a
  write is marked only at its next read.
* A double-bit line state error reports a lost lock even for a set that
  held none.

* A lock request from L1 (``RDN_L1_REQ_LOCK``) that misses, because the pin
  was lost to a tag error, fills the line without pinning it.
* The lock walker sends lock commands to L1 one at a time.
* Only one poisoned line is refetched without being accessed again.
* No formal proof of lock retention or exactly-once delivery has been run
  on the RTL yet.
