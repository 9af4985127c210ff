.. ===========================================================================
.. dmem.rst : data memory banks, arbiter, scrubber and registers
.. ===========================================================================

Data Memory
===========

.. sectnum::

Design
------

``rdn_dmem`` holds the 256 KiB data memory in eight banks of 4096 words of
72 bits (64 data bits and eight Hsiao check bits). Each bank is one
``rdn_ram_sp`` of 4096 x 72, which the wrapper builds from four 2048x39
macros. Words are interleaved, so the bank is bits 2:0 of the word address
and the row is bits 14:3. Every bank serves one access a cycle for load slot
0, load slot 1, the store-buffer drain, the DMA port, the scrubber and the
initialization walk. The
DMA port is shared by the DMA engine and the APB data window (``0x40000`` to
``0x7FFFF``). A request that waits on the port keeps its source until it is
granted, and otherwise the two sources alternate.

The modules of the unit are listed below.

===================  =========================================================
Module               Contents
===================  =========================================================
``rdn_dmem``         DMA port sources, wait counters, bank access muxes, B1
                     routing, responses and error events
``rdn_dmem_arb``     arbiter of one bank, one instance per bank, with the
                     scrubber wait counter of that bank
``rdn_dmem_bank``    one bank: RAM, SECDED, read-modify-write merge and the
                     corrected write-back queue
``rdn_dmem_csr``     registers, APB data window and scrubber walk
``rdn_dmem_errq``    error event queue of one source
``rdn_dmem_init``    zero-fill walk of initialization
===================  =========================================================

Pipeline
--------

A bank access takes two stages, which are listed in the table below.

=====  =============  =====================================================
Stage  Core stage     Work
=====  =============  =====================================================
B0     EX2            arbitration, macro address and write data, encode of
                      full-word writes (encoders sit before the bank mux)
B1     EX3            macro read-out, row select, syndrome, correction,
                      response; for an atomic sequence merge, re-encode and
                      write back into the same row
=====  =============  =====================================================

A load is granted in B0 and returns its corrected data in B1, exactly one
cycle later. Alignment is done by the load-store unit after it captures the
word. The longest path is the write-back of an atomic sequence in B1 (macro
output, row select, syndrome, correction, merge, encode, macro data input).
Timing of the unit within the whole design is given in Redondo-DSP Synthesis, as measured by ``make synth``.

A full-word write (mask ``0xFF``) is written in B0. A partial write of the
store buffer or the DMA port is a read-modify-write. The word is read in B0
and merged, re-encoded and written in B1. The bank is held in B1, so nothing
else reaches it between the read and the write. When the read finds a
double-bit error, the merged word is written with its check bits XOR
``RDN_POISON_MASK``, so every later read decodes it as uncorrectable with
the poison syndrome. A merge into a word with a single-bit error writes it
back corrected. A write accepted by ``sb_req_ready`` or ``dma_req_ready`` is
seen by every access granted after it. A write of an atomic sequence that
has been accepted completes even when ``rst_n`` is asserted in the next
cycle.

Errors on reads
---------------

Every read decodes the word. The returned data and error code follow the
table below.

==========================  ==============  =========================  ==========
Word read                   Data returned   ``*_rsp_err``              Write-back
==========================  ==============  =========================  ==========
clean                       stored data     ``RDN_DMEM_ERR_NONE``      none
single-bit error            corrected data  ``RDN_DMEM_ERR_CORR``      queued
double-bit error or poison  zero            ``RDN_DMEM_ERR_UNCORR``    none
==========================  ==============  =========================  ==========

A read that finds a single-bit error queues its row in the bank's correction
queue (two entries, a row already queued is not queued again). The scrubber
serves the queue with an atomic read-correct-write. It reads the word again
and writes the corrected word only when that read still shows a single-bit
error, so a write that lands between the first read and the correction is
kept. A full queue drops the row and sets ``FIX_DROP``, and the scrubber finds
the word again on a later pass.

Each reader class reports its errors on one error source. Loads and
store-buffer merges report on ``RDN_ERR_DMEM_LOAD``, the DMA port (DMA
engine and data window) on ``RDN_ERR_DMEM_DMA`` and the scrubber walk on
``RDN_ERR_DMEM_SCRUB``. An event carries the syndrome, the uncorrectable
flag and the byte address of the word. The re-read of a read-correct-write
reports nothing. Events of one source are queued (four entries for loads, two
for the others) and leave at one a cycle, and an event that finds its queue
full is counted in ``EVENT_LOST``. A data-window access to an uncorrectable
word is answered with ``rb_err``.

