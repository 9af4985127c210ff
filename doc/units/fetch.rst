.. ===========================================================================
.. fetch.rst : instruction fetch unit and L1 instruction cache
.. ===========================================================================

===============================================
Redondo-DSP Fetch Unit and L1 Instruction Cache
===============================================

.. sectnum::

Design
======

``rdn_fetch`` reads 256-bit packets from the L1 instruction cache
(``rdn_l1i``), keeps them in an eight-packet fetch buffer and hands one
aligned bundle a cycle to decode. It predicts taken transfers with a 32-entry
branch target buffer (``rdn_fetch_btb``) and runs the two zero-overhead loops
speculatively in the aligner (``rdn_fetch_align``). The fetch pipeline has
three stages.

=====  ======================================================================
Stage  Work
=====  ======================================================================
F1     fetch address, BTB lookup, loop end prediction, L1 tag, data and
       check bit RAM reads
F2     tag compare, way select, syllable check, tag check, fetch buffer
       write or rewind
F3     bundle alignment from the buffer, loop end rule, ``fd_*`` outputs
=====  ======================================================================

The ``fd_*`` outputs are combinational from the F3 state and are registered by
decode. ``fd_valid`` is low in a cycle with ``ex_redirect_valid`` or
``wb_redirect_valid``. Syllables past ``fd_count`` read as zero.

The modules of the unit are listed below.

=====================  ==========================================================
Module                 Contents
=====================  ==========================================================
``rdn_fetch``          run control, redirects, F1 context, F2 stage, loop end
                       prediction
``rdn_fetch_btb``      branch target buffer
``rdn_fetch_align``    fetch buffer, aligner, speculative loop state, loop
                       replay
``rdn_l1i``            lookup, tag, data and check bit RAMs, F2 checks, valid,
                       lock and LRU bits, error events
``rdn_l1i_fill``       request choice, victim choice, way claim, fill beats,
                       repairs, failed fills
``rdn_l1i_cmd``        cache command sequencer and its tag lookup
=====================  ==========================================================

Ports
=====

The decode, redirect, BTB update and L2 ports are those of the fetch-to-decode
and L1-to-L2 interfaces (Redondo-DSP Unit Interfaces, sections Fetch to decode
and L1 to L2). ``rdn_fetch`` adds the ports below.

=================  =====  =====  =============================================
Port               Width  Dir    Meaning
=================  =====  =====  =============================================
core_run           1      in     fetch may run; a rising edge starts fetch
core_soft_reset    1      in     level, fetch pipeline held in reset
core_boot_addr     32     in     first fetch address after ``core_run`` rises
wb_bus_fault       1      in     a bundle took the instruction bus error
                                 exception at WB
err_valid          2      out    one-cycle error events, index 0
                                 ``RDN_ERR_L1I_DATA``, index 1
                                 ``RDN_ERR_L1I_TAG``
err_uncorr         2      out    uncorrectable, with ``err_valid``
err_synd           16     out    event 0 in bits 7:0, event 1 in bits 15:8
err_addr           64     out    event 0 in bits 31:0, event 1 in bits 63:32
=================  =====  =====  =============================================

The error events carry the values below.

======================  ===========  ========================  ===================================
Event                   Uncorr       Syndrome                  Address
======================  ===========  ========================  ===================================
syllable check          0            one bit per syllable of   packet byte address
                                     the packet that failed
tag single-bit error    0            tag SECDED syndrome       line byte address
tag double-bit error    1            tag SECDED syndrome       set index in bits 12:6, rest zero
======================  ===========  ========================  ===================================

Operation
=========

Fetch start and reset
---------------------

After ``rst_n`` or during ``core_soft_reset`` the fetch pipeline is idle and
``fd_valid`` is low. When ``core_run`` rises, fetch starts at
``core_boot_addr`` with the loop state taken from ``arch_loop_state``. While
``core_run`` is low, F1 issues no lookups and no bundle is presented. Core
soft reset leaves the cache contents, the BTB and any fill in flight alone.

Redirects
---------

