.. ===========================================================================
.. formal.rst : SymbiYosys proofs of caches, frame FIFO and slot map
.. ===========================================================================

==========================
Redondo-DSP Formal Proofs
==========================

.. sectnum::

Design
======

Each proof wraps one unit in a harness that drives every input freely within
the documented handshakes and states the properties as immediate assertions,
because Yosys reads only immediate assertions and a clocked
``assert property`` of one expression. The same properties are written again
as concurrent SVA in bound checkers, which run in the unit testbenches in
both simulators (section `Simulation checkers`_).

A prove task (every task whose name starts with ``prove``) is unbounded.
It uses ABC's PDR engine, or k-induction with Yices or Boolector where the
harness carries the invariants that make the induction step hold. A
``cover`` task searches from reset to a stated depth and shows that the
traffic the properties speak of is reachable. A property that no unbounded
engine settles within its time limit would be checked by a ``bmc`` task to
a stated depth, with the reason given here. No property needs one at
present.

The proofs are listed below.

=========  ==================  ==============================  =====================
Folder     Unit                Size in the proof               Tasks
=========  ==================  ==============================  =====================
l1_lock    ``rdn_l1i``         2 sets (``SET_W`` 1), 2 ways    prove, prove_refill,
                                                               cover
l2_fill    ``rdn_l2``          4 sets (``SET_W`` 2), 4 ways,   prove_mshr,
                               4 MSHRs                         prove_answer,
                                                               prove_request,
                                                               prove_progress, cover
fifo       ``rdn_frame_fifo``  4 frames of 2 slots, 3 data     prove, cover
                               bits and 7 check bits
slotmap    ``rdn_tdm_serial``  full size, slave and master     prove, cover
=========  ==================  ==============================  =====================

Three proofs run at a reduced size, for the reasons given in section
`Abstractions`_ and in the FIFO section. The slot map proof runs at full
size.

Results
=======

``make formal`` ran every task below on a clean clone of the design as
released, with ``JOBS`` at eight, so four proofs at a time and two tasks of
each at a time, while the test command's coverage and mutant runs shared
the machine. The three ``l1_lock`` rows were measured later by
``make -C dv/formal l1_lock SBY_JOBS=2``, after the invariants of section
`L1 lock retention`_ were added, on a machine shared with other jobs. The
times are wall-clock times of each task as sby reports them.

==========================  =======================  ================  =====  =========  =====  ============
Task                        Properties               Engine            Depth  Unbounded  Time   Result
==========================  =======================  ================  =====  =========  =====  ============
``l1_lock`` prove           4 of 8                   abc pdr           none   yes        33 s   pass
``l1_lock`` prove_refill    4 of 8, 35 invariants    smtbmc boolector  4      yes        33 s   pass
``l1_lock`` cover           2 cover points           smtbmc boolector  20     no         43 s   pass
``l2_fill`` prove_mshr      13 of 25, 12 invariants  smtbmc yices      3      yes        138 s  pass
``l2_fill`` prove_answer    2 of 25                  abc pdr           none   yes        140 s  pass
``l2_fill`` prove_request   3 of 25, 21 invariants   smtbmc yices      2      yes        145 s  pass
``l2_fill`` prove_progress  3 of 25                  abc pdr           none   yes        167 s  pass
``l2_fill`` prove_read      4 of 25                  abc pdr           none   yes        562 s  pass
``l2_fill`` cover           3 cover points           smtbmc boolector  24     no         357 s  pass
``fifo`` prove              4, 27 invariants         smtbmc yices      8      yes        15 s   pass
``fifo`` cover              3 cover points           smtbmc yices      36     no         161 s  pass
``slotmap`` prove           2, 7 invariants          smtbmc yices      4      yes        7 s    pass
``slotmap`` cover           2 cover points           smtbmc yices      48     no         11 s   pass
==========================  =======================  ================  =====  =========  =====  ============

The L2 proofs read the line state array through a stand-in with free
contents and include ``progress_walk``, the bound of the invalidate walk.
The L1 proofs read the tag array through a stand-in that holds what was
written. When the tags first moved into RAM, the induction step of
``prove_refill`` had not ended after 18 minutes. With the invariants that
keep every tag in use to the two low tag bits (section `L1 lock
retention`_) it ends in under a minute, so the task is part of ``make
formal`` again. ``make -C dv/formal l1_lock SBY_JOBS=2`` took 44 s of
wall-clock time for its three tasks.

The depth of a k-induction task is the induction length. Its base case runs
to the same depth, and the two together cover every depth. ``make formal``
took 563 s of wall-clock time, the length of ``l2_fill``, in the run of the
table, which left ``prove_refill`` out. The whole of ``make formal`` was
not run again with it. Across the tasks of the table, all 39 properties
are proven unbounded: 8 of the L1, 25 of the L2 (the per-ID properties
counted once per ID), 4 of the FIFO and 2 of the slot map.

The time limits are set in each ``.sby`` file: 300 s for each of the three
L1 tasks, 600 s for the L2 tasks but
1,500 s for ``prove_read`` and 1,200 s for ``cover``, which take the line
state array and its walk, 120 s and 480 s for the FIFO prove and cover,
and 120 s for both slot map tasks. A limit is wall-clock time, so a
heavily loaded machine can make a task time out, which fails
``make formal``.

Running
=======

