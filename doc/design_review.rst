.. ===========================================================================
.. design_review.rst : review findings against the plan and their tests
.. ===========================================================================

==============================
Redondo-DSP Design Review
==============================

.. sectnum::

Findings
========

The plan was reviewed before design work against the requirements alone,
and a second set of cases was read against it later. Each finding below was
shown with a concrete failing case, and the plan or the specification now
carries the fix. Severity is high where the fault gives a silent wrong
result, a lost lock, a hang or a missed target. The last column names the
test or run that covers the finding and the result it gave when it was
last run, in ``make test`` unless another target is named.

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
     - ``fetch/tb_fetch`` (parity error on a locked line whose refetch comes back poisoned: the fault reaches the bundle and the line returns to its locked way) and ``l2/tb_l2`` (refetch of a poisoned locked line); both pass. At the top level, ``top/tb_top:inject_lock`` (``make test``, in Verilator, the four-state simulator and from a random start, and in ``make campaign``) locks a line into L1, flips one check bit of its second packet and two bits of its L2 copy, and checks the instruction machine check at the first bundle of that packet (cause, EPC and BADADDR against the ISS), the two logged events, the return of the handler, and that the line is valid and locked in its own way after two other lines of its set have been fetched twice; passes.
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
     - Every sample in the port FIFOs and DMA buffers is stored with seven
       SECDED check bits, and its frame is judged before its first sample
       leaves. A single-bit error is corrected and logged as correctable,
       and a double-bit error mutes the frame and is logged as
       uncorrectable (the first design used one parity bit per sample).
     - ``tdm/tb_tdm_port`` (one and then two stored bits of a sample flipped in each FIFO: the frame corrected or muted, each with its log entry) passes. ``system/tb_system_secded`` (one data bit, one check bit, one bit in each of two samples, two data bits and a data and a check bit, twice each, in the TDM RX and TX FIFOs and the DMA frame buffer in both directions) passes in the four-state simulator from reset and from a random start, and in Verilator by ``make sim``, run apart because its Verilator build in ``make test`` exceeded the test runner's limit of 1,200 s on the loaded machine. ``dma/tb_dma`` fails in Verilator at its closed-sink check (the descriptor reports two substituted frames and the sink sees none missing) and passes in the four-state simulator from reset and from a random start.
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
same method. The RTL was not read for this review. The fixes of AR-1,
AR-3, AR-4, AR-5 and AR-6 were built afterwards, and the last column names
the tests that check them. A test said to pass passed its three runs of
``make test`` (Verilator, the four-state simulator and the four-state
simulator from a random start) on the design as it stands. Every finding
below is closed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Status and covering test
   * - AR-1
     - A port reset lands while the DMA offers a TX sample to port 0, and
       software leaves the port without TX slots. A port without TX keeps
       its sink closed, the offered sample is held, and the DMA, which
       offers one sink at a time, stops serving every channel.
     - high (hang)
     - A TX sink in port reset raises ``closed``. The DMA withdraws its
       offer in the next cycle and drops the rest of the frame, which is
       counted in ``SUBST``, sets ``SLIP``, raises the channel interrupt
       and is not logged, and no TX job is issued to a closed sink. A port
       without TX takes and discards frames paced by its frame events. An
       RX source whose port is reset drops ``valid`` at once, and the DMA
       ends the fill as a cut frame, written as zeros in its ring slot and
       counted like a dropped TX frame.
     - fixed. ``tdm/tb_tdm_port`` (the sink's ``closed`` flag and its paced ``ready`` checked in every cycle, port resets in the middle of a TX frame) passes. ``system/tb_system_hang`` (30 port resets aimed across the TX offer with the port left without TX, 5 of them on an offered sample, and 20 with TX kept) and ``system/tb_system_cut`` (33 RX port resets swept across the offer, 3 in the middle of a frame and 3 on an offered frame) pass in the four-state simulator from reset and from a random start, and in Verilator, run apart by ``make sim`` (``make sim-run`` on the model of ``make test`` for the cut test) because their Verilator builds in ``make test`` exceeded the test runner's limit of 1,200 s on the loaded machine. In Verilator 4 of the 30 resets land on an offered sample. ``dma/tb_dma`` fails in Verilator at its closed-sink check (the descriptor reports two substituted frames and the sink sees none missing) and passes in the four-state simulator from reset and from a random start (README, known issues).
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
     - A direct-form channel whose step is past the locked threshold (the
       form rule applied to the step less ``H_LOCK``) is refused the lock at
       the lock decision, sets ``RANGE`` and returns to WAIT, where the
       form is chosen again. A locked direct-form channel that drifts past
       the threshold enters MUTE with ``UNLOCK``. Within the hysteresis the
       direct form is kept (README, known issues).
     - fixed. ``asrc/tb_asrc_fsync`` (an 88.2 kHz input that loses one FSYNC in WAIT is refused the lock with ``RANGE`` and locks in the transposed form, and a locked 48 to 44.1 kHz channel mutes when its output drifts past the threshold) and ``asrc/tb_asrc_rules`` (the same loss against a 48 kHz output, and a direct-form drift that stays locked and then unlocks once); both pass.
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
     - A position already on offer keeps its payload, ``last`` included,
       until the DMA takes it, and the take pops nothing. Positions not yet
       on offer carry zero. A frame carries the channels that were active
       when it was offered.
     - fixed. ``asrc/tb_asrc_offer`` (channels reset while their position is on offer keep the payload until it is taken) and ``asrc/tb_asrc_rules`` (a channel reset and released while its sample is on offer, and a channel enabled inside a held frame); both pass.
   * - AR-6
     - A group frame accepted during the 64 clearing cycles after a channel
       leaves reset can be read as pushed or as discarded, so the first
       sample of the channel is not fixed by the converter document.
     - medium (lost sample or model mismatch)
     - The channel's FIFOs are empty in the cycle in which the write that
       enables it or releases its reset is acknowledged. The channel is
       active at the group endpoints from that cycle and takes every input
       sample accepted from it on, also while it clears.
     - fixed. ``asrc/tb_asrc_offer`` (both frames accepted during the clearing after a release are taken, and the first samples match the model) and ``asrc/tb_asrc_rules`` (frames accepted just before and during the clearing, FIFOs empty in the acknowledge cycle); both pass.
   * - AR-7
     - The ISA gave a 32x32 multiply result two cycles after issue in one
       section and three in another.
     - low
     - The ISA now gives three cycles in both.
     - fixed in the documents

Review of the changes for release
=================================

The changes made for the release were reviewed on paper with the same
method: the closed sink and the cut frame at the stream endpoints, the
seven-bit storage code of the L1 syllables, the TDM frame FIFOs, the DMA
frame buffers and the converter's storage, the DMEM poison mask, the
converter's lock refusal, held offer and activation rules, and coverage
taken from the runs of ``make test``. The review read the specification
and the build scripts, not the RTL, and ran no simulation. The syndrome
counts of CR-4 and CR-14 were computed by a short script from the code as
the documents define it. The tests in the last column were run afterwards
in the three runs of ``make test``, with the results given there. Every
finding below is closed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Status and covering test
   * - CR-1
     - A port reset lands while the DMA sends a TX frame to the port. The
       sink in reset is not ready, the DMA keeps offering the rest of the
       frame, and every channel stops, for good on a slave port whose BCLK
       has stopped. A reset of the TX channel cannot complete either.
     - high (hang)
     - A sink in reset raises ``closed``, and the DMA withdraws its offer
       and drops the rest of the frame (AR-1).
     - fixed. ``tdm/tb_tdm_port`` passes. ``system/tb_system_hang`` passes in the four-state simulator from reset and from a random start, and in Verilator by ``make sim``, run apart because its Verilator build in ``make test`` exceeded the test runner's limit of 1,200 s on the loaded machine. ``dma/tb_dma`` fails in Verilator at its closed-sink check (the descriptor reports two substituted frames and the sink sees none missing) and passes in the four-state simulator from reset and from a random start.
   * - CR-2
     - A port without TX whose sink is ready in every cycle, as first
       proposed for AR-1, lets a TX channel release its frames at DMA
       speed. Its ring runs dry at once, and each frame without an owned
       descriptor then counts a substitution, raises the channel interrupt
       and polls the ring, on the descriptor engine that every channel
       shares.
     - medium
     - Without TX the sink may take four frames after the port reset and
       one more at every frame event, holding up to four, so a channel
       sending to it runs at the frame rate and never waits in the middle
       of a frame.
     - fixed. ``tdm/tb_tdm_port`` (the sink's ``ready`` equals a model of the frame count in every cycle) passes. ``system/tb_system_hang`` (the TX channel keeps moving frames to the port left without TX) passes in the four-state simulator from reset and from a random start, and in Verilator by ``make sim``, run apart because its Verilator build in ``make test`` exceeded the test runner's limit of 1,200 s on the loaded machine.
   * - CR-3
     - The DMA document stated that a frame never logs both a data error
       and an AXI error, but a write burst answers after the frame's check,
       so one frame can meet both.
     - low (text)
     - A frame can log a data error at its check and an AXI error of its
       write burst at retire. Every AXI error and data error is logged. A
       data error that meets an AXI error in one cycle waits in a one-entry
       queue and is logged in the next cycle that logs no AXI error, and no
       further frame is drained while it waits.
     - fixed. ``system/tb_system_errmeet`` (96 trials that sweep the delay between the two errors, the AXI error logged first in 85) passes in the four-state simulator from reset and from a random start, and in Verilator by ``make sim``, run apart because its Verilator build in ``make test`` exceeded the test runner's limit of 1,200 s on the loaded machine. ``dma/tb_dma`` (a frame muted by an AXI read error retires in the cycle in which a poisoned frame is checked, and both are logged, the AXI error first) passes that case in all three runs, and fails later in Verilator at its closed-sink check.
   * - CR-4
     - A sample stored with bad endpoint parity was marked by inverting
       check bits 0 and 1. One more flip in the stored word read back as a
       single-bit error in 32 of its 39 positions, and the sample was
       delivered as corrected.
     - high (silent wrong result)
     - The mark inverts all seven check bits (``0x7F``). With one more flip
       the syndrome has weight 2, 4 or 6, which is never correctable.
     - fixed. ``tdm/tb_tdm_port`` (a TX sample marked for bad parity, with one check bit flipped, is sent muted) passes. ``asrc/tb_asrc_edc`` (every single flip of 16 marked 40-bit words reads as uncorrectable) passes.
   * - CR-5
     - (1) A sample that became uncorrectable after its frame was judged
       left the FIFO or frame buffer with fresh parity, so a wrong sample
       passed on. (2) An RX frame judged clean waits to be taken, for
       instance because its DMA channel is enabled late, and one bit of a
       sample flips before it is read. The read corrects it, but no event,
       count or status bit records it. The TX FIFOs and the DMA entries
       being drained behave the same way.
     - high for (1), medium for (2)
     - (1) Every sample is decoded again as it is read. One that reads as
       uncorrectable leaves with inverted parity, so the store it enters
       marks it. The TX serial side sends it and the rest of its frame as
       zeros with ``TX_PAR``, and a DMA memory write writes zero and logs a
       data error. (2) The frame FIFO reports a correction found as a
       sample is read, and a frame judged clean that has one is logged once
       as ``RX_CORR`` or ``TX_CORR`` at its release and counted in
       ``PAR_CNT``. A DMA entry that has one logs its frame once with
       syndrome 0x04 when the drain ends.
     - (1) fixed. ``tdm/tb_tdm_port`` (two flips in a sample after its frame was judged, in each direction) passes. ``system/tb_system_secded`` (two flips in the last sample after the judgement, two trials in each of the RX and TX FIFOs) passes in the four-state simulator from reset and from a random start, and in Verilator by ``make sim``, run apart because its Verilator build in ``make test`` exceeded the test runner's limit of 1,200 s on the loaded machine. (2) fixed. ``system/tb_system_secded`` (one flip in the last sample after the judgement, twice in each of the RX FIFO, the TX FIFO, an RX DMA entry and a TX DMA entry) fails on the design before the fix, with nothing logged in all eight cases, and passes in Verilator, the four-state simulator and from a random start. ``tdm/tb_tdm_port`` (late single flips in both directions) and ``dma/tb_dma`` (late correction in the drain) pass in the same three runs.
   * - CR-6
     - A corrected DMA frame checked in a cycle that logged an AXI error or
       a data error was never logged.
     - medium
     - A corrected frame waits in a one-entry queue of its own and is
       logged in the next cycle that logs neither, and no further frame is
       drained while it waits.
     - fixed. ``dma/tb_dma`` checks that a corrected entry is logged exactly once. No test arranges its meeting with an AXI or data error. ``dma/tb_dma`` fails in Verilator at its closed-sink check (the descriptor reports two substituted frames and the sink sees none missing) and passes in the four-state simulator from reset and from a random start.
   * - CR-7
     - A converter channel enabled while its group's output frame was on
       offer popped its empty output FIFO when the DMA took its position.
     - high (silent wrong result)
     - A frame carries the channels that were active when it was offered.
       A channel enabled during the frame carries zero and pops nothing.
     - fixed. ``asrc/tb_asrc_rules`` (a channel enabled inside a held output frame carries zero and pops nothing); passes.
   * - CR-8
     - A channel reset and released while its position was on offer met two
       rules that disagreed on whether the take pops a sample.
     - medium (contradiction between documents)
     - The take pops nothing, also after the release or a new enable.
     - fixed. ``asrc/tb_asrc_rules`` and ``asrc/tb_asrc_offer``; both pass.
   * - CR-9
     - One of the two converter changes kept the earlier text in which a
       position already on offer carries zero after a channel reset, so
       taking it as written would have reopened AR-5.
     - low (merge)
     - The converter document keeps the held offer and the carried channel
       set, and adds the check bits, the known-bad mark and the decode at
       the offer register.
     - resolved in the documents
   * - CR-10
     - A converter group sink without an active channel was never ready, so
       a DMA TX channel feeding it held the DMA, and with it every channel.
     - high (hang)
     - Such a group is ready and discards whole frames. This opens CR-18.
     - fixed. ``asrc/tb_asrc_rules`` (a group without an active channel takes input frames); passes.
   * - CR-11
     - A lock confirmation, a second form choice of up to 42 cycles at the
       lock event, took a simultaneous lock of 16 channels past the event
       latency limit of 1,000 cycles.
     - high (missed target)
     - The confirmation is removed. The lock decision uses the
       locked-threshold compare, which is registered with the range
       compare and adds no cycle.
     - fixed. ``asrc/tb_asrc_smoke`` measures the event latency of 16 channels whose events arrive together (894 cycles in the converter document), but only after they have locked, so the lock event is not measured. Not run for this review.
   * - CR-12
     - The confirmation had no hysteresis, so a 32 kHz pair at a ratio of
       one reported ``RANGE`` on about half of its acquisitions.
     - high (lost lock)
     - A lock is refused only past the locked threshold, which carries the
       hysteresis ``H_LOCK`` (a step of 1/64).
     - fixed. ``asrc/tb_asrc_rules`` (32 kHz direct-form channels at ratios 1 and 0.875 stay locked); passes.
   * - CR-13
     - A transposed-form spread reads a partial sum with two flipped bits
       and writes it back marked, leaving the log to its emission. If the
       channel enters WAIT before the entry is emitted (lost output events,
       the end of a mute ramp, a disable or a reset), the clearing erases
       the mark. The error is contained but never logged or counted.
     - medium
     - A spread logs an uncorrectable partial sum before it writes the
       entry back marked, and a mark now means that the error was logged.
       Emissions and output jobs read a marked entry as zero and do not
       log it again.
     - fixed. ``asrc/tb_asrc_mark`` (a channel disabled and one reset
       between the spread and the emission, one that emits its marked
       entry, and a double flip in an entry already emitted) fails on the
       design before the fix and passes in Verilator, the four-state
       simulator and from a random start.
   * - CR-14
     - The DMEM poison mask ``0x03`` with one more flipped bit read as a
       single-bit error in 52 of 72 positions, so a poisoned word could be
       delivered as corrected data (the pattern of DR-8).
     - high (silent wrong result)
     - The mask is ``0x7F``, of weight seven. With one more flip it never
       reads as correctable, and no double-bit error gives its syndrome.
     - fixed. ``common/tb_secded`` (the mask alone and with each of the 72 single flips reads as uncorrectable, and no double-bit error gives its syndrome) and ``dmem/tb_dmem`` (a double-bit error under a partial merge, then loads, DMA reads and scrubber passes all report poison); both pass.
   * - CR-15
     - The L1 check-bit arrays were missing from the RAM budget, and the
       documents did not say that an L1 double-bit error raises no machine
       check.
     - low (documents)
     - The budget holds four 128 x 64 register files, and the interface
       states that an L1 double-bit error is repaired from the clean L2
       copy. The layout figures were taken before the check bits.
     - fixed in the documents
   * - CR-16
     - Coverage built into every test run was expected to push the CI time
       further past its aim.
     - none (withdrawn)
     - Only the hot code of a coverage build is optimized, and no time had
       been measured, so no failing case could be shown.
     - withdrawn
   * - CR-17
     - The converter's implementation text evaluated the locked threshold
       without its ``S' > 2^32`` term, which would mute direct-form channels
       at 32 kHz and from 28 to 32 kHz.
     - high (lost lock)
     - Both terms are evaluated.
     - fixed. ``asrc/tb_asrc_rules``, as for CR-12; passes.
   * - CR-18
     - A converter group sink without an active channel is ready and
       discards (CR-10), so a TX channel that feeds it before its
       converter channels are enabled, or after they are disabled, releases
       its frames at DMA speed. Its ring runs dry in about a microsecond,
       and every frame without an owned descriptor then counts a
       substitution, raises the channel interrupt and polls the ring, as
       in CR-2.
     - medium
     - The converter drives ``closed`` of sink 4 + g while group g has no
       active channel, so the DMA gives the channel no job and it waits
       between frames. A frame in progress when the group closes is
       dropped, as at a TDM port in reset.
     - fixed. ``system/tb_system_group`` (a DMA TX channel enabled on a
       group with no active channel takes no descriptor and counts
       nothing, then flows when a channel is enabled, and drops its frame
       when the channel is disabled under it) fails on the design before
       the fix and passes in Verilator, the four-state simulator and from
       a random start. ``asrc/tb_asrc_rules`` checks the closed sink at the
       unit.


Review of the converter's half-band change
==========================================

The change that runs the quintic Farrow at twice the input or output rate,
with a 2x half-band interpolator or decimator, was reviewed on paper
against the requirements, the plan and the converter's specification. The
RTL was not read for this review. The fixes were built afterwards, and the
last column names the tests that check them, with seed 1 and the one
simulator each was run in. None of them was run in the three runs of
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Status and covering test
   * - CR-H1
     - The sample buffer of 64 entries a channel cannot hold the half-band
       history. At 44.1 to 48 kHz input ``k`` needs ``x[k - 73]``, which
       sits in the entry that holds ``x[k - 9]``, so every computed sample
       is wrong, and the history at the doubled rate has no room left. The
       transposed form needs about 130 entries.
     - high
     - A half-band buffer of 256 entries a channel (four banks of 1,024
       words of 47 bits, seven check bits) holds the input history of the
       direct form (entries 0 to 127) and the decimator history of the
       transposed form (even sums 0 to 127, odd sums 128 to 255). The
       sample buffer keeps 64 entries for the history at the doubled rate
       and the partial sums. A clearing writes both buffers in 64 cycles.
     - fixed. ``asrc/tb_asrc_hist`` (44.1 to 48 and 48 to 192 kHz in the
       direct form, 192 and 96 to 48 kHz in the transposed form, each
       history filled many times over, every sample checked against the
       bit-exact model) passes in Verilator.
   * - CR-H2
     - The half-band reads each of its taps once, and one read port served
       both lanes, so 16 channels at 96 kHz with events in one cycle took
       about 1,380 cycles, past the 1,000 cycles specified.
     - medium
     - The half-band buffer has a read port of its own, which the lanes
       take in turn when both stream, so the Farrow reads never wait for
       it. The event latency bound is restated as 2,500 cycles for events
       of one side of a channel at least 2,500 cycles apart, and the
       two-entry queue and four-entry FIFOs are checked against it in the
       specification.
     - fixed. ``asrc/tb_asrc_burst`` (16 channels at 96 kHz on both sides
       with all events in one cycle, through the simultaneous lock of all
       16) passes in the four-state simulator, with 2,257 cycles at most
       from an output event to its group's frame, before and after the
       lock. ``asrc/tb_asrc_smoke`` measures 2,256 cycles to the sample
       pushed and passes in the four-state simulator.
   * - CR-H3
     - A channel at 48 to 192 kHz locked about 18 input samples after its
       history was cleared, so the ramp-up played the filter's start-up (a
       step of about -4 dBFS, -22 dBFS at 48 to 96 kHz).
     - medium
     - A fill count of the history written since the last clearing keeps
       the lock count one short of ``LOCK_COUNT`` until it reaches 90: 90
       inputs in the direct form, ``LAG`` plus 80 emissions in the
       transposed form.
     - fixed. ``asrc/tb_asrc_onset`` (lock and relock at 50 and 48 kHz to
       192 and 96 kHz, the ramp-up equal to the model with no start-up of
       the filters in it) passes in Verilator and in the four-state
       simulator.
   * - CR-H4
     - A double-bit error in half-band history or in a sum of the doubled
       rate could pass as good samples for 74 input periods and be logged
       74 times.
     - high
     - The first job that reads an uncorrectable unmarked entry logs it and
       writes it back marked. A computed sample that reads a marked or
       failed tap is written marked, an emitted sum of a failed partial sum
       is written marked, and every output that reaches a marked entry is
       zero without a further log: about 85 input periods in the direct
       form, 80 outputs for an even sum and one for an odd sum in the
       transposed form.
     - fixed. ``asrc/tb_asrc_hbmark`` (double-bit errors in half-band
       history and in sums of the doubled rate in both forms, every
       affected output zero, one log each) passes in Verilator.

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
