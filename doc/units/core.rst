.. ===========================================================================
.. core.rst : execution core, decode, issue and register files
.. ===========================================================================

==========================
Redondo-DSP Execution Core
==========================

.. sectnum::

Design
======

``rdn_core`` holds the instruction fetch unit (``rdn_fetch``), the bundle
decoder (``rdn_decode``), the issue logic (``rdn_issue`` and the modules
below it), the register files with their bypass network (``rdn_regfile``),
two MAC/ALU slots (``rdn_mac_alu``) and the load-store unit (``rdn_lsu``).
Fetch presents one aligned bundle a cycle on the fetch-to-decode interface.
The bundle is decoded in D and then moves through IS, EX1, EX2, EX3 and WB,
one stage a cycle when nothing interlocks.

The issue logic is split into the modules listed below.

======================  ======================================================
Module                  Contents
======================  ======================================================
``rdn_issue``           pipeline control, IS and EX1 hand-over, wiring
``rdn_issue_bundle``    IS and EX1 bundle registers, clean masks of a bundle
                        with a cause, branch target add
``rdn_issue_steer``     operand steering to the execution slots
``rdn_issue_exc``       EX1 results, access exception priority, late class of
                        MMIO loads
``rdn_branch``          EX1 branch, jump and LOOP resolution
``rdn_issue_lock``      divide scoreboard and issue interlocks
``rdn_issue_stages``    EX2 to WB stages and bypass sources
``rdn_commit``          WB commit, exceptions and system registers
======================  ======================================================

The stages do the work listed below.

=====  =====================================================================
Stage  Work
=====  =====================================================================
D      slot steering, bundle and syllable checks, read and write sets
IS     register read, bypass, interlock check, branch target add
EX1    ALU, AGU, branch and LOOP resolution, fetch redirect, BTB update,
       divide start
EX2    multiply, DMEM bank access
EX3    accumulate, load alignment, data machine check
WB     exceptions and interrupts, commit of every architectural write
=====  =====================================================================

Every architectural register is written at WB, in bundle order, except the
divide result, which is written through its own port. WB is the only commit
point, so every exception is precise.

Decode
======

Syllables are counted up to the stop bit (four when ``fd_nostop`` is set) and
steered by class in bundle order: ALU syllables to slots 0 and 1, LS
syllables to slots 2 and 3, and the control syllable to slot 3. Decode then
forms, per slot, the GPR sources, the accumulator read, and the GPR,
accumulator and address-register destinations, each GPR destination with
the result class of the table in the Issue section.

The GPR destinations of a bundle use six write ports, listed below. The same
order is used on ``trace_gpr_*``.

====  =========================================================
Port  Writer
====  =========================================================
0     slot 0 (ALU, MUL, AEXT, AMOV)
1     slot 1
2     slot 2 load (low word of a 64-bit load), MOVRA
3     slot 2 high word of a 64-bit load
4     slot 3 load, MOVRA, ``CALL`` and ``CALLR`` link, MFSR
5     slot 3 high word of a 64-bit load
====  =========================================================

Every illegal-bundle rule and every illegal-syllable check of the
instruction set is made in D. The cause is chosen by the priority order of
the instruction set, and a fetch fault (``fd_fault``) outranks both. A
bundle with a cause carries it to WB and has empty read and write sets, so
it never interlocks and writes nothing. D hands on the sets unmasked, and
IS clears them from its registered cause, so that the cause, which is the
deepest output of D, ends in a few IS registers only. The address that an
exception reports (``badaddr``) is likewise chosen at IS from the
registered PC and the registered TRAP code.

The source fields follow the assembler and the instruction-set simulator
where the instruction set leaves them open. ``Bcc`` compares the register in
bits 25:21 with the register in bits 20:16. A ``LOOP`` end is illegal when
its offset in words is not larger than the syllable count of its bundle.

Issue
=====

A source is ready once its producer has reached the stage at which its
result is bypassed. The classes, their bypass points and the resulting
latencies are given below. Latency is counted from the issue of the producer
to the issue of a dependent bundle.

==================================  ===========================  =======
Producer                            Bypassed from                Latency
==================================  ===========================  =======
ALU, AMOV, MOVRA, link of CALL      EX1 output                   1
MUL, AEXT                           EX3 register                 3
DMEM load                           EX3 output                   3
address register (post-modify,      EX2 register, beside the     1
MOVAR, AADDI)                       address units
accumulator to AEXT or AMOV         WB register                  4
accumulator to MAC or ASET          WB register, read in EX3     1
MFSR, register-space load           regfile after commit         5
divide                              divider write port           20
==================================  ===========================  =======