``make formal`` runs every proof, and ``make -C dv/formal l1_lock`` (or
``l2_fill``, ``fifo``, ``slotmap``) runs one. ``SBY_JOBS`` sets the tasks run
at once (2 by default). Results go to ``build/formal/<proof>_<task>``. Every
task has a time limit in its ``.sby`` file, and sby exits nonzero on a
failed property, an undecided proof or a time-out, so each of them fails
``make formal``.

This was checked with a small test design run through the same makefile
rule. A bounded task that reached its time limit ended with sby exit code
8, and a k-induction whose step failed while its base case passed ended
undecided with exit code 4. Both stopped ``make`` with an error, and so
did a run of two tasks in which only one was undecided.

Abstractions
============

The RAM wrappers ``rdn_ram_sp`` and ``rdn_ram_1r1w`` are replaced by
``rdn_ram_free.sv`` and ``rdn_ram_1r1w_free.sv``, which ignore writes and
return a free value on every read. A property that holds with them holds
for every RAM content, including single- and double-bit errors in the L2
tags, data and line state. For the line state this includes words the
design never writes, such as four locked ways in a set. A stand-in that
kept the written line state made ``prove_answer`` time out at 600 s,
against under one minute with the free one, so the L2 harness reads its
own stand-in of ``rdn_ram_1r1w`` with free contents. L1 packets read as
zero, because the free check bit arrays already produce every check result
and a free 256-bit word only slows the solver. The L1 tag array is the one
exception in the L1 harness. Its stand-in (every ``rdn_ram_1r1w`` that is
not 56 bits wide, the width of the L1 check bit arrays) holds what was
written, returns the old word when its address is written in the cycle of
the read, as the register-file macro does, and starts with free contents,
so the lock properties speak of the tags the cache stored.

``rdn_l1i`` and ``rdn_l2`` take a ``SET_W`` parameter for the proofs, with
the default sizes unchanged (128 and 512 sets). At full size, bounded model
checking of the L1 reached 9 cycles in three minutes, which is shorter than
one lock preload and its fill. At full size the L2 model was still being
built after three minutes. Sets share nothing but invalidate-all and
unlock-all, which two sets already exercise. In the L1 harness the addresses
use the two low tag bits only, giving four lines per set. Tags are only
compared and protected, so four lines show every case.

The FIFO proof replaces ``rdn_sync`` with ``rdn_sync_skew.sv``. A bit that
changed in the proof step just before a capturing edge may resolve to its
old or its new value, each bit on its own, and earlier changes are always
taken correctly. The model keeps the value of one step earlier in a
global-clock flop (``rdn_step_delay.il``), because the Verilog reader has no
global clock. Either side may step any number of times between two edges
of the other, so the proof holds for every ratio of the two clocks.

L1 lock retention
=================

Environment
-----------

The harness assumes the rules listed below and leaves every other input free.

================================  ===========================================
Input                             Rule
================================  ===========================================
``rst_n``                         low in the first cycle, free afterwards
``lk_valid``, ``lk_addr``,        free
``lk_flush``
``l1_req_ready``                  free
``l1_rsp_*``                      two beats after each request taken, beat 0
                                  first, gaps allowed, one status for both,
                                  any status (good, corrected, poisoned, bus
                                  error), free data
``l1_cmd_*``                      held until ``l1_cmd_ready``, operations 0
                                  to 3, free force and address
================================  ===========================================

Properties
----------

The properties below are checked for one set and way chosen by the solver,
which covers every set and way. A lock may be dropped only by unlock-all, a
forced invalidate-all, a forced invalidate of the line, or a tag double-bit
error of that way. Tag errors are not injected, because the tag array
stand-in holds exactly what the design writes.

============================  ================================================  ============
Property                      Statement                                         Task
============================  ================================================  ============
``one_lock``                  at most one locked way per set                    prove
``lock_kept``                 a locked way stays locked unless dropped as       prove
                              above
``tag_kept``                  a locked way keeps its tag under the same rule    prove_refill
``refill_own_way``            a request for a line that has a locked way        prove_refill
                              fills that way
``install_tag``               a way becomes valid only in the cycle after a     prove_refill
                              fill of the line its tag names completes in it
``install_not_locked_twice``  a line is never installed beside a locked         prove_refill
                              copy of itself
``beat_empty_way``            fill data is never written into a valid way       prove
``one_request``               L1 has one request outstanding (harness)          prove
============================  ================================================  ============

``prove`` proves four properties with PDR, and ``one_lock`` for every set at
once (``set_one_lock``). ``prove_refill`` proves the other four by
k-induction and takes the first four and ``set_one_lock`` as assumptions,
which is sound because PDR shows that they hold in every reachable state.
PDR alone had left these four undecided after 900 s.

The 35 invariants of ``prove_refill`` are assertions of the harness, so
the task proves them too, and they hold for every set and way. No
assumption is made about the tag array beyond the stand-in described in
section `Abstractions`_. The invariants are listed below.

* Each tag of a valid or locked way, of the way of a fill in flight and of
  a waiting repair carries correct check bits, because the tags are never
  reset and only the cache writes them.
* The tags of valid or locked ways and the lines of a fill in flight, a
  waiting repair, the lookup in F2 and a command past its idle state use
  only the two low tag bits, as the harness's addresses do. The check
  bit encoders of the induction step then see two free bits instead of 25.
  A run at depth 1 with Yices and every invariant but these five was
  stopped after ten minutes without a result.
