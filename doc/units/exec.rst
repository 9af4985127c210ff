.. ===========================================================================
.. exec.rst : MAC/ALU slots and load-store unit
.. ===========================================================================

=====================================
Redondo-DSP Execution Units
=====================================

.. sectnum::

MAC/ALU slot
============

Each of slots 0 and 1 holds one ``rdn_mac_alu``. It decodes its own
syllable and keeps no state besides its pipeline registers, which load on
``ex1_en`` (EX1 to EX2) and ``ex2_en`` (EX2 to EX3). The issue unit tracks
which stage holds a live syllable, so a result of an empty or stalled stage
is never used and has no defined value.

The work of each stage is listed below.

=====  ==================================================================
Stage  Work
=====  ==================================================================
EX1    ALU and shifter, AMOVLO, AMOVHI and AMOVG on ``ex1_result``, four
       17x17 partial products of ra and rb, AEXT shift
EX2    sum of the partial products (with the MULQ rounding constant),
       MUL, MULH, MULHU, MULQ and AEXT on ``ex2_result``, FRAC shift and
       one's complement for SUB, accumulator operand and field mask
EX3    72-bit accumulate with the SUB carry and saturation, which also
       forms ACLR and ASET on ``ex3_acc_result``
=====  ==================================================================

The four partial products use 17-bit signed multipliers whose top bit is
chosen per operation, so one array serves signed and unsigned 32x32 products
and both halves of a dual 16x16 MAC. A dual MAC uses the low-by-low and
high-by-high products only. The issue unit forms the 17-bit operands at
IS and holds them in an EX1 register of its own, apart from the operand
register that the ALU, the load-store unit and the branch unit read. The
register keeps one copy of the operands for each product, so every bit
drives one array only. The fields of ``ex1_mul_op`` are listed below, from
bit 0 upwards, in 17-bit steps.

=====  ===========  ====================================================
Field  Operand      Zero when
=====  ===========  ====================================================
0, 1   a_lo, a_hi   the syllable is not MUL or MAC
2, 3   b_lo, b_hi   the syllable is not MUL or MAC
4, 5   a_lo, b_hi   the syllable is not MUL or MAC, or is a dual MAC
6, 7   a_hi, b_lo   the syllable is not MUL or MAC, or is a dual MAC
=====  ===========  ====================================================

Fields 0 to 3 feed the low-by-low and high-by-high products, and fields 4
to 7 the two cross products. The arrays therefore start from registers
and stay still for syllables that leave them unused.

AEXT shifts the accumulator by sh in EX1 and keeps the last bit shifted out.
With round set, EX2 adds that bit to the shifted value, so the carry chain of
the rounding is 32 bits long and lies in EX2. The saturation check is made on
the shifted value, with the carry taken into account, so it does not wait for
the add. Rounding wraps only for a positive accumulator whose bits from sh-1
to 70 are all ones. EX1 detects this case and passes the complement of the
shifted value with no carry, which equals the wrapped result.

The EX3 adder takes ``ex3_acc`` from the register file, which feeds it from
the EX3 result of the previous bundle when that bundle wrote the same
accumulator. Back-to-back MACs into one accumulator therefore issue every
cycle. ACLR and ASET pass through the same adder, so EX3 has no result
select. The old value is masked in three fields (bits 31:0, 63:32 and
71:64), and for ASET the EX2 operand holds ra in the field being set.

The following rules are not spelled out by the instruction set and are the
ones the testbench model follows.

==================  ======================================================
Case                Result
==================  ======================================================
MAC with SAT        the exact sum of the accumulator and p (73 bits) is
                    clamped, so an accumulator above 2^63 that overflows
                    72 bits still saturates to the correct bound
AEXT with round     2^(sh-1) is added modulo 2^72 before the shift
undefined function  ``ex1_result`` and ``ex2_result`` are zero
other syllables     ``ex3_acc_result`` equals ``ex3_acc``
==================  ======================================================

Load-store unit
===============

