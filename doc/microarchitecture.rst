.. ===========================================================================
.. microarchitecture.rst : Redondo-DSP block structure and budgets
.. ===========================================================================

===============================
Redondo-DSP Microarchitecture
===============================

.. sectnum::
   :depth: 2

Block diagram
=============

The top module ``rdn_dsp_top`` holds the units shown below. Every unit runs
on ``clk`` at 360 MHz except the serial sides of the TDM ports and the
``mclk`` dividers. Every unit with registers also sits on the register bus
of ``rdn_ctrl``, which the diagram leaves out.

::

            APB4 slave                                 AXI4 master, 128-bit
                |                                               ^
      +---------v-----------+                    +--------------+-------------+
      | rdn_ctrl            |                    | rdn_axi_master             |
      | APB4, register bus, |                    | IDs 0-3 L2, 4-7 DMA,       |
      | IRQ, watchdog, logs |                    | eight outstanding          |
      +---+-------------^---+                    +-----^-----------------^----+
          | run, irq    | register space               |                 |
      +---v-------------+------------------+     +-----+-------+         |
      | rdn_core                           |     | rdn_l2      |         |
      |   rdn_fetch, rdn_l1i (16 KiB) <--------->| 128 KiB     |         |
      |   rdn_decode, rdn_issue            |     | 4 MSHRs     |         |
      |   rdn_regfile, 2 x rdn_mac_alu     |     +-------------+         |
      |   rdn_divsqrt, rdn_lsu             |                             |
      +-----------------+------------------+                             |
                        | 2 loads, store drain                           |
      +-----------------v------------------+     +-----------------------+----+
      | rdn_dmem                           |     | rdn_dma                    |
      | 256 KiB, 8 SECDED banks, scrubber  |<----| 16 channels, 4 entries     |
      +------------------------------------+     +-------------^--------------+
                                                               | endpoints 0-3
                                                 +-------------v--------------+
                                                 | 4 x rdn_tdm_port           |
                                                 +-------------^--------------+
                                                               |
                                                    BCLK, FSYNC, SDIN, SDOUT

The sample-rate converter (``rdn_asrc``) sits on register window 9 and
serves DMA endpoints 4 to 7 as four groups of four channels. Its events
come from the frame events of the ports and from four rate generators.

Core pipeline
=============

The core is an in-order VLIW machine with nine stages. A bundle of one to
four syllables is steered by class: MAC/ALU syllables to slots 0 and 1,
load/store syllables to slots 2 and 3, and control and divide syllables to
slot 3. WB is the only commit point and lies after the last error check, so
every exception is precise. The stages are listed below.

=====  ===============================================================
Stage  Work
=====  ===============================================================
F1     fetch address, BTB lookup, loop end prediction, L1 tag compare,
       data and check bit RAM read
F2     way select, syllable check, tag check, fetch buffer write
F3     bundle alignment across packets and lines, loop end rule
D      decode, slot steering, bundle and syllable checks
IS     register read, bypass, interlock, branch target add
EX1    ALU, address generation, branch and LOOP resolution, partial
       products, divide start
EX2    multiply sum, data memory bank access (bank stage B0)
EX3    accumulate, load correction (bank stage B1) and alignment
WB     exceptions and interrupts, commit, store buffer write,
       register-space access
=====  ===============================================================

Results reach a dependent bundle after 1 cycle for the ALU and address
registers, 2 for a multiply, 3 for a load and 1 for a MAC into the
accumulator of the MAC before it. A divide takes 20 cycles and runs beside
younger bundles.

Units
=====

Fetch and L1 instruction cache
------------------------------

``rdn_fetch`` reads 256-bit packets from the L1 into an eight-packet fetch
buffer and aligns one bundle a cycle. A 32-entry fully associative BTB
predicts taken transfers, and the two zero-overhead loops run speculatively
in the aligner. A loop body of up to seven packets is pinned in the buffer
and replayed with F1 idle, so its back edge costs nothing at any alignment.

``rdn_l1i`` holds 128 sets of two 64-byte ways in two 256 x 256 RAM macros,
with seven check bits per syllable, used for detection only, in four
128 x 64 register files, and 19-bit tags with SECDED in flops. One way per
set can be locked. A syllable that fails its check invalidates the line,
refetches it from L2 into the same way and replays the fetch, and a locked
way keeps its tag and lock while it waits. Details are in the Redondo-DSP
Fetch Unit and L1 Instruction Cache.

L2 instruction cache
--------------------

``rdn_l2`` holds 512 sets of four 64-byte ways. The data sits in eight banks
of 2048 x 72 bits, one 64-bit word of each line per bank, and every word and
tag carries SECDED. Requests pass a five-stage pipeline at one a cycle, and
a hit returns its first 256-bit beat five cycles after it is accepted. Four
MSHRs, one per AXI read ID, take misses from L1, the refetch of poisoned
lines, the lock walker and the next-line prefetcher, and a request to a line
already in flight joins its MSHR. Up to three ways per set can be locked or
pinned. L2 is inclusive of L1, so an L1 syllable repair never reaches AXI.
Details are in the L2 Instruction Cache.

AXI master
----------

``rdn_axi_master`` joins L2 line reads and DMA reads and writes onto one
128-bit AXI4 master. Every channel passes a two-entry register slice, and at
most eight transactions are outstanding. L2 uses read IDs 0 to 3 and the DMA
IDs 4 to 7. Details are in the AXI Master.

Decode, issue and commit
------------------------