* A set holds a line in at most one of its ways that are valid or locked.
* The way of a fill in flight holds the fill's tag, also in the cycle of a
  repair's claim, which writes no tag. The other way holds no copy of that
  line, and after the claim the fill's way is not valid.
* A claim of this cycle comes from a request that L2 has not yet taken,
  and is never both a repair and dropped. It finds no copy of its line in the
  other way, and a claim of a locked way finds the way not valid and
  keeps its tag.
* A waiting repair keeps the tag of its way, whose valid bit is clear. Its
  line has no copy in the other way, and a fill in flight uses neither its
  line nor its way.
* The tag word used in F2, the word held by a command from its execute
  cycle on and the word held for a claim each equal the stored word of
  their set, and no lookup is in F2 in the execute cycle of a command.
* Fill beats wait only for the fill in flight after its request was taken,
  and beat 1 comes after beat 0.
* The set and way that the properties check are chosen once, in the first
  cycle.

The case of the counterexample below was applied to a copy of
``rdn_l1i_fill``, the same-cycle yield of the repair taken out. On that
copy the induction step of ``prove_refill`` fails on ``repair_way_free``,
and the same task run by hand in bmc mode to depth 18 fails the same
invariant from reset at step 15. The cover task reaches a lock preload
installed in 9 cycles and a refetch of a locked way in 9.

Counterexample
--------------

``install_tag`` failed in a directed simulation of ``rdn_l1i`` with the bound
checker. A parity repair that was registered in the same cycle as a lock
preload request took the way that the preload had just chosen.

* Stimulus: line X is locked in way 0 of a set. Line Y of the same set is
  filled into way 1, and a parity bit of its first packet is flipped. A lock
  preload of line Z (same set) is sent, and Y is looked up so that its
  parity error is found in F2 in the first cycle of the preload's request
  state.
* Expected: Y is repaired into way 1 or dropped, and a later lookup of Z
  returns the packet of Z.
* Seen: the preload chose way 1 (way 0 is locked) and wrote tag Z, and the
  repair of Y was registered in the same cycle, because it checked only
  fills already in flight. After the Z fill, the repair refetched Y into way
  1 without writing its tag. Way 1 ended valid with tag Z and the data of Y,
  so a lookup of Z returned Y's packet with good parity.

The repair now yields to a request issued to its way in the same cycle, and
the fetch replays as an ordinary miss. The directed test
``dv/fetch/tb_l1_race`` reproduces the case and passes on the current design,
and ``prove_refill`` now covers it.

L2 fill delivery
================

Environment
-----------

The harness assumes the rules listed below.

================================  ===========================================
Input                             Rule
================================  ===========================================
``rst_n``                         low in the first cycle, free afterwards
``l1_req_*``                      held until ``l1_req_ready``, kinds 0 to 2,
                                  no request while one is outstanding
``l1_cmd_ready``                  free
``l1_cmd_done``                   only while a command taken is not yet done
``l2_ar_ready``                   free
``l2_r_*``                        only for an ID with an open read, four beats
                                  with ``l2_r_last`` on the fourth, held until
                                  ``l2_r_ready``, any response code, free data,
                                  IDs interleaved
``rb_*``                          held until ``rb_ack``, dropped the cycle
                                  after it, free address and data
================================  ===========================================

Properties
----------

The harness follows every MSHR through allocation, read address, four beats,
completion grant and completion. The properties are listed below.

=======================  ======================================================  ==========
Property                 Statement                                               Task
=======================  ======================================================  ==========
``id_busy``              an MSHR is busy exactly from allocation to the end of   prove_mshr
                         its completion (one per ID)
``id_beats``             each read beat is counted once by its MSHR (one per     prove_mshr
                         ID)
``alloc_free``           only a free MSHR is allocated                           prove_mshr
``ar_once``              one read address per allocation, so one read per ID     prove_mshr
                         is in flight and at most four
``cpl_after_read``       a completion enters the pipeline only after its last    prove_mshr
                         beat
``cpl_grant_once``       a completion enters the pipeline once                   prove_mshr
``cpl_leave_once``       a completion leaves the pipeline once, after entering   prove_mshr
``rsp_requested``        L1 beats only for an outstanding request                prove_request
``rsp_first``            the first beat of an answer is beat 0                   prove_answer
``rsp_second``           beat 1 follows beat 0 in the next cycle with the same   prove_answer
                         status
``rsp_line``             the answer carries the requested line                   prove_request
``req_ready_idle``       a new request is taken only after the last answer       prove_request
``progress_grant``       while a finished read waits, at most 5 cycles in a      prove_progress
                         row pass without a completion grant outside an
                         invalidate walk
``progress_stage_c``     stage C holds a request at most 5 cycles in a row       prove_progress
                         outside an invalidate walk
``progress_walk``        an invalidate walk holds stage C at most ``SETS`` + 2   prove_progress
                         cycles in a row (6 in the proof)
``progress_read``        a finished read is granted within 16 cycles (one per    prove_read
                         ID), counted from the end of an invalidate walk
=======================  ======================================================  ==========