A redirect empties the fetch buffer and restarts F1 in the next cycle. The
sources are listed below in priority order.

=======================  ==================================  =====================
Source                   Restart address                     Loop state
=======================  ==================================  =====================
``wb_redirect_valid``    ``wb_redirect_pc``                  ``arch_loop_state``
``ex_redirect_valid``    ``ex_redirect_pc``, or the loop     ``ex_redirect_loop``,
                         end rule applied to it when         updated by the rule
                         ``ex_redirect_seq`` is set          when ``seq`` is set
run start                ``core_boot_addr``                  ``arch_loop_state``
aligner resteer          PC of the next bundle               unchanged
=======================  ==================================  =====================

The aligner resteers fetch when the packet it needs is not the one in the
buffer, which happens after a wrong loop end prediction, a stale BTB entry or
a loop back edge with no copy of the body in the buffer. A resteer costs three
cycles.

An EX1 redirect must also be sent for a bundle whose transfer is taken but
whose ``fd_pred_taken`` is clear, even when ``fd_next_pc`` equals the target.
Fetch applied the loop end rule to such a bundle, so the loop state carried by
younger bundles is wrong although the address is right (a branch to the start
of a loop body, placed on its last bundle, shows it).

Branch prediction
-----------------

The BTB holds 32 entries of bundle PC and target, fully associative, filled
and cleared by ``btb_upd_*`` with round-robin replacement after the free
entries. Updates are registered and take effect two cycles after EX1. F1
looks up the packet it reads from its entry offset onwards, and the first
entry in program order wins. The packet is tagged with the prediction, and
F1 continues at the target.

A bundle that starts in the last three syllables of its packet may reach into
the next one. A new entry there makes F1 read the following packet before the
target. When the aligner sees the predicted bundle end inside its own packet,
it clears that flag in the entry, so later passes go straight to the target.
An entry whose PC is not the start of a bundle is dropped when the aligner
finds that the stream does not match.

The costs are listed below, in cycles lost at decode.

==========================================  ====================================
Case                                        Cost
==========================================  ====================================
taken transfer predicted by the BTB         0, when F1 can read the packets of
                                            the loop at one a cycle
EX1 redirect to a bundle in one packet      5 (3 in fetch, D and IS)
that hits in L1
EX1 redirect to a bundle across two         6
packets
aligner resteer                             3
==========================================  ====================================

Zero-overhead loops
-------------------

The aligner keeps the speculative loop state {LC1, LE1, LS1, LC0, LE0, LS0}.
Each bundle leaves F3 with the state before it on ``fd_loop_state``. For a
bundle not predicted taken, the loop end rule of ``rdn_loop_func.vh`` is
applied to its sequential next PC, and the resulting PC and state are used for
the next bundle and on ``fd_next_pc``.

When the first bundle of a loop body is aligned with its count not zero and
the body spans at most seven packets, the slot that holds it is pinned. Pinned
packets stay in the buffer, and a back edge continues from the pinned slot
with no cycle lost. F1 meanwhile fills the free slots with the code after the
loop and then stays idle. A pin is released when its count reaches zero, on
any redirect, or when the aligner moves seven slots past it.

Bodies longer than seven packets are followed in F1 instead: while such a
loop is active, F1 continues at the start packet after the packet that holds
the last syllable of the body. The last pass then ends in a resteer.

The loop costs are listed below.

==============================================  ================================
Case                                            Cost
==============================================  ================================
back edge, body of at most seven packets,       0, from the first pass on
any alignment, also across packets and lines
back edge, longer body                          0 from the second back edge
                                                on, once F1 runs ahead
last pass of a longer body                      3 (resteer)
``LOOP`` set-up (EX1 redirect)                  5
outer back edge after an inner ``LOOP``         3, because the redirect of the
                                                inner set-up drops the pins
==============================================  ================================

Fetch buffer and aligner
------------------------

The buffer holds eight packets, each with its address, fill status,
prediction and a flag that says it follows the previous packet in memory. F1
starts a lookup only when a slot is free for it after the packet in F2. The
aligner reads the bundle at its PC from the current packet and the next one,
counts its syllables up to the stop bit (four at most, ``fd_nostop`` when none
is set), and waits when the bundle runs into a packet that has not arrived.