Arbitration
-----------

Each bank grants at most one requester a cycle, in the order of the table
below. A requester is raised when it has waited seven cycles on the bank.
The store buffer is also raised while ``sb_req_urgent`` is set. No
two-cycle atomic sequence (a store-buffer read-modify-write or a scrubber
read-correct-write) starts on a bank where the DMA port has waited six
cycles, so a raised DMA request is never held off by a sequence that started
the cycle before.

=====  ===============================================================
Order  Requester
=====  ===============================================================
1      DMA port, raised
2      initialization walk, raised
3      scrubber, raised (read-correct-write first, then the walk)
4      store buffer, raised
5      load slot 0, then load slot 1, when nothing on the bank is raised
6      store buffer
7      DMA port
8      scrubber
9      initialization walk
=====  ===============================================================

A bank in the second cycle of an atomic sequence grants nothing. The DMA
port is therefore granted within eight cycles of presenting a request on any
bank, under any load, store and scrub traffic. Two loads to one bank in one
cycle are served in two cycles, slot 0 first. The load grant ``ld_gnt`` is
formed from registered state (hold, raised DMA, walk and scrubber), the
store buffer's raise and a compare of the row with the registered walk row,
so it is a short path from the address. A raised
request keeps loads off its bank even in a cycle where the atomic guard
stops it. The requester rules assumed are: the store buffer and DMA port
follow the valid/ready rule, a load may be withdrawn, and a waiting load
stalls the bundles behind it, so the store buffer is not refilled and
``sb_req_urgent`` does not stay set while a load waits. A store buffer that
held ``sb_req_urgent`` for good would keep loads off its bank.

Scrubber
--------

The walker reads one word at a time, starting at ``SCRUB_POS`` and wrapping
after the last word. After each walk read it waits ``SCRUB_INTERVAL``
cycles before it asks for the next word, and it asks at the lowest priority
until it has waited seven cycles on the bank. A full pass of 32768 words
therefore takes at least 32768 x (``SCRUB_INTERVAL`` + 2) cycles. A walk read
with a single-bit error reports it and queues the word for correction, and
one with a double-bit error or poison reports it and leaves the word as it
is. Clearing ``EN`` stops the walk after any request already made. The
correction queue is served whether the walk is enabled or not.

Initialization
--------------

After power-up every word holds random data and check bits, and a 32-bit
write of the DMA or the data window would merge into an uncorrectable word
and write it back poisoned. The initialization walk therefore starts by
itself from ``rst_n``. While ``rst_n`` is low it is held at row 0 with
``BUSY`` set, and it writes the first row in the first cycle after the
release. Writing 1 to ``INIT_CTRL.START`` runs it again. ``BUSY`` then
reads 1 from the cycle after the write is accepted. In both cases ``BUSY``
stays set until the last row is written, and ``DONE`` is then set. A start
written while ``BUSY`` is set is ignored.

The walk writes zero data with zero check bits, which is the Hsiao code word
of zero, row by row from row 0 to row 4095. In each row it writes every bank
in a cycle where nothing else is granted on that bank, and it moves to the
next row when all eight banks hold the current one. With the memory
otherwise idle it writes one row a cycle, so ``BUSY`` is set for exactly
4096 cycles. A row that is not finished seven cycles after the walk reached
it is raised on every bank still to be written. A raised walk yields only to
a hold cycle and a raised DMA request, so every row is finished within 11
cycles and ``BUSY`` is set for at most 45,056 cycles under any traffic.

The walk started by reset is part of the reset of the data memory, so no
other request is presented to a bank until it is done. No load is granted,
``sb_req_ready`` and ``dma_req_ready`` stay low, the scrubber walk does not
read, and the data window answers with ``rb_err``. With the banks
otherwise idle it writes one row a cycle in all eight banks, and ``BUSY`` is
set for exactly 4096 cycles. Every request presented during that time is
served by the arbitration from the first cycle after ``BUSY`` falls.