``prove_mshr`` proves the 13 MSHR and completion properties by k-induction.
Its invariants are assertions of the harness. Per ID, the harness's read
state agrees with its open read and its beat count is zero outside a read,
an allocated MSHR has zero beats and its read address still pending or on
the bus, a pending address belongs to an allocated MSHR, a finished read
is in the done state, and a granted completion is in the done state and
marked as taken in its MSHR until the MSHR is freed. Across the IDs, a read
address on the bus belongs to an allocated MSHR, and a completion in stage
B or C of the pipeline was granted, for a different MSHR in each stage.
``prove_answer`` proves ``rsp_first`` and ``rsp_second`` with PDR. PDR
alone did not settle ``cpl_grant_once`` and ``req_ready_idle`` together
within 300 s, and took 414 s for ``id_beats`` of ID 2 on its own.

``prove_request`` proves ``rsp_requested``, ``rsp_line`` and
``req_ready_idle`` by k-induction at depth 2. It takes the properties and
invariants of ``prove_mshr`` and ``prove_answer`` as assumptions, which is
sound because those tasks prove them in every reachable state without
assuming these. Its invariants (``answer_*``) place the one outstanding L1
request in exactly one of these places:

* held for arbitration, asleep after a retry, or in stage B or C,
* joined to one busy MSHR,
* an answer in stage D, or an answer in stage E at beat 0 or beat 1.

The invariants tie the line of each of these places to the requested line
and the busy flag of the request port to the harness state, give each valid
stage B or C exactly one source, and state that the cycle after a reset
starts empty. A bounded run from reset of the same task with one more
assertion that the harness never reaches its beat 1 state fails at step 17,
so the assumptions leave answers reachable.

``prove_progress`` proves ``progress_grant`` and ``progress_stage_c`` with
PDR and takes the properties and invariants of the three tasks above as
assumptions. Each counts the cycles in a row in which a finished read waits
and no completion is granted, or stage C does not pass its request on, and
the count must stay below 6. Completions take the arbiter ahead of every other source, and stage C
stalls only for the second beat of an answer and for the write-back of a
corrected line, so neither bound depends on the AXI or L1 inputs.

A finished read of a higher ID also waits while lower IDs are granted.
``prove_read`` bounds this wait for every ID with PDR, counting the cycles
from the last beat of its read to its grant, and takes every other property
of the harness as assumptions, including the two above. Without them, the
same per-ID counts and a count for the L1 answer, given to PDR in one task,
were left partly undecided at the limit of 600 s.

The time from the grant of a completion to its answer has no proof of its
own. Stage C is bounded by ``progress_stage_c``, and stages B, D and E are
not bounded by any property, so no proof states a bound from the last beat
of a fill to the L1 answer.
That a request is answered at all also needs the AXI slave to return its
data, which is a liveness property of the environment and is not proven
here.

The cover task reaches four MSHRs busy (12 cycles), an L1 miss answered
(14) and a bus-error answer (17).

Frame FIFO
==========

The harness drives ``rdn_frame_fifo`` with two free clocks (sby's
``multiclock``). A writer fills two-slot frames with a sequence number and
its complement, with parity, and commits each frame. A reader checks each
slot of the head frame against the next expected number and releases the
frame. Both sides are held in reset until each has been clocked in reset
after the other has settled, as the port reset handshake holds them, and
``wr_go`` and ``rd_go`` let each side idle in any cycle.

The properties are listed below.

=================  ============================================================
Property           Statement
=================  ============================================================
``read_in_order``  every slot read is the next frame in order, so no frame is
                   dropped or read twice, and its data is the data written
``read_clean``     the head frame is reported neither uncorrectable nor
                   corrected
``read_parity``    every sample read has even parity
``occupancy``      the frames written and not yet released never exceed four
=================  ============================================================

The FIFOs of a port hold 4 frames of 16 slots, each a 32-bit sample stored
with seven check bits. The pointers, the full and empty flags and the
crossing do not depend on the slot count or the sample width, so two slots
of three data bits, stored with their seven check bits, show every case.
Samples with bad parity and stored bits flipped after the write are not
driven by this harness. They are checked in simulation only.

The invariants that the induction step needs are assertions of the harness
as well. They tie the harness counters to the FIFO counters and the Gray
codes to the binary counters, keep each synchronizer stage between the
older and the newer pointer of the other side, bound the writer's view of
the reader by the room it found, and state that every committed frame, and
the first slot of the frame being written, holds its expected data with
the check bits of the encoder. The
cover task reaches a full FIFO (31 steps), two commits between two read
edges (25) and two releases between two write edges (27). With a full flag
that compares one pointer bit too few, so that the writer may overrun the
reader, the proof fails.

Slot map after resync
=====================

The harness runs ``rdn_tdm_serial`` with FSYNC and SDIN free in every cycle
and every configuration register free but constant: slave or master, 1 to
16 slots, every slot width including the reserved value, either FSYNC
delay, any enables and any slot-to-position map. In a slave the reference
position restarts at every FSYNC edge (at the FSYNC bit, or at the last bit
of the last slot with the one-bit delay) and counts on from there. In a
master it starts at slot 0, bit 0 after reset and ignores ``fsync_in``,
because a master makes its own frame timing. Each sample write must be
expected by the reference (``write_expected``: the reference is at the end
of an enabled slot) and land on the position that the map gives for the
reference slot (``write_position``). An early, late or missing FSYNC
restarts the slave reference, so the proof covers every resync.