Results in EX2 and later are taken from the core's own stage registers, so
the EX1 output of an ALU is the only combinational result on the IS bypass
besides the EX3 load data. A multiply is forwarded from its EX3 register
and not from the EX2 product sum, because the sum and the bypass select do
not fit one cycle together. An MMIO load is known only in
EX1, where its class changes from load to late.

A bundle waits in IS while any source is not ready, while an AEXT or AMOV
reads an accumulator that a bundle in EX1 to EX3 will write, and while a
source or destination is the pending destination of a divide. Writes land
in order at WB, so no other destination check is needed. A MAC reads its
accumulator in EX3 and never waits. A held IS stage sends a bubble to EX1.

The LSU's ``stall_ex2`` holds IS, EX1 and EX2 and sends a bubble to EX3. A
held WB stage holds every stage. These hold signals reach only register
enables and ``fd_ready``.

Control transfer
================

Branches, jumps and ``LOOP`` are resolved in EX1. The redirect rules of the
fetch-to-decode interface are applied there, and the redirect and BTB update
are sent once per bundle even when EX1 is held. The bundle in IS is killed
with the redirect. ``RETI`` is taken at WB.

=========================================  ===============================
Bundle in EX1                              Redirect
=========================================  ===============================
taken transfer, target differs from        target, ``seq`` 0, own loop
``fd_next_pc``                             state
no taken transfer, ``fd_pred_taken`` set   PC plus size, ``seq`` 1, own
                                           loop state
``LOOP``                                   start or end, ``seq`` 0, new
                                           loop state
=========================================  ===============================

A ``BTB`` update is sent for every branch, jump and call, and with
``btb_upd_taken`` clear for a bundle that was predicted taken without a
transfer.

Commit
======

The bundle at WB either commits, takes an exception or is replaced by an
interrupt. The interrupt is taken when STATUS.IE is set and ``core_irq`` is
asserted, unless the bundle has started a register-space access or has
waited at ``WAIT``. An exception or interrupt writes EPC, CAUSE, BADADDR (not
for interrupts) and STATUS as the instruction set says, flushes every stage
and the LSU (``flush_all``) and redirects fetch to EVEC.

The WB stage is held in the cases listed below.

=============================  ==========================================
Bundle at WB                   Held until
=============================  ==========================================
register-space access          ``sb_empty``, then the LSU drops
                               ``wb_stall``
store with no room in buffer   the LSU drops ``wb_stall``
``BARRIER``                    ``sb_empty``
``WAIT``                       ``core_irq``
=============================  ==========================================

``wb_mmio_go`` is asserted while the bundle at WB has a register-space
access, no exception, and either an empty store buffer and no interrupt
request or an access already begun. The bundle commits in the cycle where
``wb_stall`` is low, and an error response then raises the MMIO exception
instead.

A bundle at WB while ``rst_n`` or ``core_soft_reset`` is asserted is
cleared without finishing. It neither commits nor takes an exception, so
it does not appear in the commit trace and the LSU takes none of its
stores.

``MTSR`` to a loop register and ``RETI`` commit with a WB redirect to the
next bundle or to EPC. ``arch_loop_state`` carries the loop registers after
the bundle at WB, so it already holds a loop write that commits in the same
cycle as ``wb_redirect_valid``. A write by ``MTSR`` to CYCLE, BUNDLES or MACS
replaces the count of that cycle.

Divider
=======

``rdn_issue`` drives ``rdn_divsqrt`` through the port below. A divide starts
in EX1 from its bypassed operands.

============  =====  =====  =================================================
Signal        Width  Dir    Meaning
============  =====  =====  =================================================
div_start     1      out    divide in EX1 starts, once per bundle
div_syl       32     out    its syllable (function and destination)
div_a         32     out    ra
div_b         32     out    rb
div_kill      1      out    WB flush of a divide that has not committed
div_done      1      in     one-cycle result strobe
div_result    32     in     quotient, remainder or root
============  =====  =====  =================================================

Only one divide is in flight. Its destination is pending from issue until
the result is written, and a pending destination holds every reader and
writer at IS. The result is written through the divider port once the
divide has both committed and finished, so a committed divide completes
across a later exception or interrupt and a flush before commit kills it.
A core soft reset cancels it. In the cycle of the write the result is also
bypassed to IS, which gives a dependent bundle the latency of the divider
plus one cycle (20 at most).

Register files
==============