L1 instruction cache
====================

Organization
------------

The cache parameters are listed below.

====================  =====================================================
Item                  Value
====================  =====================================================
size                  16 KiB, 128 sets of two ways, 64-byte lines
data                  two ``rdn_ram_sp`` of 256 x 256 bits, one per way,
                      addressed by set and packet
check bits            seven per syllable, two ``rdn_ram_1r1w`` of 256 x 56
                      bits, each mapped to two 128 x 64 register-file tiles
tags                  19 bits with 8 SECDED check bits per way, one
                      ``rdn_ram_1r1w`` of 128 x 54 bits holding both ways of
                      a set in one word, mapped to one 128 x 64
                      register-file tile
valid, lock, LRU      flops
fills                 one request outstanding, two 256-bit beats
====================  =====================================================

The valid and lock bits stay in flops. Invalidate-all and unlock-all clear
every set in one cycle, an invalidate of a line and a lock act on both ways
of a set in the cycle they run, and a tag double-bit error clears the valid
and lock bits of its way in its F2 cycle. None of these could wait for a RAM
read. A locked way that waits for its refetch is a way that is locked and
not valid, so the refetch-pending state needs no bit of its own. The LRU
bits are written by every hit and every fill and stay in flops with them.
The tags are written only when a way is claimed for a fill and when a
single-bit error is corrected, so they can live in a RAM.

Every lookup reads the tag word of its set, the packet of both ways and the
check bits of both ways in F1. F2 compares both tags with the lookup address
and takes the valid bits from the flops, selects the way that hit, checks the
syllables of the packet and decodes both tags. The packet goes to the fetch
buffer when one way hits and no check fails. Otherwise F2 rewinds (below).

The tag RAM is written as a whole word, so a write of one way carries the
other way's tag as last read or written. A claim writes the tag of its way
into the word that the request was chosen from, and a correction writes the
corrected tag into the word that F2 checked. Both words are current, because
every tag write of the set in between is forwarded into them (section
`Order of state writes and lookups`_).

The requirements ask for a parity bit per syllable with a refetch on an
error. Each syllable carries the seven check bits of the SECDED code of
Redondo-DSP Interface, section Storage code, in place of that bit, and they
are used for detection only, so the refetch rule is kept. F2 computes the
check bits of each syllable from the data read and compares them with the
stored ones, and any difference fails the syllable. Every error of up to
three bits in one syllable is found, two flips in one syllable included,
which parity let through. Each check bit covers at most 15 data bits, so a
syllable flag is four levels of two-input XOR and three of two-input OR,
against six XOR levels for the 33-bit parity it replaces. The flags of both
ways are formed side by side and the tag compare selects one set of them,
so the check does not wait for the compare.

Lookup ports
------------

``rdn_fetch`` drives ``rdn_l1i`` through the ports below. A lookup is made
in every cycle with ``lk_valid`` and ``lk_ready`` high. Its result comes in
the next cycle (F2) on ``f2_data`` and ``f2_rewind``.

===============  =====  ===  ==================================================
Port             Width  Dir  Meaning
===============  =====  ===  ==================================================
``lk_valid``     1      in   F1 lookup of the packet on ``lk_addr``
``lk_addr``      27     in   packet address, set in bits 7:1
``lk_flush``     1      in   redirect; the lookup of this cycle is dropped and
                             requests nothing
``lk_ready``     1      out  lookup taken; low while a fill beat or a command
                             tag read holds the RAM ports
``lk_fault``     2      out  kept status of a failed fill of this packet's
                             line; the lookup then reads nothing and ends in
                             a faulted packet, also with ``lk_ready`` low
``f2_data``      256    out  packet of the way that hit, valid when
                             ``f2_rewind`` is low
``f2_rewind``    1      out  the lookup in F2 missed, found a tag error or
                             found a syllable check error in the way that hit;
                             no packet is delivered, F1 must return to this
                             packet, and the lookup made in this cycle is
                             dropped
