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

A prove task (``prove``, ``prove_refill``, ``prove_mshr``,
``prove_answer``) is unbounded. It uses ABC's PDR engine, or k-induction
with Yices or Boolector where the harness carries the invariants that make
the induction step hold. A ``bmc`` task checks from reset to a stated depth,
and a ``cover`` task shows that the traffic the properties speak of is
reachable. A property that no unbounded engine settles within the time limit
is checked by ``bmc`` only, and its depth and the reason are given with it.

The proofs are listed below.

=========  ==================  ==============================  =====================
Folder     Unit                Size in the proof               Tasks
=========  ==================  ==============================  =====================
l1_lock    ``rdn_l1i``         2 sets (``SET_W`` 1), 2 ways    prove, prove_refill,
                                                               cover
l2_fill    ``rdn_l2``          4 sets (``SET_W`` 2), 4 ways,   prove_mshr,
                               4 MSHRs                         prove_answer, bmc,
                                                               cover
fifo       ``rdn_frame_fifo``  4 frames of 2 slots, 4 bits     prove, cover
slotmap    ``rdn_tdm_serial``  full size                       prove, cover
=========  ==================  ==============================  =====================

Results
=======

``make formal BUILD=build`` ran every task below with ``sby -j 2``. The
times are wall-clock times of each task as sby reports them. The machine ran
the jobs of other users at the same time (load average 30 to 60 on eight
cores), so the times are long against an idle machine.

========================  =======================  ================  =====  =========  =====  ======
Task                      Properties               Engine            Depth  Unbounded  Time   Result
========================  =======================  ================  =====  =========  =====  ======
``l1_lock`` prove         4 of 8                   abc pdr           none   yes        25 s   pass
``l1_lock`` prove_refill  4 of 8, 23 invariants    smtbmc boolector  4      yes        124 s  pass
``l1_lock`` cover         2 cover points           smtbmc boolector  20     no         35 s   pass
``l2_fill`` prove_mshr    13 of 18, 12 invariants  smtbmc yices      3      yes        209 s  pass
``l2_fill`` prove_answer  2 of 18                  abc pdr           none   yes        210 s  pass
``l2_fill`` bmc           3 of 18                  smtbmc boolector  20     no         288 s  pass
``l2_fill`` cover         3 cover points           smtbmc boolector  24     no         198 s  pass
``fifo`` prove            3, 27 invariants         smtbmc yices      8      yes        1 s    pass
``fifo`` cover            3 cover points           smtbmc yices      36     no         35 s   pass
``slotmap`` prove         2, 4 invariants          smtbmc yices      4      yes        2 s    pass
``slotmap`` cover         1 cover point            smtbmc yices      48     no         2 s    pass
========================  =======================  ================  =====  =========  =====  ======

The depth of a k-induction task is the induction length. Its base case runs
to the same depth, and the two together cover every depth. The whole
``make formal`` took 7 minutes 33 seconds and 7 minutes 35 seconds of
processor time, with at most two tasks at once. Of the 31 properties, 28
are proven unbounded and 3 to a stated depth.

A bmc task checks only the properties that no prove task holds. The time
limits are set in each ``.sby`` file: 300 s for the L1 prove and cover tasks
and 600 s for ``prove_refill``, 600 s for ``prove_mshr``, ``prove_answer``
and the L2 cover and 900 s for the L2 bmc, 120 s and 480 s for the FIFO
prove and cover, and 120 s for both slot map tasks.

The properties that stay bounded are listed below, with their depth. All
three are of the L2.

============================  =====  ================================================
Property                      Depth  Reason
============================  =====  ================================================
``rsp_requested``             20     PDR did not settle them within the limit. The
``rsp_line``                         induction step needs invariants that tie every
``req_ready_idle``                   answer in the decide and response stages, and
                                     every MSHR that waits for L1, to the one
                                     outstanding request, which the harness does not
                                     state. ``req_ready_idle`` rests on
                                     ``rsp_requested``.
============================  =====  ================================================

Running
=======

``make formal`` runs every proof, and ``make -C dv/formal l1_lock`` (or
``l2_fill``, ``fifo``, ``slotmap``) runs one. ``SBY_JOBS`` sets the tasks run
at once (2 by default). Results go to ``build/formal/<proof>_<task>``. Every
task has a time limit in its ``.sby`` file, and sby exits nonzero on a
failed property, an undecided proof or a time-out, so each of them fails
``make formal``.

Abstractions
============