The invariants state that a tracking port, and a master port in every
cycle, is at the reference position and that a frame is live only while
the port tracks. The cover task reaches a slave write to a position other
than 0 after a resync in 20 cycles and a master write to such a position in
17. With the bit count restarted one bit late after an acquire with the
one-bit FSYNC delay, the proof fails. With the bit count of a master
starting at 1 after reset, applied to a copy of the RTL, the induction
fails at once on ``master_bit``, and a bounded run without the invariants
fails ``write_expected`` at step 17. The ``fsync_out`` pin of a master is
not checked here.

Simulation checkers
===================

The bound checkers below carry the same properties as concurrent SVA. The
L1 and slot map checkers state every property of their proofs. The L2
checker states the 24 properties of its proof, and the FIFO checker states
order, data and occupancy. ``read_clean`` and ``read_parity`` of the FIFO
proof have no simulation form, because ``tb_tdm_port`` flips stored bits
and writes samples with bad parity on purpose.

The FIFO checker keeps a queue of committed frames, checks that no frame is
released before it is committed and that the head frame read is the oldest
committed frame, slot by slot. A sample read at a position named in
``rd_check`` must equal the sample written, with a single flipped bit
corrected. Otherwise the FIFO must report the frame uncorrectable and the
sample must leave with bad parity, which also holds for a sample damaged
after its frame was judged. The slot map checker follows the proof's
reference position, for a slave port and for a master port. The L2
checker counts the same waits as ``progress_grant``, ``progress_stage_c``
and ``progress_read`` and holds them to the same limits.

==================================  ====================  ===================================
Checker                             Bound to              Testbenches
==================================  ====================  ===================================
``rdn_l1i_props_sva.sv``            ``rdn_l1i``           ``fetch/tb_fetch``,
                                                          ``fetch/tb_l1_race``,
                                                          ``fetch/tb_l1_replace``,
                                                          ``fetch/tb_l1_wrong_path``
``rdn_l2_props_sva.sv``             ``rdn_l2``            ``l2/tb_l2``
``rdn_frame_fifo_props_sva.sv``     ``rdn_frame_fifo``    ``tdm/tb_tdm_port``
``rdn_tdm_slotmap_sva.sv``          ``rdn_tdm_serial``    ``tdm/tb_tdm_port``
==================================  ====================  ===================================

The testbenches of the three changed checkers were run with them, seed 1,
by ``make sim``, ``make sim4`` and ``make sim4 RANDINIT=1``. Their results
are listed below. The fetch testbenches were not run again, because their
checker did not change.

==========================  ===================================================
Testbench                   Result
==========================  ===================================================
``l2/tb_l2``                pass in Verilator, four-state and random start
``tdm/tb_tdm_port``         pass in Verilator, four-state and random start
==========================  ===================================================

Each changed checker was run once in its testbench against a fault applied
to a copy. With the inverted parity of an uncorrectable head sample taken
out of a copy of ``rdn_frame_fifo``, the FIFO checker failed 103 times in
``tb_tdm_port``. The earlier form of the check accepted any sample of a
frame reported uncorrectable, so it cannot catch this fault. It was not run
against it. With the reference of a master port started one bit late in a
copy of the slot map checker, its two assertions failed 2,148 and 2,131 times in the master phases of
``tb_tdm_port``. With the progress limit lowered from 6 to 2 in a copy of
the L2 checker, ``progress_grant`` failed once in ``tb_l2``, and with a
limit of 1 it failed 90 times and ``progress_stage_c`` 7 times. With the
read limit lowered from 16 to 2, ``progress_read`` failed once, and with a
limit of 3 it passed. The longest waits in ``tb_l2`` are therefore 2
cycles for a grant and for the read of one ID, and 1 cycle in stage C.

Equivalence of split units
==========================

The DMA, the data memory, the issue logic and the L2 were split into
smaller modules without a change of behaviour. Each unit top after the split is
proved equal to the same top before it by ``dv/equiv/equiv_rtl.py``, which
exports the earlier RTL from git and runs eqy on the two. Both designs are
flattened and their arrays are taken apart into registers. The RAM macros
and the unchanged modules named in the table stay black boxes, whose pins
are compared. Every register of the earlier top is matched to one register
of the new top, by name or by a rule of the unit's ``.rules`` file, and eqy
cuts both designs at the matched nets.

Each partition is proved by eqy's ``sby`` strategy, k-induction of depth 8
with the ``smtbmc yices`` engine and a limit of one hour per partition.
The run passes only when every partition is proved. A partition that is
found not equivalent, is left undecided or runs out of time fails the run,
and the script lists each such partition with its verdict. The ``sat``
strategy can still be selected, but it is not used for the results below
because it passed a fault in the next state of a matched register (section
`Planted faults`_).

The options of the script are listed below.

==================  =========================================  ============
Option              Meaning                                    Default
==================  =========================================  ============
``--top``           unit top, the same name in both designs    none
``--flist``         file list of the new design                none
``--rev``           revision of the earlier design             ``main``
``--rules``         file of ``gate-match`` rules               none
``--blackbox``      modules kept as black boxes                none
``--strategy``      ``sby`` or ``sat``                         ``sby``
``--depth``         induction depth                            8
``--timeout``       seconds for one partition, 0 for no limit  3600
``--jobs``          partitions proved at once                  2
``--partition``     patterns of the only partitions to prove   all
``--gate-root``     tree that holds the new RTL                ``.``
``--gate-rev``      revision that holds the new RTL            none
==================  =========================================  ============