===============  =====  ===  ==================================================

``f2_rewind`` is a F2 result for every taken lookup that was not dropped by
``lk_flush`` or a rewind, and it is low in a cycle that follows no such
lookup. Fetch sends F1 back to the packet in F2 and drops the packet in F1,
so F1 retries a miss every second cycle until the line is present. A miss
therefore costs one cycle of F1 more than the L2 latency and the fill, and a
hit costs nothing.

Order of state writes and lookups
---------------------------------

A lookup sees every write of the tags, valid bits and lock bits made up to
and including its F1 cycle, and none made in its F2 cycle. The tag RAM is
read in F1 before the write of the same cycle lands, so a tag word written
in the F1 cycle of a lookup of the same set is forwarded to its F2 in place
of the word read. The valid and lock bits are read in F2 and show the writes
of the F1 cycle. No lookup is stalled for a tag write. The writes and the
cycles they are made in are listed below.

=============================  ======================  ==========================
Event                          Cycle of the write      State written
=============================  ======================  ==========================
way claim of a demand miss or  cycle after the         valid cleared, new tag
a lock preload                 request
way claim of a repair          cycle after the         valid cleared
                               request
fill completion                second beat written     valid set, lock set for a
                                                       lock preload, LRU
syllable check error           F2 of the lookup        valid cleared
tag single-bit error           F2 of the lookup        corrected tag
tag double-bit error           F2 of the lookup        valid and lock cleared
invalidate all or line,        execute cycle of the    valid, lock
unlock all                     command
lock line                      execute cycle, or a     lock set
                               cycle of its wait for
                               the request port
hit                            F2 of the lookup        LRU
=============================  ======================  ==========================

The outcomes for a lookup of the same set are listed below, where cycle t is
the cycle of the write.

=============================  ==============================================
Write in cycle t               Lookup of the same set
=============================  ==============================================
way claim                      A lookup with F1 in t or later misses in the
                               claimed way. A lookup with F1 in t - 1 or
                               earlier hits the old line, whose data stay in
                               the RAM until the first beat is written. For
                               a demand miss the lookup in t - 1 is dropped
                               behind the miss's own rewind.
fill completion                No lookup is taken in t, because the beat holds
                               the data RAM. A lookup with F1 in t + 1 or
                               later hits the new line.
syllable check error           The lookup in F2 rewinds and the lookup in F1
                               in t is dropped. The retry misses and requests
                               nothing while the repair waits or is in flight.
tag single-bit error           The lookup in F2 rewinds, the lookup in F1 in
                               t is dropped, and the retry with F1 in t + 1
                               gets the corrected word by forwarding and hits.
                               The error is reported once. If a way claim
                               writes the tag RAM in t, the correction is not
                               made and not reported, and the retry finds the
                               error again.
tag double-bit error           The lookup in F2 rewinds and the retry misses
                               in that way.
invalidate                     A lookup with F1 in t or later misses in the
                               ways made invalid. F1 is held in t - 1, the
                               read cycle of the command, and a lookup with
                               F1 in t - 2 or earlier hits and delivers its
                               packet.
lock, unlock                   No effect on the result. A demand miss in F2
                               in t whose victim is the way the lock command
                               locks in t is dropped, and the retry requests
                               the line again into the other way.
=============================  ==============================================

A line command reads the tag word of its set through the F1 port in the
cycle after it is taken, with ``lk_ready`` low, and acts in the next cycle
on the tags of the end of its read cycle (a tag write of that cycle is
forwarded) and on the valid and lock bits of the start of its execute cycle.
A way claimed in the execute cycle is never taken as a hit by a lock. While
a lock preload waits for the request port, the tag word it holds is updated
by every tag write of its set.

Misses and fills
----------------