``rdn_regfile`` holds 32 GPRs (r0 reads as zero), eight 72-bit accumulators
and 32 address registers (p, m, b and l, eight each) in flops, all reset to
zero by ``rst_n`` and by ``core_soft_reset``. It reads eight GPR sources,
two accumulators and the p, m, b and l registers of both LS slots at IS, and
the accumulators of both MAC slots at EX3. The GPR bypass takes the youngest
matching write of EX1, EX2, EX3 and WB and reports whether its class has
reached its bypass point. The address-register bypass does the same over
the two address-register ports of EX2, EX3 and WB, where port 1 wins within
a stage. Both bypasses select with one-hot terms built from registered
indices only and combine the data with a single AND-OR level, so an ALU
result formed in EX1 passes one select on its way back into the EX1
operand registers.

An address register written by the bundle in EX1 does not pass the
bypass. The issue stage compares the address-register indices of the
bundle in IS with the writes of the bundle in EX1 and registers a one-hot
select with the operands. In EX1 the p, m, b and l operands of each LS slot
then take the EX2 address-register data of the bundle ahead instead of the
value read at IS. The post-modify sum (circular and bit-reversed included)
therefore goes straight into the EX2 register, and the loop from one
post-modify to the next holds the address unit and one select only.

Verification
============

The testbench ``tb_core`` runs ``rdn_core`` with behavioral models of the L2
(random latency and request acceptance), the DMEM ports (random load-grant
denial, bank conflicts, random store-buffer backpressure) and the register
space (random acknowledge delay, an error address, an interrupt request
timer and a doorbell that checks memory). The programs in
``dv/tests/cases/core`` are assembled by the project assembler into
``tb_core_programs.svh`` with ``gen_programs.py``. Expected values are
written into each directed program by hand from the instruction set. The random programs come from
``gen_random.py`` with fixed seeds.

Every commit is also compared, in lockstep over DPI-C, with the project's
instruction-set simulator: PC, exception and cause, and every GPR,
accumulator, address-register, store and system-register write. Injected
fetch and data machine checks are passed to the simulator, and a CYCLE read
takes the core's value.

The programs are listed below.

==========  ==============================================================
Program     Checks
==========  ==============================================================
alu         ALU, immediate and shift results, operand read within a bundle
ctrl        every branch condition, calls, jumps, a BTB miss, nested and
            zero-count loops, loop registers by MTSR, BUNDLES and MACS
div         every divide function, zero divisor, most negative dividend,
            square root, waiting readers and writers, a divide killed by
            its own bundle's fault, one finishing across a trap, latency
div_flush   every divide function 0 to 4 bundles behind an MTSR to a loop
            register (new value or written back) or a RETI and behind a
            load after the MTSR, DIV and SQRT 0 to 4 bundles behind a TRAP
            and 6 behind a timer write whose interrupt comes 1 to 14 cycles
            later, a handler that divides, each result read at once; run
            cold and then warm with the backpressure of the models off
faults      misaligned, access fault, data machine check, MMIO error,
            fetch poison and bus error, dropped stores, loop state after
            faults
loops       one- to four-bundle bodies with branches mispredicted both
            ways and traps inside, nested loops
illegal     every illegal-bundle form, every illegal-syllable check, TRAP,
            EPC, BADADDR and STATUS on entry
irq         41 interrupts swept over every position of a loop body with
            loads, stores and register-space loads, WAIT with IE set and
            clear, DI
mem         every size, sign extension, 64-bit pairs, every address mode,
            store-to-load forwarding, two loads to one bank
mmio        doorbells behind stores under load traffic, register-space
            loads with dependents, BARRIER
timing      cycle counts for every producer class at distances 1 to 5,
            back-to-back MACs, post-modify chains and FIR bundles
random_*    160 random bundles run three times, with operands drawn from
            ten registers and four accumulators, loads, stores, circular
            steps and short forward branches
==========  ==============================================================

Every exception is compared in order with the list in its program. After the
programs, reset and soft reset are applied in mid-traffic and the program
is restarted in the first cycle after reset. The bound checker
``rdn_core_sva`` asserts one outcome per bundle, no write and no issue by a
killed bundle, issue only with ready sources, register-space access only
with an empty store buffer, BARRIER and WAIT commit conditions, interrupts
only when enabled, consistent divide pending state, a divider marked busy
only by a divide whose bundle is valid in EX1, and agreement of decode and
LSU on address-register writes.

The test passes in both simulators on seeds 1 to 20, and in the four-state
simulator also from a random initial state.

Timing
======

The hard paths of the core are the IS stage (register read, bypass and
scoreboard), the EX1 loops through the bypass and the EX3 accumulate. Timing of the unit within the whole design is given in Redondo-DSP Synthesis, as measured by ``make synth``.