Proof results
-------------

Each proof below compares the RTL of this release with the revision just
before the unit's split. The RTL of the DMA has changed since its split in
a port comment of the frame buffer only, and the other units have not
changed since their splits. The mover is proved on its own, and the DMA
top keeps it as a black box. The L2 sources, MSHRs and stage C decision
moved into ``rdn_l2_lookup`` unchanged, and their black boxes are matched
to the earlier instances by rule. Every proof ran with ``--jobs 2`` while
other jobs shared the machine, except that of the mover, which ran with
``--jobs 3``.

===================  ======================================  ========  ========  ==========  ======
Top                  Black boxes                             Compared  Strategy  Partitions  Result
                                                             against
===================  ======================================  ========  ========  ==========  ======
``rdn_dmem``         ``rdn_dmem_bank``, ``rdn_dmem_csr``,    e599c74   sby       213         pass
                     ``rdn_dmem_errq``, ``rdn_dmem_init``,
                     ``rdn_secded_enc``
``rdn_dma``          ``rdn_dma_mover``                       95cd8f6   sby       411         pass
``rdn_dma_mover``    none                                    95cd8f6   sby       332         pass
``rdn_issue``        ``rdn_issue_steer``,                    6e61e6b   sby       75          pass
                     ``rdn_issue_stages``,
                     ``rdn_issue_lock``, ``rdn_commit``,
                     ``rdn_branch``
``rdn_l2``           ``rdn_l2_tags``, ``rdn_l2_data``,       475516b   sby       92          pass
                     ``rdn_l2_sets``, ``rdn_l2_state``,
                     ``rdn_l2_front``, ``rdn_l2_mshr``,
                     ``rdn_l2_decide``, ``rdn_l2_cmdq``,
                     ``rdn_l2_ctrl``, ``rdn_l2_events``
===================  ======================================  ========  ========  ==========  ======

All 332 partitions of the mover were proved by k-induction in one run on
commit 87ad579, in 25 minutes, and none took more than 78 seconds. An
earlier run on the same RTL of the mover, which has not changed since
commit edfbb99, proved 254 partitions and did not reach the other 78.
Because that run kept no list of the partitions it proved, every partition
was run again.

A unit is checked with, for example::

    python3 dv/equiv/equiv_rtl.py --top rdn_dma --flist rtl/dma/dma.f \
        --rev 95cd8f6 --rules dv/equiv/rdn_dma.rules --blackbox rdn_dma_mover

The mover is checked in the same way with ``--top rdn_dma_mover`` and
``--rules dv/equiv/rdn_dma_mover.rules``, and no black box. The L2 is
checked with ``--rules dv/equiv/rdn_l2.rules`` and the black boxes of its
row in the table.

Planted faults
--------------

One fault in the next state of a matched register was planted in a copy of
the RTL for each unit, and the proof of the unit was run with ``sby`` on
the copy, with ``--gate-root`` pointing at it. Each fault is a deliberate
test bug and was never applied to the design. Only the partitions of the
register at fault were proved, with ``--partition``, because a full run of
the larger units takes more than an hour on a shared machine. A run limited
in this way can fail but never passes. The issue logic was also run in
full on its copy, and only the partition of the register at fault failed.
The faults are listed below with the number of partitions that failed of
those proved.

===================  ========================  ==============================================  ==========
Top                  Module of the fault       Planted fault                                   Failed
===================  ========================  ==============================================  ==========
``rdn_dmem``         ``rdn_dmem_arb``          the scrubber wait counter is not cleared when    8 of 8
                                               the scrubber wins the bank
``rdn_dma``          ``rdn_dma_sched``         the round-robin pointer follows a pick that      1 of 1
                                               waits for the mover
``rdn_dma_mover``    ``rdn_dma_sink``          the spare sample stays valid when the drain      1 of 1
                                               closes
``rdn_issue``        ``rdn_issue_bundle``      the IS next PC is loaded with the sequential     1 of 75
                                               PC
``rdn_l2``           ``rdn_l2_read``           the stage E corrected flag is set when no data   1 of 1
                                               bank reported an error
===================  ========================  ==============================================  ==========

The L2 fault passed all 92 partitions of the L2 proof with the ``sat``
strategy (temporal induction of up to 8 steps), which therefore does not
cover the next state of a matched register. A fault on the read strobe of
every bank of ``rdn_dmem``, formed from load slot 0 twice instead of from
both slots, failed 8 of its 213 partitions with ``sat``, all of them on
the read input of a bank, so ``sat`` does find a difference on the pins of
a black box.

Faults proved equivalent
========================

A one-line fault of ``make mutants`` that its test does not catch, and that
has a proof file ``dv/mutants/m<id>.sby``, is decided by that proof.
``scripts/mutants.py`` runs the proof in the copy that holds the fault, with
the unchanged file under ``gold/``. Each proof listed below is a miter of the
two versions with their inputs shared, which starts with a reset cycle, leaves
every input free and is proved by k-induction. m14, m34, m46 and m47 reset
a register to ones instead of zero. Each survived the four-state run of its
test (``dma/tb_dma`` for m14 and ``asrc/tb_asrc`` for the others).