A lookup that misses goes to F2, where it requests the line (kind demand) when
no request is outstanding, no repair waits and its tag check passed, and
rewinds. A lookup that is redirected in F1 or dropped behind a rewind
requests nothing. A line is therefore never held in both ways. The way to fill is chosen when the request is made, in this
order: a locked way that waits for a refetch of this line, the way that is not
locked, an empty way, then the LRU way. The LRU bit of a set points at the
way to replace, which is the other way after a hit and after a fill. The
chosen way is claimed in the next cycle: it is made invalid and its tag is
written, and the request is offered to L2 from that cycle on. The line is
installed, and locked for a lock preload, when its second beat is written
with status good or corrected.

A demand miss that is redirected in its F2 cycle is requested all the same,
because the redirect arrives too late in the cycle, and is dropped in the
next cycle. It is never offered to L2 and claims no way, and the next
request can be made in the cycle after the drop, so a miss after a redirect
is not delayed. A demand miss whose way is locked by a lock command in the
same cycle is dropped in the same way, and F1 asks for the line again. A
lock command never hits a way that is being claimed.

Fill beats wait in a two-beat buffer and are written to the data and check
bit RAMs ahead of any lookup, with ``lk_ready`` low, because every lookup
reads the data RAMs of both ways. A fill therefore holds F1 for two cycles.
A running loop replays its packets from the fetch buffer with F1 idle, so
it loses no cycle to a fill.

A fill with status poisoned or bus error is not installed. If it was a demand
or repair fill, the status is kept until the next lookup of that line, which
then hands a faulted packet to the buffer instead of requesting it again. The
first bundle that uses a faulted packet leaves fetch with ``fd_fault`` set and
a count of one, and fetch then stops until a redirect. A redirect clears the
kept status, so the next fetch of the line requests it again.

A bus error is logged only when a bundle takes it, because the fetch that
caused the fill may lie on a flushed path (the next line after a return at
the end of the code, for example). The aligner halts behind a bundle with a
fault until a redirect, so fetch holds the line of the one faulted bundle
that can reach WB. That is the line of the bundle's own packet, or of the
next packet for a straddling bundle. When the core takes the instruction
bus error exception at WB (``wb_bus_fault``), fetch pulses
``l1_fault_valid`` with that line on ``l1_fault_line`` in the next cycle,
and L2 logs it (L2 Instruction Cache, section Errors). A bundle that is
flushed or interrupted before WB sends no report, and the next fetch of the
line reads it again.

A fill still in flight at a redirect belongs to the flushed path. It is
installed when its status is good or corrected, but a poisoned or bus-error
status is dropped when it arrives, also in the cycle of the redirect, and
is never kept. No bundle of the flushed path can commit, so such a fill
raises no instruction machine check or bus error, and the next fetch of the
line misses and requests it again. For a poisoned line the error is logged
by L2 when it reads the line, and L2 refetches it (L2 Instruction Cache,
section Errors).

Errors and repair
-----------------

A failed syllable in F2 makes the way invalid (a locked way keeps its tag and
lock and waits for a refetch), requests the line again into the same way
(kind refetch) and sends F1 back to the failing packet. The packet behind it
is dropped. With the L2 returning the first beat six cycles after the request
is taken, the repaired bundle leaves fetch 14 to 18 cycles after the error is
found in F2 (``make test``, ``fetch/tb_fetch`` seed 1, with the bundle waiting
for the packet), against a limit of 40.

No repair is made when the way has already been given to another line, by a
fill in flight or by a request made in the same cycle (a lock preload that
chose the way as its victim). A refetch into that way would install the old
line under the new tag. The fetch is sent back as usual, misses, and requests
the line as a demand miss once the other fill has finished. A locked way is
never given to another line, so a locked line is always repaired in its own
way. With the L2 at six cycles, the packet of a line handled this way is back
in F2 at most 24 cycles after the error, and its bundle can leave fetch from
F3 in the next cycle.

A tag error in a valid or locked way of the set read in F2 sends F1 back the
same way, whether the lookup hit or not. A single-bit error is corrected and
written back to the tag RAM in its F2 cycle, unless a way claim writes the
RAM in that cycle. The correction is then left to the retry, which finds
the error again, and the error is reported only when the corrected tag is
written. A double-bit error makes the way invalid and unlocks it, because
its line is unknown, and is reported as uncorrectable.

Commands
--------