While a walk started by ``START`` runs, a request to a row that it has not
finished waits. This holds for loads, store-buffer drains, DMA reads and
writes (full or partial) and scrubber walk reads. Such a request is not
presented to the bank, does not count towards its raise and is granted once
the walk has moved past its row. A read therefore never sees the old contents, a partial write merges
into zero, and no write lands ahead of the walk, so the walk never
overwrites one. Requests to finished rows are served as usual, and the
bounds of the arbitration apply from the cycle the row is finished. A write
accepted before ``BUSY`` rose is overwritten by the walk. While ``BUSY`` is
set, every data-window access is answered with ``rb_err`` without reaching
the memory, because the window must answer within 32 cycles. The control
window is served as usual.

A reset while ``BUSY`` is set stops the walk and starts it again from row 0,
so every release of ``rst_n`` leaves the whole memory zero. A write of an
atomic sequence accepted before the reset lands before the walk reaches its
row, because the walk starts at least four cycles later.

Registers
---------

The control window is register window 3 (``RDN_WIN_DMEM_CSR``). Offsets
and fields are in ``rdn_dmem_regs.vh``, and the registers are listed below.
Unlisted offsets answer with ``rb_err``.

======  ===============  ======  ============================================
Offset  Name             Access  Contents
======  ===============  ======  ============================================
0x000   SCRUB_CTRL       RW      bit 0 EN, reset 0
0x004   SCRUB_INTERVAL   RW      bits 15:0 cycles between walk reads,
                                 reset 1024
0x008   SCRUB_POS        RW      bits 14:0 next word address of the walk
0x00C   SCRUB_PASSES     RO      completed passes, saturating
0x010   ECC_STATUS       W1C     bit 0 CORR, 1 UNCORR, 2 POISON, 3 FIX_DROP,
                                 4 EVENT_LOST
0x014   CORR_COUNT       WC      correctable events, saturating; a write
                                 clears it
0x018   UNCORR_COUNT     WC      uncorrectable events, as above
0x01C   FIXED_COUNT      WC      words written back by read-correct-write
0x020   LAST_ADDR        RO      byte address of the latest event
0x024   LAST_INFO        RO      bits 7:0 syndrome, 8 uncorrectable,
                                 9 poison, 11:10 source (0 load, 1 DMA
                                 port, 2 scrubber)
0x028   INIT_CTRL        RW      bit 0 START (write 1 to start, reads 0),
                                 1 BUSY (RO, set by reset and by START),
                                 2 DONE (RO, set when a walk completes,
                                 cleared by START and by reset)
======  ===============  ======  ============================================

In the data window a 32-bit access reaches the half of the word given by
address bit 2. A write is a read-modify-write of the word with the byte
strobes as its mask. The window answers within the 32 cycles that the
register bus allows, because the port serves it within 16 cycles even
behind a waiting DMA request.

Bank model
----------

The bank pipeline was model-checked cycle by cycle before the RTL was
written (``dv/model/dmem_bank.m``, run by ``make model``). The model holds
one bank with one word of two bytes, the store buffer writing the value 1
and the DMA port the value 2, both load slots, the store-buffer head with
its urgent flag, the DMA port, the correction queue and the walk. Bit
flips land between cycles, and a second flip makes a word uncorrectable. It
checks that every good word holds exactly the bytes of the writes granted to
it (byte-disjoint writes both survive, and a correction never overwrites a
write that landed first), that an uncorrectable word stays uncorrectable and
only a lost word carries poison, that every read returns the data and error
state of the word at its grant, and that the DMA port waits fewer cycles
than the raise threshold.

The raise threshold is three in the model (guard two) to keep the state
space small, and the full run explores about 0.9 million states in under
three minutes on eight threads. The following was found and decided while
writing it:

* At a threshold of three, a partial store and the loads can starve. The
  DMA port, the scrubber and the store buffer can each be raised every four
  cycles and hold the bank for two, and the guard blocks atomic sequences
  half of the time. Bounded progress of loads, stores and the scrubber
  therefore needs a threshold of six or more, and the model checks it only
  there. With ``RAISE_WAIT`` set to the design's seven, the model finds
  every load, store and scrubber request served within eleven cycles and no
  other error, in 8.1 million states and 23 minutes on eight threads. That
  run is too long for ``make model``, which keeps the threshold of three.
* Without the atomic guard the DMA port waits past the bound behind a
  sequence that started in its sixth cycle (``USE_GUARD`` false).
* A correction that writes back the data of the first read instead of
  reading again overwrites whatever reached the word in between. The first
  trace found turns a word that became uncorrectable after the first read
  back into a clean word with wrong data (``USE_REREAD`` false).