=====  ==============================  ===========  ================  =====  =====  ==========
Fault  Register                        Proof        Engine            Depth  Time   Result
=====  ==============================  ===========  ================  =====  =====  ==========
m14    ``aw_done_reg`` of              ``m14.sby``  smtbmc yices      1      36 s   pass
       ``rdn_dma_mover``
m34    ``job_last_emit`` of            ``m34.sby``  smtbmc yices      2      6 s    pass
       ``rdn_asrc_seq``
m46    ``value_reg`` of                ``m46.sby``  smtbmc bitwuzla   1      92 s   pass
       ``rdn_asrc_lane``
m47    ``out_period_reg`` of           ``m47.sby``  smtbmc yices      2      103 s  pass
       ``rdn_asrc_loop``
=====  ==============================  ===========  ================  =====  =====  ==========

The m47 proof was run by hand as ``scripts/mutants.py`` runs it, in a copy
of the design with the fault applied and the unchanged loop under
``gold/``. The m14, m34 and m46 proofs were run by
``scripts/mutants.py run --ids`` with their numbers, on a machine shared
with other jobs, which reported each fault proved after its test had
passed on the unmutated copy. All four are unbounded k-induction proofs,
and each time is the wall-clock time that sby reports.

Drain address flag (m14)
------------------------

``aw_done_reg`` is read only while ``drain_go_reg`` is set, by the two
write address requests of a drain to AXI, the write beat valid and the end
of a killed drain. ``drain_go_reg`` resets low and is set only by a drain
start, which loads ``aw_done_reg`` with zero in the same cycle. A write
address taken in that cycle would set it to one in both versions, so the
two versions hold the same value from the first drain start on.

The proof script reads the arrays of both movers as registers, exposes
every register but ``aw_done_reg`` as a port and joins the two versions
with the Yosys command ``miter -equiv``. Each mover is cut from its frame
buffer, and one buffer, written by the unchanged mover, serves both. This
is exact while the buffer inputs of the two versions match, which the miter
checks with the outputs. One buffer instead of two keeps the 16 check bit
decoders of the drain out of the comparison. An earlier form of the miter
with a buffer in each mover had not ended its induction step after ten
minutes when it was stopped.

The job addresses and the read tags have no reset. Both versions start
with the same values in them, and the shared buffer starts with free
contents. The miter asserts, from the cycle after reset, that every output,
buffer input and register but ``aw_done_reg`` matches, and that
``aw_done_reg`` matches while ``drain_go_reg`` is set. In the reset cycle
the same equalities are assumed instead, which is how the equal start
values are given.

The same proof was run on a copy in which the drain start of both versions
no longer loads ``aw_done_reg``. Its induction step fails on the assertion
for ``aw_done_reg``. A bounded run of that copy from reset to depth 20
fails the same assertion at step 4, and with that assertion left out it
fails at step 4 on the outputs, where a drain to AXI has just started and
the faulty mover raises ``dma_w_valid`` before any write address.

Last emission of a job (m34)
----------------------------

m34 was first drawn on the reset of the register in the converter's
processor that held the emission start of the transposed form from the
count step to the form choice. That fault survived every converter test.
The register was removed when the processor was split, because the
sequencer now computes the emission start (``acq_emit``) and stores it in
the channel record in one step. The row was therefore put back with the
same fault, a reset value of ones instead of zeros, on the register that
carries the channel's last emission to the lane (``job_last_emit``). The
record field itself (``last_emit_reg``) is reset in one line together with
the whole channel record.

The sequencer loads ``job_last_emit`` only in its job step, in the cycle
that sets ``job_valid``, and holds it until the next job. A lane reads it
only in its idle state while its ``start`` is asserted, and the scheduler
asserts a lane's ``start`` only while ``job_valid`` is set. Between reset
and the first job the register is zero in one version and all ones in the
other, but no lane reads it.

The miter holds both sequencers. Each drives its own scheduler
(``rdn_asrc_sched``) and takes ``job_ready`` from it, as in the converter,
and the idle flags of the two lanes are free inputs shared by both
schedulers. The miter asserts that every output and register of the two
sequencers and the two schedulers match, except ``job_last_emit``. That
one must match while ``job_valid`` is set and in every cycle in which
either lane is started. The lanes are not in the miter. Their capture
needs ``start`` and the idle state together, so a match at every start
covers it. The proof is unbounded (k-induction with Yices at depth 2).
It was run by ``scripts/mutants.py`` with ``--ids 34``, which reported the
fault proved. The fault also survived that runner's four-state and
Verilator runs of ``asrc/tb_asrc`` when no proof file was present.

The same proof was run on a copy whose job step no longer loads
``job_last_emit``, so that the faulty version offers all ones with every
job. Its base case passes and its induction step fails on the assertion
tied to ``job_valid``. A bounded run of that copy from reset to depth 14
fails at step 8, where the first job is offered. With the ``job_valid``
assertion left out, the same bounded run fails at step 8 on the assertion
tied to a lane start.

Loop output period (m47)
------------------------

The output period is read only at the range step, through the locked
threshold of the direct form, and by the form choice. The check step of
the sequencer loads it for every event that is not a clearing. After a
reset the sequencer goes from idle through the load step, and either
clears the channel and stores it, or reaches the start and check steps.
The range step and the form choice come only after a check step.