One command is taken at a time on ``l1_cmd_*``, and none in reset or in the
first cycle after it. Every command reads the tag word of its set in the
cycle after it is taken and acts in the cycle after that (section `Order of
state writes and lookups`_). ``l1_cmd_done`` pulses when the command has
finished, two cycles after it is taken, or after the fill for a lock
preload. The
commands act as listed below.

=================  =============================================================
Command            Action
=================  =============================================================
invalidate all     unlocked ways made invalid; with force every way made
                   invalid and unlocked
invalidate line    ways of the line made invalid unless locked; with force
                   also unlocked; a way whose tag fails its check counts as
                   the line
lock line          a hit is locked; a miss is filled with kind lock and locked;
                   no lock is set when the other way of the set is locked
unlock all         every lock bit cleared, lines stay valid
=================  =============================================================

An invalidate that covers a fill in flight lets the fill finish without
installing it, so a locked way that waits for its refetch keeps waiting.
Only a forced invalidate, unlock all and a tag double-bit error clear a lock.

Verification
============

``dv/fetch/tb_fetch`` drives ``rdn_fetch`` with an L2 model and an issue-side
model. The L2 model answers from a memory of instruction words after a set or
random latency, with request backpressure, gaps between beats, corrected
status, and poisoned or bus-error answers for chosen lines. The issue-side
model takes bundles with random stalls and checks each one against a trace
built by a program walker from the instruction set (bundle PC, syllables,
count, ``fd_nostop``, ``fd_loop_state``, and ``fd_next_pc`` for bundles that
are not control transfers). It sends the EX1 redirects and BTB updates of
the interface, with the added rule of section Redirects, and WB redirects at
chosen and random points, and for every faulted bundle. The bound checkers in
``rdn_fetch_sva.sv`` check bundle order, a stable bundle under stall, one
outstanding request, one lock per set, lock retention, refill of a locked way, no line in
both ways, no line left by an invalidate and the dropping of failed fills.

The test phases and their checks are listed below.

=====================  ==========================================================
Phase                  Checks
=====================  ==========================================================
loop shapes            bodies of one to four bundles at all 16 word offsets of a
                       line, one-bundle bodies across packets and cold lines,
                       loop ends across cold lines, long bodies; no bubble on
                       any back edge
BTB                    branch loops of one to four bundles at all 8 offsets; no
                       bubble once predicted; EX1 redirect to bundle in 3 fetch
                       cycles when warm
loop flushes           a mispredicted branch and a WB redirect at every position
                       of one- to four-bundle bodies
repair                 repair cost at most 40 cycles, plain and locked, after one
                       flip and after two flips in one syllable, with the
                       syllable named in the syndrome; locked line with a
                       poisoned refetch faults and is back in its locked way
                       afterwards
tag, bus error         single and double tag errors reported and survived; bus
                       error reaches the bundle, and every bus error taken at
                       WB is reported once on ``l1_fault_line`` with the line
                       of the faulted packet (checked in every phase, none
                       for a faulted bundle on a flushed path)
commands               lock, invalidate (plain and forced), unlock while running;
                       invalidates of a line 4 to 10 cycles after its request,
                       so that they meet its fill in every cycle
random                 random programs, stalls, latency, redirects, injected
                       check bit, data and tag errors and two flips in one
                       syllable, poisoned lines, racing
                       commands and stale BTB entries
resets                 soft reset and ``rst_n`` in mid-traffic, a command in the
                       first cycle after reset
=====================  ==========================================================

``dv/fetch/tb_fetch_loop_end`` runs nested loops that share one end address
and checks that the last pass of loop 0 is also a pass of loop 1, as the
loop end rule of the instruction set says. It passes.

