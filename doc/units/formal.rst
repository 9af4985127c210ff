.. ===========================================================================
.. formal.rst : SymbiYosys proofs of the instruction caches
.. ===========================================================================

==========================
Redondo-DSP Formal Proofs
==========================

.. sectnum::

Design
======

Each proof wraps one unit in a harness that drives every input freely within
the documented handshakes, binds a property module into the unit, and runs
three SymbiYosys tasks. The ``prove`` task uses ABC's PDR engine and is
unbounded. The ``bmc`` task uses SMT-based model checking with Boolector from
reset to a stated depth. The ``cover`` task shows that the traffic the
properties talk about is reachable. A property that PDR does not settle within
the time limit is removed from ``prove`` and checked by ``bmc`` only, to its
depth.

The proofs are listed below.

=========  ============  =================================  ===================
Folder     Unit          Size in the proof                  Tasks
=========  ============  =================================  ===================
l1_lock    ``rdn_l1i``   2 sets (``SET_W`` 1), 2 ways       prove, bmc, cover
l2_fill    ``rdn_l2``    4 sets (``SET_W`` 2), 4 ways,      prove, bmc, cover
                         4 MSHRs
fifo       TDM FIFOs     set by its own harness             those of its files
=========  ============  =================================  ===================

Every proven property is also written as concurrent SVA in a bound checker
(``rdn_l1i_props_sva.sv`` and ``rdn_l2_props_sva.sv``), which runs in the unit
testbenches.

Running
=======

``make -C dv/formal`` runs every proof, and ``make -C dv/formal l1_lock`` (or
``l2_fill``, ``fifo``) runs one. Results go to ``build/formal/<proof>_<task>``.
Each task is stopped after 600 seconds, and a make target fails unless every
task passes, so an undecided proof or a time-out fails the run. The
``l1_lock`` and ``l2_fill`` targets took 2 minutes 12 seconds together on
two cores. The ``fifo`` target runs every ``.sby`` file in its folder.

Abstractions
============

The RAM wrappers ``rdn_ram_sp`` and ``rdn_ram_1r1w`` are replaced by
``rdn_ram_free.sv`` and ``rdn_ram_1r1w_free.sv``, which ignore writes and
return a free value on every read. A property that holds
with it holds for every RAM content, including single- and double-bit errors
in the L2 tags and data. L1 packets read as zero, because the free parity
array already produces every parity result and a free 256-bit word only
slows the solver.

``rdn_l1i`` and ``rdn_l2`` take a ``SET_W`` parameter for the proofs, with
the default sizes unchanged (128 and 512 sets). At full size, bounded model
checking of the L1 reached 9 cycles in three minutes, which is shorter than
one lock preload and its fill. At full size the L2 model was still being
built after three minutes. Sets share nothing but invalidate-all and unlock-all,
which two sets already exercise. In the L1 harness the addresses use the two
low tag bits only, giving four lines per set. Tags are only compared and
protected, so four lines show every case.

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
``tag_kept``                  a locked way keeps its tag under the same rule    bmc
``refill_own_way``            a request for a line that has a locked way        bmc
                              fills that way
``install_tag``               a way becomes valid only in the cycle after a     bmc
                              fill of the line its tag names completes in it
``install_not_locked_twice``  a line is never installed beside a locked         bmc
                              copy of itself
``beat_empty_way``            fill data is never written into a valid way       prove
``one_request``               L1 has one request outstanding (harness)          prove
============================  ================================================  ============

Results
-------

The runs are listed below, on two cores with the three tasks in parallel.

=========  ====================  ========  ====================================
Task       Engine                Time      Result
=========  ====================  ========  ====================================
prove      abc pdr               11 s      pass, unbounded, four properties
bmc        smtbmc boolector      35 s      pass to depth 16, all properties
cover      smtbmc boolector      3 s       a lock preload installed (8
                                           cycles), a refetch of a locked
                                           way (9)
=========  ====================  ========  ====================================

Depth 16 covers a lock preload with its fill, or a demand fill followed by a
parity repair. It does not cover a lock fill followed by a refetch and a
further fill (about 30 cycles), which is where the case below lies. PDR did
not settle ``tag_kept``, ``refill_own_way`` and ``install_not_locked_twice``
within 180 seconds, also in a run limited to these three.

