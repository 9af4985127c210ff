.. ===========================================================================
.. design_review.rst : review findings against the plan and their tests
.. ===========================================================================

==============================
Redondo-DSP Design Review
==============================

.. sectnum::

Findings
========

The plan was reviewed before design work against the requirements alone, and
a second set of cases was read against it later. Each finding below was shown with a concrete failing case, and the
plan or the specification now carries the fix. Severity is high where the
fault gives a silent wrong result, a lost lock, a hang or a missed target.
The last column names the test or run that covers the finding and what it
showed on the design as it stands; the results are those of ``make test``
unless another target is named.

The table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - The scoreboard released results only at WB, so back-to-back MACs into
       one accumulator and post-modify chains issued once every four or five
       cycles and the FIR kernel ran at a quarter of peak.
     - high
     - Readiness by producer class at its bypass point; a MAC into the
       accumulator of an older MAC takes the EX3 feedback and never stalls;
       destinations stall only against later-landing writes; a flush clears
       the state of killed bundles.
     - ``core/tb_core`` (program timing: back-to-back MACs, ALU and post-modify chains at one bundle a cycle, cycle counts checked) and ``top/tb_top:fir64`` (98.1% of peak MAC issue); both pass.
   * - DR-2
     - A store of the own bit coalesced into an older store-buffer entry and
       drained before the samples it announced; an MMIO doorbell overtook
       buffered stores.
     - high
     - The buffer drains in allocation order and coalesces only into its
       youngest entry; MMIO waits for an empty buffer; a waiting buffer is
       raised after seven cycles.
     - ``exec/tb_lsu`` (drain order, youngest-only coalescing, MMIO behind buffered stores) and ``core/tb_core`` (program mmio: doorbell checked against memory under load traffic); both pass. The end-to-end own-bit test at the top level is listed in the verification plan.
   * - DR-3
     - A branch mispredicted in EX1 while an older loop-end bundle was in EX2
       restored the architectural loop count and the loop ran once more.
     - high
     - Each bundle carries its speculative loop state; an EX1 flush restores
       it from the flushing bundle, a WB flush from the architectural
       registers.
     - ``fetch/tb_fetch`` (mispredicted branch and WB flush at every position of one- to four-bundle loop bodies), ``core/tb_core`` (program loops) and ``top/tb_top:loops``; all pass.
   * - DR-4
     - A Gray word pointer that jumped by a whole frame changed two bits at
       once; the reader could capture a wrong pointer and read a consumed
       frame again.
     - high
     - Only a Gray frame counter crosses, one step per frame; storage is
       addressed by frame index and slot.
     - The frame FIFO proof in ``dv/formal/fifo`` (no drop, no duplicate, frame counter sampled at any skew; unbounded) and ``tdm/tb_tdm_port`` at random clock ratios; both pass.
   * - DR-5
     - A parity error on a locked L1 line whose L2 copy was poisoned left the
       locked way empty for good; a tag error lost a locked line's address.
     - high
     - Locked ways keep tag and lock as refetch-pending; a matching fill
       goes into that way; a failed refetch is requested again; only a
       forced invalidate unlocks; L1 tags carry SECDED.
     - ``fetch/tb_fetch`` (parity error on a locked line whose refetch comes back poisoned: the fault reaches the bundle and the line returns to its locked way) and ``l2/tb_l2`` (refetch of a poisoned locked line); both pass. At the top level, ``top/tb_top:inject_lock`` (``make test``, in Verilator, the four-state simulator and from a random start, and in ``make campaign``) locks a line into L1, flips one parity bit of its second packet and two bits of its L2 copy, and checks the instruction machine check at the first bundle of that packet (cause, EPC and BADADDR against the ISS), the two logged events, the return of the handler, and that the line is valid and locked in its own way after two other lines of its set have been fetched twice; passes.
   * - DR-6
     - L1 hits never touch L2, so L2 aged out locked L1 lines and their
       parity repair went to AXI, far beyond 40 cycles.
     - high
     - An L1 preload-and-lock pins the line in L2, counted against the set's
       three lockable ways.
     - ``l2/tb_l2`` (an L1 lock pins the line in L2; every parity repair of a line L1 holds hits in L2 in 6 to 7 cycles) and ``fetch/tb_fetch`` (repair cost 13 to 19 cycles against 40); both pass. The repair was not measured at the top level with a thrashed L2 set.
   * - DR-7
     - A divide started at commit delivered its result four cycles past the
       20-cycle limit.
     - high
     - The divide starts in EX1; a WB flush kills an uncommitted divide.
     - ``div/tb_divsqrt`` (every operation at most 20 cycles, kill in every cycle) and ``core/tb_core`` (program div: a divide killed by a fault, one finishing across a trap); both pass.
   * - DR-8
     - A fixed poison check pattern decoded as clean for one merged value in
       256 and as a single-bit error for 72 in 256.
     - high
     - A poisoned word carries the check bits of its data XOR a fixed
       weight-7 mask (``8'h7F``), which decodes as uncorrectable also with one
       more flipped bit. The weight-2 mask used first decoded as a single-bit
       error after one more flip in 52 of 72 positions (finding CR-14).
     - ``common/tb_secded`` (the poison mask decodes as uncorrectable alone and with each of the 72 single flips, and no double-bit error gives its syndrome; 624 failures with the weight-2 mask) and ``dmem/tb_dmem`` (a double-bit error under a partial merge, then loads, DMA reads and scrubber passes all report poison); both pass.
   * - DR-9
     - A raised store-buffer read-modify-write and a scrubber correction held
       a bank for four cycles, so DMA waited ten.
     - medium
     - A raised DMA request outranks the others, and no two-cycle atomic
       sequence starts where DMA has waited six cycles.
     - ``dmem/tb_dmem`` (bounded-progress assertion: DMA served within eight cycles on every bank under full load, store and scrub pressure) and the bank model in ``dv/model/dmem_bank.m`` (``make model``); both pass.
   * - DR-10
     - With BCLK stopped no sync-loss event fired, and a port reset waited
       forever on the clock mux handshake.
     - medium
     - The core side times the frame period and reports sync or clock loss;
       a port reset forces the mux onto the ``mclk`` divider.
     - ``tdm/tb_tdm_port`` (BCLK stopped mid-frame in slave mode, sync loss then clock loss reported, port reset with BCLK stopped, reconfiguration as master, access in the first cycle after reset); passes.
   * - DR-11
     - A one-bundle loop body straddling two packets took two cycles an
       iteration.
     - medium
     - Loop bodies that fit in the fetch buffer are replayed from it with F1
       idle.
     - ``fetch/tb_fetch`` (zero-cycle back edge of a one-bundle loop at all 16 word offsets, across packets and into a cold line) and ``top/tb_top:timing`` (back edges at every packet alignment); both pass.
   * - SR-1
     - A locked converter channel whose ratio drifts through one switched to
       the transposed filter form with empty accumulators, so the first
       outputs after the switch were wrong and not reported.
     - high
     - The form is chosen only while the channel is muted for acquisition;
       once locked it is kept through a band around one, and leaving the
       band is handled as a rate change.
     - ``asrc/tb_asrc_switch`` (a locked ratio drifting from 1.00001 to 0.99999: no mute, no event bit, no interrupt, form kept), ``asrc/tb_asrc_form`` (a ratio drifting slowly through one in both forms) and ``asrc/tb_asrc_band`` (a drift out of the band, handled as a rate change and reacquired in the other form), each against the converter's bit-exact model; all pass in ``make test``. An abrupt 0.1 % rate step unlocks a locked channel with the reset gains, so the rule holds for drift only.
   * - SR-2
     - A spurious BCLK edge in slot 3 shifted the rest of a received frame by
       one bit; the frame was published before the late FSYNC revealed it.
     - high
     - A received frame is published only when the next FSYNC arrives at its
       expected bit; an early, late or missing FSYNC drops the held frame
       too.
     - ``tdm/tb_tdm_port`` (one extra BCLK edge in slot 3; the shifted frame is never delivered); passes.
   * - SR-3
     - A bit flip in a sample held in a port FIFO passed to DMEM, where new
       check bits covered the wrong value.
     - high
     - Every sample in the port FIFOs and DMA buffers carries parity,
       checked on read; an error mutes the frame and is reported as
       uncorrectable.
     - ``tdm/tb_tdm_port`` (a stored bit flipped in each FIFO: frame muted, logged uncorrectable) and ``dma/tb_dma`` (a bit flipped in a DMA frame buffer); both pass.
   * - SR-4
     - A partial store to a word with a double-bit error committed before
       the drain found the error, so no precise machine check was possible.
     - high
     - A partial store reads and checks its word in EX2 like a load, and the
       machine check is taken at WB; the poisoned merge remains for errors
       that appear later.
     - ``exec/tb_lsu`` (partial store to a poisoned word raises the data machine check at WB; an older full store hiding the error); passes. At the top level, ``top/tb_top:inject_dmem`` (``make test``, three ways, and ``make campaign``) puts a double-bit error under a halfword store and under a word store to the other half of the word: each takes the data machine check with BADADDR equal to the store's address, the logged event is uncorrectable with the word's syndrome, and the store commits after the handler has rewritten the word. A third halfword store follows a 64-bit store to the damaged word and takes no machine check; passes.
   * - SR-5
     - An unlocked hot L1 line aged out of L2; its parity repair then went to
       AXI and missed 40 cycles.
     - high
     - L2 is inclusive of L1: evicting an L2 line invalidates its unlocked L1
       copy.
     - ``l2/tb_l2`` (inclusion: evicting an L2 line invalidates its L1 copy, and every repair of a line L1 holds hits in L2); passes.

Review of later changes
=======================

The specification changes that came with the converter's form rule, the
one-direction TDM ports, the DMA endpoint rule, the L2 answer to a failed
prefetch, the wrong-path fill, the 32x32 multiply forwarded from EX3 and
the SDOUT enable were reviewed on paper against the requirements, with the
same method. The RTL was not read for this review. The findings below are
open unless the last column names a fix, and the open ones stand in the
README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Status
   * - AR-1
     - A port reset lands while the DMA offers a TX sample to port 0, and
       software leaves the port without TX slots. A port without TX keeps
       its sink closed, the offered sample is held, and the DMA, which
       offers one sink at a time, stops serving every channel.
     - high (hang)
     - A port without TX keeps its sink ready and discards whole frames, or
       a port leaving reset takes and discards the rest of a sink frame in
       progress.
     - open, no test
   * - AR-2
     - The timing budget table of the microarchitecture document reported
       the core clock as met, while the synthesis results gave a later run
       that misses by 162 ps.
     - high (missed target reported as met)
     - The budget table now reports the miss.
     - fixed in the documents
   * - AR-3
     - An 88.2 kHz input loses one FSYNC while its channel is in WAIT, so
       the measured input period doubles and the direct form is chosen. The
       loop then settles at a step of about 1.84, inside the direct band, and
       the channel locks in the direct form at 88.2 to 48 kHz, where input
       content folds into the audio band with no report.
     - high (silent wrong result)
     - Bound the direct form below a ratio of one by the form rule at the
       lock decision, and keep the wide band for LOCKED only.
     - open, no test
   * - AR-4
     - A subroutine return at the last line of a code aperture lets fetch
       miss on the next line before the redirect. The L2 logs the decode
       error of that wrong-path fill as uncorrectable, so a fault-free
       program raises the uncorrectable fault output.
     - medium
     - Log a bus error on an L1 demand fill only when a bundle takes the
       faulted packet.
     - fixed: L1 reports the line when a bundle takes the instruction bus
       error at WB, and L2 logs the report. ``top/tb_top:aperture_return``
       passes in Verilator, the four-state simulator and from a random
       start, and fails on the design before the fix (unexpected ``L2_BUS``
       event at line ``0x5040``). ``l2/tb_l2`` (phases 3, 14 and 15) and
       ``fetch/tb_fetch`` pass in the same three runs.
   * - AR-5
     - A converter channel reset acknowledged while one of its samples is on
       offer at the group endpoint changes the payload under valid, against
       the handshake rule of the unit interfaces.
     - medium (contradiction between documents)
     - Mask only positions not yet on offer, or state the exception in the
       unit interfaces.
     - open
   * - AR-6
     - A group frame accepted during the 64 clearing cycles after a channel
       leaves reset can be read as pushed or as discarded, so the first
       sample of the channel is not fixed by the converter document.
     - medium (lost sample or model mismatch)
     - State that the FIFOs are empty on release and that the channel takes
       samples from the cycle after its clearing ends.
     - open
   * - AR-7
     - The ISA gave a 32x32 multiply result two cycles after issue in one
       section and three in another.
     - low
     - The ISA now gives three cycles in both.
     - fixed in the documents

Protocol model findings
=======================

The two protocol models of ``make model`` found the cases below before the
RTL of the L2 and the data-memory arbiter was final. Each became a rule in
the unit document and a test.

.. list-table::
   :header-rows: 1
   :widths: 6 40 30 24

   * - Ref
     - Failing case
     - Fix
     - Covering test
   * - PM-1
     - A double-bit tag error in L2 lost a line that L1 still held, which
       broke inclusion.
     - L2 sends L1 a non-forced invalidate-all after a tag double-bit error.
     - ``l2/tb_l2`` (phase 5); passes.
   * - PM-2
     - Two L1 commands in flight gave completion pulses that could not be
       told apart.
     - One L1 command outstanding at a time, with an assertion on it.
     - ``l2/tb_l2`` under random ready and done delays; passes.
   * - PM-3
     - Without the atomic guard, a two-cycle sequence starting where DMA had
       waited six cycles broke the DMA bound.
     - The guard of the arbiter (no atomic start where DMA waited six).
     - ``dmem/tb_dmem`` bounded-progress assertion; passes.
   * - PM-4
     - A correction written back without a fresh re-read turned a word that
       had become uncorrectable into a clean word with wrong data.
     - The scrubber's correction re-reads and re-checks the word atomically.
     - ``dmem/tb_dmem`` (second flip after a correction is queued); passes.