``rdn_lsu`` serves slots 2 and 3. It contains two address generators
(``rdn_agu``), two slot pipelines (``rdn_lsu_slot``, each with a store check
``rdn_lsu_fwd``) and the store buffer (``rdn_lsu_sb``).

Address generation
------------------

The address generator computes the EA, the post-modified p register, the
address-register instructions and the checks, all in EX1. The low six bits of
the EA come from a separate short adder, so the bank number (EA bits 5:3),
the byte mask and the alignment check are ready early.

The circular update needs q = p + m compared with b + l and with b. Both
compares are taken from the sign of a four-operand sum (p + m - b - l, and
p + m - b) corrected by the carries out of p + m and b + l, so they follow the
instruction set's modulo-2^32 definition exactly and no compare waits on a
completed add. The wrapped values p + m - l and p + m + l are formed in
parallel. A bit-reversed update adds m with reversed carry.

The checks and their order are given below. The first that applies sets
``ex1_exc``.

=====  =====================================================================
Order  Check
=====  =====================================================================
1      EA not a multiple of the access size: misaligned
2      EA outside DMEM and the register space: access fault
3      register-space EA with a size other than W: access fault
4      both slots have a register-space EA: access fault in slot 3
=====  =====================================================================

An access that passes the checks and lies in the register space sets
``ex1_mmio``. Syllables with an undefined size, function or register pair
make no access and no address-register write. Post-modify writes are
reported for faulting accesses too, because they are discarded with the
bundle.

Loads
-----

A DMEM load requests its load port in EX2 from registered state only. The
older-store check runs in the same cycle against every entry of the store
buffer and the stores of the bundles in WB and EX3, taken as one list from
oldest to youngest. Its result is taken in the cycle of the grant, as listed
below. Older stores can only leave that list afterwards, and DMEM returns the
word as of the grant, so the result never changes.

==============================  ============================================
Youngest older store touching   Action
the load's bytes
==============================  ============================================
none                            data from DMEM
covers every byte of the load   data from that store, error flag from DMEM
covers only some bytes          grant dropped, the load stops requesting
                                and rechecks every cycle until the overlap
                                has drained
==============================  ============================================

A response is captured one cycle after its grant, whether the access is
then in EX2 (stalled) or EX3. ``stall_ex2`` is asserted while any EX2
access still needs a grant. EX3 aligns and extends the data on
``ex3_ld_data``. A W load leaves bits 63:32 zero.

Partial stores (B, H and W) read their word through the load port in EX2
as loads do, for the error check only. ``ex3_mc`` is asserted for a load or
a partial store whose response is uncorrectable, unless an older store in
the list writes the whole word, since that word will be replaced before the
access takes effect.

Store buffer
------------

The buffer holds eight entries of word address, byte mask and data. The
stores of a bundle enter at ``wb_commit`` in slot order. A store is merged
into the youngest entry when that entry holds the same word and is not the
entry on the drain port, whose payload must hold until it is accepted. Every
other store takes a new entry. Entries drain from the oldest, one per
accepted ``sb_req_valid``, with the byte mask on ``sb_req_mask``. Bytes of
``sb_req_data`` outside the mask have no defined value.

The WB bundle's stores are counted against the free entries before the
same-cycle drain, and ``wb_stall`` is asserted while they do not fit.
``sb_req_urgent`` is asserted while the buffer is full, while WB waits for
room and while a register-space access at WB waits for the buffer to empty.
``sb_empty`` is asserted when no entry is left.

Register-space accesses
-----------------------

A register-space access waits at WB. When ``wb_mmio_go`` is asserted and the
store buffer is empty, the request is driven on the ``mmio_*`` port from
registers and held until ``mmio_ack``. The read data and error are
registered on the acknowledge and appear on ``wb_mmio_rdata`` and
``wb_mmio_err`` the next cycle, when ``wb_stall`` falls. ``mmio_wstrb`` is
0xF for stores and zero for loads. A store in the same bundle as the access
is not older than it, so it enters the buffer after the access.