Counterexample
--------------

``install_tag`` fails in a directed simulation of ``rdn_l1i`` with the bound
checker. A parity repair that is registered in the same cycle as a lock
preload request takes the way that the preload has just chosen.

* Stimulus: line X is locked in way 0 of a set. Line Y of the same set is
  filled into way 1, and a parity bit of its first packet is flipped. A lock
  preload of line Z (same set) is sent, and Y is looked up so that its
  parity error is found in F2 in the first cycle of the preload's request
  state.
* Expected: Y is repaired into way 1 or dropped, and a later lookup of Z
  returns the packet of Z.
* Seen: the preload chooses way 1 (way 0 is locked) and writes tag Z, and the
  repair of Y is registered in the same cycle, because it checks only fills
  already in flight. After the Z fill, the repair refetches Y into way 1
  without writing its tag. Way 1 ends valid with tag Z and the data of Y, so
  a lookup of Z returns Y's packet with good parity.

The repair now yields to a request issued to its way in the same cycle, and
the fetch replays as an ordinary miss. The directed test
``dv/fetch/tb_l1_race`` reproduces the case, fails on the earlier design and
passes on the current one. The bounded proof does not reach the case, so the
simulation checker covers it.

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

=======================  ======================================================  =====
Property                 Statement                                               Task
=======================  ======================================================  =====
``id_busy``              an MSHR is busy exactly from allocation to the end of   prove
                         its completion (one per ID)
``id_beats``             each read beat is counted once by its MSHR (one per     prove,
                         ID)                                                     bmc
``alloc_free``           only a free MSHR is allocated                           prove
``ar_once``              one read address per allocation, so one read per ID     prove
                         is in flight and at most four
``cpl_after_read``       a completion enters the pipeline only after its last    prove
                         beat
``cpl_grant_once``       a completion enters the pipeline once                   bmc
``cpl_leave_once``       a completion leaves the pipeline once, after entering   prove
``rsp_requested``        L1 beats only for an outstanding request                bmc
``rsp_first``            the first beat of an answer is beat 0                   prove
``rsp_second``           beat 1 follows beat 0 in the next cycle with the same   prove
                         status
``rsp_line``             the answer carries the requested line                   bmc
``req_ready_idle``       a new request is taken only after the last answer       bmc
=======================  ======================================================  =====

PDR proved ``id_beats`` for IDs 0, 1 and 3 but not for ID 2 within the
limit, so that instance is checked by ``bmc`` only. In a run of their own,
PDR proved ``cpl_grant_once`` and ``req_ready_idle`` as well, but together
with the other 13 properties it did not finish within 180 seconds, so CI
checks them by ``bmc`` only. ``rsp_line`` and ``rsp_requested`` were not
settled in either run.

Results
-------

The runs are listed below, on two cores with the three tasks in parallel.

=========  ====================  ========  ====================================
Task       Engine                Time      Result
=========  ====================  ========  ====================================
prove      abc pdr               23 s      pass, unbounded, 13 properties
bmc        smtbmc boolector      96 s      pass to depth 20, all properties
cover      smtbmc boolector      43 s      four MSHRs busy (12 cycles), an L1
                                           miss answered (14), a bus-error
                                           answer (17)
=========  ====================  ========  ====================================

Depth 20 covers misses of all four MSHRs and their answers. Traffic that
needs more cycles from reset, such as a request retried after all four MSHRs
were busy, is checked only by the properties that ``prove`` holds. That every
request is eventually answered is a liveness property and is not proven
here.

Simulation checkers
===================

The bound checkers were compiled into the unit testbenches with their
existing file lists and the checker added. The runs are listed below.

==========================  ====================  ===============================
Checker                     Testbench             Result
==========================  ====================  ===============================
``rdn_l1i_props_sva.sv``    ``fetch/tb_fetch``    pass in both simulators, seed 1,
                                                  and from a random start
``rdn_l2_props_sva.sv``     ``l2/tb_l2``          pass in both simulators, seed 1,
                                                  and from a random start
==========================  ====================  ===============================

The random-start runs used the two-state simulator. ``install_tag`` passed in
``tb_fetch``, which did not produce the case of the L1 counterexample.