``rdn_decode`` checks every bundle and syllable rule in D. ``rdn_issue``
keeps a scoreboard that releases a source once its producer reaches its
bypass point, and holds a bundle in IS only for a source that is not ready,
an accumulator read behind a pending MAC, or a pending divide. ``rdn_branch``
resolves transfers in EX1, and ``rdn_commit`` takes exceptions and
interrupts at WB. ``rdn_regfile`` holds 32 GPRs, eight 72-bit accumulators
and 32 address registers in flops, with six GPR write ports. Details are in
the Redondo-DSP Execution Core.

MAC/ALU slots and load-store unit
---------------------------------

Each ``rdn_mac_alu`` forms four 17 x 17 partial products in EX1, sums them
in EX2 and accumulates into 72 bits in EX3. One array serves signed and
unsigned 32 x 32 products and the dual 16 x 16 MAC. ``rdn_lsu`` has two
address generators with circular and bit-reversed modes, two slot pipelines
and an eight-entry store buffer that drains in order and coalesces only into
its youngest entry. Details are in the Redondo-DSP Execution Units.

Divide and square root
----------------------

``rdn_divsqrt`` runs a radix-2 digit recurrence with a carry-save residual
and on-the-fly conversion, two digits a cycle. Every operation takes exactly
20 cycles, and a new one can start in the cycle of the previous result.
Details are in the Redondo-DSP Divide and Square Root.

Data memory
-----------

``rdn_dmem`` holds eight banks of 4096 x 72 bits, each built from four
2048 x 39 macros and interleaved on 64-bit words. Each bank serves one
access a cycle from the two load ports, the store-buffer drain, the DMA
port and the scrubber. A requester that has waited seven cycles is raised,
so the DMA port is served within eight cycles under any load. Partial writes
are atomic read-modify-writes, and a merge into an uncorrectable word is
written back poisoned. Details are in the Data Memory.

TDM serial ports
----------------

Each ``rdn_tdm_port`` has a serial engine on its bit clock, a core side on
``clk`` and two frame-atomic FIFOs of four frames of 16 words between them.
Only a Gray-coded frame counter crosses the clock boundary. A port is master
or slave, I2S or TDM with 1 to 16 slots of 16, 24 or 32 bits, with a slot
map per direction. In slave mode a missing, early or late FSYNC drops the
frame and the port resynchronizes. Details are in the TDM Serial Ports.

Audio DMA
---------

``rdn_dma`` serves sixteen channels round robin, one frame job a cycle. The
mover holds four frame entries of sixteen words, each with its own AXI ID,
so four AXI transactions can be in flight. Descriptors sit in the data
memory, and the next one is prefetched so that no frame waits for a
descriptor read. Details are in the Audio DMA.

Control
-------

``rdn_ctrl`` is the APB4 slave. It arbitrates APB and core register-space
accesses round robin onto the register bus and times out a unit after 64
cycles. It holds the interrupt controller (32 sources, four priority
levels), the watchdog and sixteen error logs. Details are in the Control
Unit. The common cells (RAM wrappers, SECDED code, synchronizers and clock
mux) are described in the Common Cells.

Budgets
=======

The budgets of the design and what it delivers are listed below. Timing
figures come from synthesis of the whole design at the ASAP7 slow corner,
as given in Redondo-DSP Synthesis. The whole design has not been placed and routed.

.. list-table::
   :header-rows: 1
   :widths: 18 24 34 24

   * - Item
     - Budget
     - Delivered
     - Measured by
   * - Core clock
     - 360 MHz (2.78 ns), slow corner
     - met. The path report meets every endpoint with a worst slack of
       +183 ps (the LSU store buffer), and the layout estimate meets the
       clock with 259 ps to spare. Runs have moved single paths by 50 to
       250 ps, so the margin is not firm. Timing after routing is measured
       by the layout flow.
     - ``make synth``
   * - FIR kernel
     - 64 taps from locked L1 lines, at least 95 % of peak MAC issue
     - 98.1 % (4,096 MAC syllables in 2,087 cycles), also without locking
     - ``make sim-top CASE=fir64_locked`` and ``CASE=fir64``, Verilator,
       seed 1
   * - L1 parity repair
     - at most 40 cycles
     - 13 to 19 cycles from detection to the bundle leaving fetch
     - ``tb_fetch``, repair phase, 40 seeds
   * - Divide and square root
     - at most 20 cycles
     - exactly 20 cycles, with a cycle of its own for the normalizing shift
     - ``tb_divsqrt`` and ``rdn_divsqrt_sva``
   * - Converter THD+N and relock
     - below -115 dB, relock within 4,096 output samples
     - -126.5 dB (1 kHz, 44.1 to 48 kHz) from the bit-exact model, the
       RTL run not completed; relock in 220 output samples after a 44.1 to
       48 kHz source change, from the RTL
     - bit-exact model; ``make asrc-measure`` (relock)
   * - Converter MAC load
     - at most 50 % of two lanes at 16 channels x 96 kHz
     - 33.7 % (``LANE_BUSY0`` and ``LANE_BUSY1`` against ``CYCLES``)
     - ``make test`` (``asrc/tb_asrc_full``)
   * - TDM
     - 24.576 MHz BCLK, 16 x 32-bit slots at 48 kHz
     - every slot count and width at bit clock periods of 40 to 100 ns
       with 5 % jitter in simulation. Timing of the serial clock domain was
       not measured.
     - ``tb_tdm_port``
   * - AXI
     - eight outstanding transactions
     - at most eight, held under random traffic. Reaching eight was not
       measured.
     - ``tb_l2`` with ``rdn_axi_sva``
   * - RAM macros
     - L1 data 2 x 256x256, L1 check bits 4 register files of 128x64,
       L2 data 16 x 2048x39, DMEM 32 x 2048x39
     - as budgeted, chosen by the RAM wrapper rule
     - ``tb_ram`` (tilings)