``dv/fetch/tb_l1_race`` drives ``rdn_l1i`` alone, with the lock checker
``rdn_l1i_props_sva.sv`` bound in and an L2 model that answers six cycles
after each request. Line X is locked in way 0 of set 5, and line Y is filled
into way 1 with one check bit of its first packet flipped. A lock preload of
line Z of the same set is then sent, and Y is looked up 0 to 5 cycles after
the command. Every case checks that Y, Z and X read back their own packets,
that X stays locked in way 0, that the error is reported at most once, and
that Y is back in F2 within 39 cycles of the error, one cycle less than the
repair limit because the bundle leaves fetch from F3. Each offset is run a
second time with Y looked up once and not again, as after a redirect, and Z
must then read back as Z 40 cycles after the preload has finished. The test
fails unless the error is found in the first request cycle of the preload in
at least one case.

The cases and their results are listed below.

======  ===============================  ======================================
Offset  Check error found in F2          Y back in F2 after the error
======  ===============================  ======================================
0       before the preload request       13 cycles, repaired in way 1
1       in the preload request cycle     24 cycles, fetched again after a miss
2       in the preload request cycle     24 cycles, fetched again after a miss
3       during the preload fill          23 cycles, fetched again after a miss
4, 5    not found, way 1 already taken   (lookup misses)
======  ===============================  ======================================

``dv/fetch/tb_l1_meet`` drives ``rdn_l1i`` alone with the same L2 model and
checks the order of section `Order of state writes and lookups`_ at the L1
ports. Line X is locked in way 0 of set 5 and line A is valid in way 1. The
cases are listed below.

=====================  ========================================================
Case                   Checks
=====================  ========================================================
claim                  A lock preload of line Z claims way 1 while A is looked
                       up in every cycle. Lookups with F1 before the claim
                       cycle (the first cycle of ``l1_req_valid``) hit A, and
                       those from the claim cycle on miss. Both the lookup in
                       the cycle before the claim and the one in the claim
                       cycle must be taken.
fill completion        Z is looked up in every cycle during its fill. The
                       beats hold F1, and the lookup in the cycle after the
                       last held cycle hits Z.
invalidate             An invalidate of A is sent while A is looked up in
                       every cycle. No lookup is taken in the read cycle, the
                       lookup in the cycle the command was taken hits, and
                       those from the execute cycle on miss.
correction and claim   One tag bit of X is flipped, and X is looked up only
                       in the cycle before the claim of a lock preload of Z,
                       so that its tag error is found in the claim cycle. No
                       error is reported then, the retry corrects the tag and
                       reports it once, and X keeps its lock.
=====================  ========================================================

``dv/fetch/tb_l1_replace`` drives ``rdn_l1i`` alone with the same L2 model.
Lines A and B of one set are filled, and then A and a third line C of the
set are fetched in turn four times. Only the first fetch of C may miss, so
the test requires exactly three requests. It then looks up a fourth line D
with a redirect in its F2 cycle and requires that no request reaches L2 and
that A and C still hit, and that D is requested once when it is looked up
without a redirect.

``dv/fetch/tb_l1_wrong_path`` drives ``rdn_l1i`` alone with an L2 model that
answers six cycles after each request, with a chosen status. A demand miss
gets a poisoned or bus-error fill, and a redirect follows the miss after 2
to 16 cycles, so that it comes before the fill, in the cycle the fill
completes and after it. The line is then looked up again with no request in
between, and the lookup must miss, request the line a second time and read
it back, with no faulted packet. Without the redirect the lookup must get
the kept status and make no request. The test fails unless a redirect met
the completing fill in at least one case for each status.

Every testbench runs in the simulator and the four-state simulator, also from
a random initial state.

Known limitations
=================

* The outer back edge of a loop that sets up an inner loop costs three cycles
  on every outer pass, because the inner ``LOOP`` redirect empties the buffer.
* A predicted branch loop whose packets outnumber its bundles, such as a
  one-bundle loop that straddles two packets and ends in a branch, loses
  cycles, because F1 reads one packet a cycle.
* A miss is retried in F1 every second cycle, because F1 runs ahead of the
  tag compare in F2, so the first hit after a fill may come one cycle later
  than with the compare in F1.
* The EX1 redirect, with the loop end rule applied to it, reaches the F1
  address and the loop state in the same cycle, so the issue unit must drive
  ``ex_redirect_*`` early in EX1.
* The exit cost of a pinned loop has not been measured.