The miter drives the loop, divider and form choice of both versions
(``rdn_asrc_track``) from one sequencer, which is fed by the outputs of
the unchanged version. This is sound because everything else in the
converter is the same in both versions. While the two tracks give the same
outputs, a sequencer fed by the faulty one sees the same inputs and stays
in step with this one. The sequencer's own inputs, such as the channel
record, the picks and the FIFO heads, are free, which covers every
behaviour of the rest of the converter.

The miter asserts that every output and register of the two tracks match,
and the output period from the first check step after reset on. Before
that step the period is zero in one version and all ones in the other,
the sequencer is in one of the steps on the path from reset to the check
step (a clearing that was entered from the load step, not from the loss
step), and the form choice is idle.

The same proof was run on a copy whose sequencer goes from the start step
straight to the loss step, so that the period is never loaded. Its
induction step fails on the invariant that places the sequencer before the
first check step. A bounded run of that copy from reset to depth 30, with
the miter's two invariants on the sequencer and the form choice left out,
fails at step 10, where the form choice hands the divider a different
output period.

Lane value registers (m46)
--------------------------

The value entries are read at four points of the sequencer: entry 0 by the
first power of a spread job, entries 0 to 5 by the spread branch products,
entries 0 to 4 as the preload of a direct job's Horner chain, and entries 0
and 1 when an emission stores its two scaled sums. A spread job writes
entries 1 to 5 with its chain of powers before its branch products read
them. A direct job writes entries 0 to 4 with its branch results, each of
which leaves the MAC while the next branch is still issuing, and its chain
starts only on the last branch result. An emission writes entries 0 and 1
in its scale step and waits for the MAC to drain before it stores them.
Entries 6 to 15 are never read.

The proof pairs the two lanes by register name. Every output and every
register of the lanes outside the value entries and the MAC must match in
every cycle after the reset. The MAC result register of both lanes is cut
to one free input. This is sound because the miter also asserts that both
lanes issue the same operations: the issue strobe matches in every cycle,
and the operands, preload, load flag and tag wherever an operation is
issued. Two MACs fed in this way hold the same result, and a free result
covers every value that the MAC can produce. The valid bits of the MAC
stages must match, and their tags wherever the stage is valid, because the
tag registers have no reset.

A shadow register in the miter holds one written bit per value entry. A
reset clears it, and a bit is set when the MAC returns a V, U or D result
to its entry, or when a job starts (entry 0). A written entry must be equal
in both lanes. An entry not yet written must hold zero in the unchanged
lane and ones in the faulty one. The miter asserts at each of the four read
points that the entry read is written, and holds the invariants below,
which make these assertions inductive.

The invariants are listed below by sequencer step.

=========================  =======================================================
Step                       Invariant
=========================  =======================================================
every step                 the stream flag is set in ``L_STREAM`` and
                           ``L_SUM_WAIT`` only, and ``inflight_reg`` equals the
                           number of valid MAC stages
every step but ``L_IDLE``  entry 0 is written
``L_POWER``                spread job, both loop counts zero
``L_CHAIN``, spread        the chain waits for power c (1 to 5) of tag U,
                           ``step_reg`` is c + 1, ``chain_left_reg`` is 5 - c,
                           entries 1 to c - 1 are written, both loop counts zero
``L_BRANCH``, spread       entries 0 to 5 are written, outer count at most 11,
                           inner count at most 5
``L_BRANCH``, direct       outer count at most 5, inner count at most 11, the
                           results of the branches before the previous one are
                           written, and the previous one is written or sits in
                           MAC stage ``inner_reg`` (0 to 4)
``L_CHAIN``, direct        entries 0 to 4 are written, ``step_reg`` is one below
                           ``chain_left_reg`` while it is not zero
``L_LOAD``                 inner count zero
``L_WRITE``                inner count at most 11
``L_SCALE``                inner count at most 1, and sum 0 is written or in the
                           MAC once it is issued
``L_SCALE_WAIT``           inner count zero, and each sum written or in the MAC
``L_STORE``                inner count at most 1, entries 0 and 1 written
=========================  =======================================================

A tap index past the twelve taps reads an undefined word, which the proof
takes as a free value in each lane. The bounds on the loop counts keep
every tap read inside the taps, because without them the induction step
fails on such a read in ``L_WRITE`` and in the spread branches.

The lane's coefficient tables are kept as logic (``proc -norom``), and the
other arrays are mapped to registers, because a memory has free contents in
the induction step. With Bitwuzla the induction step took 30 s. With Yices
it took 4.5 minutes on an earlier form of the miter, and had not ended after
14 minutes on the final one when it was stopped.

The proof was also run on two copies in which both lanes read an entry that
no job writes, with the fault applied as well. In the first, a direct job
starts its Horner chain at entry 6 instead of 4. Its induction step fails
on the invariant that ties ``step_reg`` to ``chain_left_reg``. A bounded
run of this copy from reset to depth 100 was stopped at step 11 after 3
minutes, because the lanes reach the chain only after about 80 cycles. In
the second, the first power of a spread job takes entry 6 instead of 0. A
bounded run of the same miter from reset to depth 8 fails at step 2, where
the job has started and the two lanes issue different operands (zero and
all ones) to the MAC.