The RAM wrappers ``rdn_ram_sp`` and ``rdn_ram_1r1w`` are replaced by
``rdn_ram_free.sv`` and ``rdn_ram_1r1w_free.sv``, which ignore writes and
return a free value on every read. A property that holds with them holds
for every RAM content, including single- and double-bit errors in the L2
tags and data. L1 packets read as zero, because the free parity array
already produces every parity result and a free 256-bit word only slows the
solver.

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
error of that way. Tag errors are not injected, because the tags are flops
that only the design writes.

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
which is sound because PDR shows that they hold in every reachable state. PDR alone had left
these four undecided after 900 s. The invariants of ``prove_refill`` are
assertions of the harness and hold for every set and way. Each tag of a
valid or locked way, of the way of a fill in flight and of a waiting repair
carries correct check bits, because the tags are never reset and only the
cache writes them. A set holds a line in at most one of its ways that are
valid or locked. The way of a fill in flight
holds the fill's tag and the other way holds no copy of that line, the same
holds for a way claimed in this cycle, and a claim of a locked way keeps
its tag. A waiting repair keeps the tag of its way, has no copy in the other
way and is not the line being filled. The F2 tag copies equal the stored
tags unless one was written in the F1 cycle, and a miss in F2 found no valid
copy of its line. Fill beats wait only for the fill in flight after its
request was taken, and beat 1 comes after beat 0. With the same-cycle yield
of the repair taken out of the RTL, which is the case of the counterexample
below, ``prove_refill`` fails on ``repair_tag_kept``. The cover task reaches
a lock preload installed in 8 cycles and a refetch of a locked way in 9.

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
``rsp_requested``        L1 beats only for an outstanding request                bmc
``rsp_first``            the first beat of an answer is beat 0                   prove_answer
``rsp_second``           beat 1 follows beat 0 in the next cycle with the same   prove_answer
                         status
``rsp_line``             the answer carries the requested line                   bmc
``req_ready_idle``       a new request is taken only after the last answer       bmc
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
Depth 20 covers misses of all four MSHRs and their answers. Traffic that
needs more cycles from reset, such as a request retried after all four MSHRs
were busy, is checked only by the properties that the prove tasks hold. That
every request is eventually answered is a liveness property and is not
proven here. The cover task reaches four MSHRs busy (12 cycles), an L1 miss
answered (14) and a bus-error answer (17).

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
``read_parity``    the parity check of the head frame finds no error
``occupancy``      the frames written and not yet released never exceed four
=================  ============================================================

The FIFOs of a port hold 4 frames of 16 slots of 33 bits. The pointers, the
full and empty flags and the crossing do not depend on the slot count or
the sample width, so two slots of four bits show every case.

The invariants that the induction step needs are assertions of the harness
as well. They tie the harness counters to the FIFO counters and the Gray
codes to the binary counters, keep each synchronizer stage between the
older and the newer pointer of the other side, bound the writer's view of
the reader by the room it found, and state that every committed frame, and
the first slot of the frame being written, holds its expected data. The
cover task reaches a full FIFO (31 steps), two commits between two read
edges (25) and two releases between two write edges (27). With a full flag
that compares one pointer bit too few, so that the writer may overrun the
reader, the proof fails.

Slot map after resync
=====================

The harness runs ``rdn_tdm_serial`` as a slave with FSYNC and SDIN free in
every cycle and every configuration register free but constant: 1 to 16
slots, every slot width including the reserved value, either FSYNC delay,
any enables and any slot-to-position map. A reference position restarts at
every FSYNC edge (at the FSYNC bit, or at the last bit of the last slot with
the one-bit delay) and counts on from there. Each sample write must be
expected by the reference (``write_expected``: the reference is at the end
of an enabled slot) and land on the position that the map gives for the
reference slot (``write_position``). An early, late or missing FSYNC
restarts the reference, so the proof covers every resync.

The invariants state that a tracking port is at the reference position and
that a frame is live only while the port tracks. The cover task reaches a
write to a position other than 0 after a resync in 20 cycles. With the bit
count restarted one bit late after an acquire with the one-bit FSYNC delay,
the proof fails.

Simulation checkers
===================

The bound checkers below carry the same properties as concurrent SVA. The
FIFO checker keeps a queue of committed frames, checks that the head frame
read equals the oldest committed frame slot by slot and that no frame is
released before it is committed. A stored sample may differ from the one
written only by an odd number of bits, which its parity shows, because
``tb_tdm_port`` flips stored bits on purpose. The slot map checker checks a
slave port only, because a master port makes its own frame timing.

==================================  ====================  ===================================
Checker                             Bound to              Testbenches
==================================  ====================  ===================================
``rdn_l1i_props_sva.sv``            ``rdn_l1i``           ``fetch/tb_fetch``,
                                                          ``fetch/tb_l1_race``,
                                                          ``fetch/tb_l1_replace``
``rdn_l2_props_sva.sv``             ``rdn_l2``            ``l2/tb_l2``
``rdn_frame_fifo_props_sva.sv``     ``rdn_frame_fifo``    ``tdm/tb_tdm_port``
``rdn_tdm_slotmap_sva.sv``          ``rdn_tdm_serial``    ``tdm/tb_tdm_port``
==================================  ====================  ===================================

The unit testbenches were run with the checkers, seed 1, by ``make sim``,
``make sim4`` and ``make sim4 RANDINIT=1``. They are listed below.

==========================  ===================================================
Testbench                   Result
==========================  ===================================================
``fetch/tb_fetch``          pass in Verilator, four-state and random start
``fetch/tb_l1_race``        pass in Verilator, four-state and random start
``fetch/tb_l1_replace``     pass in Verilator, four-state and random start
``l2/tb_l2``                pass in Verilator, four-state and random start
``tdm/tb_tdm_port``         pass in Verilator, four-state and random start
==========================  ===================================================

To show that the two new checkers are not vacuous, each was run once in
``tb_tdm_port`` with a fault of its own: the slot map checker with every
expected position one higher, and the FIFO checker comparing the data with
two bits flipped. Both failed at once, 2,197 and 179,654 times.