* A load that could be presented by slot 0 in every cycle starves slot 1.
  The load-store unit stalls the bundle until both slots are granted.

The model leaves out multiple words and the correction queue's second
entry, the store buffer behind its head, data windows and resets.

Verification
------------

The testbench ``tb_dmem`` runs every requester at once against a reference
memory written from this description, on 64 hot words (eight in a third of
the run), with random masks, bit flips, the scrubber and withdrawn loads. It
also runs the directed cases in the table below. Bound checkers
(``rdn_dmem_sva.sv``) cover the handshakes, one access a bank, one hold
cycle, the DMA port bound of eight cycles and a bound of 16 cycles on
loads, the store buffer and the scrubber.

=================================================  ===========================
Case                                               Check
=================================================  ===========================
store and DMA writes with disjoint masks on one    both survive, 32 trials
word, presented together
single-bit error, queued correction, DMA write     the DMA data is kept
before or after the read-correct-write
second flip after the correction is queued         the word stays
                                                   uncorrectable
double-bit error under a partial store             written back poisoned,
                                                   then loads, DMA reads, a
                                                   DMA merge and two scrubber
                                                   passes report poison
scrubber pass over a single-bit error              event and one write-back
six loads in a row on one bank with single-bit     ``FIX_DROP`` set
errors
16 load pairs on idle banks with single-bit        ``EVENT_LOST`` set, pairs
errors                                             granted together
walk started three words before the end            one pass counted, position
                                                   wraps
reset in mid-traffic, twice                        every requester granted in
                                                   the first cycle after the
                                                   walk that reset starts
each bank under full load, store, scrub and DMA    DMA port served within
pressure, 600 cycles                               eight cycles
=================================================  ===========================

Both testbenches wait for the walk that reset starts before they use the
memory. The testbench ``tb_dmem_init`` fills every macro cell with random
data and check bits, runs the cases in the table below against a reference
memory that is cleared when ``BUSY`` rises, and fails on any error event
after a walk where the table says so.

=================================================  ===========================
Case                                               Check
=================================================  ===========================
random contents at reset, requests on every port   ``BUSY`` for exactly 4096
and the data window presented through the walk     cycles, nothing granted
                                                   and the window answered
                                                   with ``rb_err`` until it
                                                   ends, every port granted
                                                   in the next cycle, every
                                                   word loads as zero, 256
                                                   DMA reads and a scrubber
                                                   run find no error
new random contents by backdoor                    DMA reads find
                                                   uncorrectable words
walk on an idle memory, second start while         ``BUSY`` for 4096 cycles,
``BUSY``, data-window read and write while         both window accesses
``BUSY``                                           answered with ``rb_err``,
                                                   every word loads as zero
                                                   with no error
256 DMA and 64 data-window 32-bit writes after     loads, DMA and window reads
the walk                                           return the merged data,
                                                   ``ECC_STATUS`` stays zero
load, DMA read, partial store and partial DMA      each waits for the walk,
write on rows ahead of the walk, full DMA and      reads return zero, partial
store writes ahead of it and behind it             writes merge into zero,
                                                   full writes are kept
walk under random loads, stores, DMA and the       every response matches,
scrubber on all rows                               ``BUSY`` for at most 45,056
                                                   cycles, bound checkers hold
walk with load slot 0 on one bank in every cycle   the walk is raised on that
                                                   bank, ``BUSY`` for exactly
                                                   32,761 cycles (eight a row
                                                   after row 0)
reset after 1000 to 1500 cycles of a walk          the walk starts again at
                                                   row 0, nothing granted
                                                   for 4096 cycles, then
                                                   every requester granted,
                                                   ``INIT_CTRL`` reads
                                                   ``DONE``
new random contents, walk with the scrubber        no error event, every word
enabled from word 100                              loads as zero
=================================================  ===========================

The bound checkers also hold every grant during a walk to a finished row,
keep the data window off the banks while ``BUSY`` is set and bound each row
of the walk to 11 cycles.

Both tests pass in both simulators and from a random initial state at seed
1, and were also run at seeds 2, 3 and 9 in one or two of those modes. Their
line coverage was last measured before the walk started from reset, when
together they reached every line of the unit's own modules. In ``tb_dmem``, data window results are checked only on words
that no other requester writes, because the testbench can't see when the
window is granted.