If the bundle is flushed while its request is outstanding, the request is
held until acknowledged and the result is dropped. The access has then taken
place, so the issue unit must not flush a bundle after asserting
``wb_mmio_go`` for it.

Flush and reset
---------------

``flush_all`` clears the EX2, EX3 and WB copies of both slots and drops any
load response still due. It is obeyed whatever the ``adv_*`` inputs and
``wb_stall`` are. Committed stores in the buffer are kept.

The core soft reset reaches the unit on ``soft_reset``, and ``rst_n`` is
the reset of the whole block. The soft reset holds both slot pipelines in
reset, which clears the EX2, EX3 and WB copies and drops any load response
still due, and the load ports are withdrawn. A bundle at WB while
``soft_reset`` is high does not commit. The issue unit keeps ``wb_commit``
low in that cycle, and the unit also takes none of its stores into the
buffer. The store buffer keeps every committed store and drains it while
the soft reset is held and after it. A register-space request already raised on ``mmio_req`` is held
until ``mmio_ack`` and its answer is dropped, as for a flush, and an
access whose request has not been raised is not made. A register-space
access of the restarted program starts only once the held request has
been answered, so every acknowledge reaches the request it belongs to.

``rst_n`` clears the pipeline, the buffer and the register-space request,
so buffered stores are lost. The DMEM and register-space requests are
withdrawn while ``rst_n`` is low.

Interface additions
===================

The following behaviour goes beyond the port list of the unit interfaces
and must be honoured by the issue unit.

=====================  ====================================================
Signal                 Addition
=====================  ====================================================
``wb_stall``           also asserted while the WB stores do not fit in the
                       store buffer, and ``wb_commit`` must stay low then
``stall_ex2``          ``adv_ex2`` and ``adv_ex3`` must be low while it is
                       asserted, and ``adv_ex2`` must not load an occupied
                       EX2 without ``adv_ex3``
``sb_req_urgent``      also asserted while WB waits for room or for the
                       buffer to empty
``wb_mmio_go``         once asserted, the bundle must commit or take the
                       MMIO exception, never an interrupt
``soft_reset``         input, the core soft reset level from the control
                       unit; it clears the slot pipelines and leaves the
                       store buffer and a raised register-space request to
                       finish, as given in section Flush and reset, and
                       ``wb_commit`` must stay low while it is high
=====================  ====================================================

Verification
============

Both testbenches are self-checking against models written from the
instruction set, and run in both simulators and from a random initial state.
Assertions in ``dv/exec/rdn_lsu_sva.sv`` are bound into ``rdn_lsu`` and
``rdn_lsu_slot`` and run with the LSU test.

===============  ==========================================================
Testbench        Checks
===============  ==========================================================
``tb_mac_alu``   every ALU function, shift amount, multiply and MAC flag
                 combination over corner operands, AEXT at every shift with
                 rounding ties and saturation bounds, back-to-back
                 accumulation into one and into alternating accumulators,
                 and random traffic under random EX2 stalls and holds with
                 a reset in mid-traffic
``tb_lsu``       circular walks in both directions with wraps, a bit-
                 reversed walk over 16 entries, forwarding and the partial-
                 overlap stall, drain order and youngest-only coalescing
                 against every committed prefix of memory, a full buffer,
                 partial-store checks on poisoned words, register-space
                 ordering behind buffered stores and its error response, an
                 orphaned request, alignment and access faults, soft resets
                 with committed stores behind a blocked drain and during a
                 drain, soft resets with a register-space request
                 answered after, during and right after the reset, and
                 random traffic with grant denial, drain backpressure,
                 interrupts, injected double-bit errors, a soft reset and
                 a reset in mid-traffic
===============  ==========================================================

The orphaned request is produced by breaking the ``wb_mmio_go`` rule on
purpose, once with the flush after the request and once in the same cycle
as ``wb_mmio_go``.
