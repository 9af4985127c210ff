.. ===========================================================================
.. interface.rst : what software and the SoC see of Redondo-DSP
.. ===========================================================================

======================================
Redondo-DSP Interface Specification
======================================

.. sectnum::
   :depth: 2

Redondo-DSP is a four-slot VLIW audio DSP subsystem. The core fetches code
from system memory through a 128 KiB L2 and a 16 KiB L1 instruction cache
over one 128-bit AXI4 master, and works on 256 KiB of SECDED data memory.
Four TDM ports and a 16-channel audio DMA move samples between codecs, the
data memory and system memory. Software reaches every register over a
32-bit APB4 slave, and the core reaches the same registers through its
register space. The instruction set is given in the Redondo-DSP Instruction
Set. The C header ``sw/include/rdn_dsp_regs.h`` is written by hand from the
tables of this document.

.. include:: top_ports.rst

Clocks and resets
=================

Clock domains
-------------

The block has the clock domains below. APB4 is synchronous to ``clk``.

============  ===========  ==========================================================
Domain        Rate         Reset
============  ===========  ==========================================================
clk           360 MHz      ``rst_n``, double-flopped into the domain
mclk          49.152 MHz   ``mclk_rst_n``, double-flopped into the domain
port p BCLK   24.576 MHz   port reset, requested from the core side and synchronized
                           into the port
============  ===========  ==========================================================

``rst_n`` and ``mclk_rst_n`` may be asserted and released asynchronously.
The logic enters reset two clock edges after the pin falls and leaves it two
edges after the pin rises. Every flop takes its reset synchronously, except
the branch enables of the TDM clock muxes and the serial reset synchronizers
of the TDM ports, which ``rst_n`` also clears without a bit clock. Each
clock must therefore run while its reset is held, and each reset must be
held for at least four cycles of its clock. ``mclk`` must run and
``mclk_rst_n`` must be released no later than 800 ``clk`` cycles after
``rst_n`` is released. The TDM ports read the acknowledge of their serial
side only from 1,023 ``clk`` cycles after ``rst_n`` on.

While the logic behind an interface is in reset, that interface accepts no
transfer. During ``rst_n`` the APB slave holds PREADY low, and the AXI
master holds every valid and ready low during reset and in the first cycle
after it. A stream sink in reset reports not ready and raises ``closed``,
and the DMA then withdraws its offer to it. A converter group sink does
the same while its group has no active channel. A stream source in reset
withdraws its offer at once. Both are allowed also in the middle of a
frame, as the exceptions to the handshake rule of the stream endpoints
(Audio DMA, section Stream endpoints). A register window
whose logic is held in a soft reset answers the registers behind that reset
with PSLVERR, as listed in section `Error answers`_.

The pin enables of every TDM port are low from the third ``clk`` edge after
``rst_n`` falls, without ``mclk`` or a bit clock. After the release,
``tdm_bclk_oe`` and ``tdm_fsync_oe`` follow ``CFG.MASTER``, which stays 0
until software sets it, and ``tdm_sdout_oe`` stays low until the port
leaves port reset. A master port drives BCLK through a port reset, with
FSYNC at its inactive level while the serial side is held, so no frame
starts (TDM Serial Ports, section Port reset).

Effect of each reset
--------------------

The effect of each reset, applied alone, is listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - ``rst_n``
     - Every unit on ``clk`` returns to its reset state and every register
       to its reset value. The core is stopped. The caches lose every line,
       lock and pin, and their arrays are not cleared. The queues of the
       data memory and the store buffer are emptied, so stores that the data
       memory has not accepted are lost, and a write that it has accepted
       completes. The data memory is then cleared to zero by the
       initialization walk that starts at the release (section
       `Initialization`_). Every TDM port enters port reset, with both
       branches of its clock muxes closed and its serial side held in reset
       without a bit clock, and every DMA channel is disabled. AXI
       transactions that were outstanding are
       forgotten, so the interconnect and its slaves must be reset together
       with ``rst_n``, and ``rst_n`` must not be released before the
       interconnect has dropped every response of the old transactions.
   * - ``mclk_rst_n``
     - The ``mclk`` divider of every port stops low, so the master branch of
       every port's clock mux passes no clock. A running ``tdm_bclk_i``
       closes the slave branches of both clock muxes of its port within
       three of its periods, and the edge mux closes without a clock once
       ``mclk_rst_n`` has been held for 255 ``clk`` cycles. The serial
       side of every port, master or slave, therefore gets no bit clock. The
       serial state, the core side and every register are kept. When the
       clock returns, a master port goes on with its frame, and a slave port
       that has missed bits finds its FSYNC at an unexpected bit and
       resynchronizes. A hold of ``TIMEOUT`` core
       cycles or more reports ``SYNC_LOST`` and then ``CLK_LOST``. A port
       reset can't complete while ``mclk_rst_n`` is held, because it runs on
       the divider clock.
   * - core soft reset
     - The pipeline, the register files, the system registers and the
       divider return to reset, and the core stops. A bundle that is at WB
       when the soft reset is applied does not commit, and none of its
       stores is written. The stores of every bundle committed before it
       stay in the store buffer, which drains them into the data memory
       while the soft reset is held and after it, so the DMA, the host and
       the restarted program see them. A
       register-space request that the core has raised is held until the
       register bus answers it, and the answer is dropped. The unit
       addressed therefore sees an ordinary access, and a register write
       takes effect. A register-space access whose request has not been
       raised is not made. The L1 and L2 contents, the BTB, fills in flight,
       the data memory and every other unit are kept. The second watchdog
       timeout applies the same reset for 8 cycles.
   * - port reset
     - The core side of the port, both of its FIFOs and its data-path
       registers (``STATUS``, the counters, ``PERIOD`` and ``RX_FRAMES``) are
       held in reset at once and return to zero. ``PERIOD`` reads 0 until the
       second frame event after the port leaves reset. The clock mux is forced
       onto the ``mclk`` divider, so the reset completes with BCLK stopped.
       The configuration registers are kept. The RX endpoint is not valid,
       the TX endpoint not ready and SDOUT not driven until
       ``CTRL.IN_RESET`` clears, and the first two frames after the port
       leaves reset are never delivered. An RX frame that the DMA is taking
       at the request is cut, and a TX frame that the DMA is sending is
       dropped by the DMA when the sink closes (section `Audio DMA
       window`_). Other ports and DMA channels are not touched.
   * - DMA channel reset
     - ``ENABLE`` is cleared and the channel is aborted. Every bus transfer
       the channel has started is finished. An AXI write burst whose address
       was issued sends its remaining beats with zero strobes, except up to
       two beats already passed to the AXI master and one already offered to
       it, which keep their strobes. A read burst is received and discarded,
       and a frame already started on a sink is completed with zeros. At
       most one data-memory write of the channel lands after the reset
       request. A descriptor write-back that has not
       started is cancelled, and one in progress stops after its status
       word, so ``OWN`` stays set. ``CH_CTRL.RESET`` reads 1 until nothing of
       the channel is in flight, and the channel state, counters and status
       are then cleared. Other channels are not touched.
   * - converter channel reset
     - The channel stops processing events, its queued events are dropped,
       and both of its sample FIFOs are emptied. Its input positions of the
       group endpoint discard their samples and its output positions not
       yet on offer carry zero. A group left without an active channel
       closes its input sink, and the DMA drops a TX frame in progress to
       it. A position already on offer keeps its
       payload until the DMA takes it, and that take pops nothing. When
       ``CH_CTRL.RESET`` is cleared,
       the channel clears its 64 sample buffer entries and 256 half-band
       buffer entries (at least 64 cycles) and its counts, and enters WAIT
       if it is enabled. ``CH_CTRL.RESET``
       reads 1 until the clearing ends. The FIFOs are empty in the cycle in
       which that write is acknowledged, and the channel takes the input
       samples that its group endpoint accepts from that cycle on, also
       while it clears. The
       configuration (``IN_SRC``, ``OUT_SRC``, ``ENABLE``) is kept. Other
       channels are not touched.

Accesses after a reset
----------------------

An APB transfer that is in its access phase when ``rst_n`` is asserted
keeps waiting and is served after the reset ends. An APB transfer or core
register-space request in the first cycle after any reset is served
normally, except in the cases listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - After
     - Rule
   * - ``rst_n``
     - Every TDM port is in port reset with ``CTRL.SERIAL_RESET`` clear, and
       the data memory runs its initialization walk. The windows accept
       accesses as listed in the table below.
   * - port reset request
     - The configuration registers accept writes only once
       ``CTRL.SERIAL_RESET`` reads 1.
   * - DMA channel reset
     - ``CH_DESC``, ``CH_STATUS``, ``CH_SUBST`` and ``CH_FRAMES`` answer with
       PSLVERR while ``CH_CTRL.RESET`` reads 1, and are served from the
       first access after it reads 0.
   * - core soft reset
     - RUN can't be set while ``CORE_CTRL.SOFT_RESET`` is set. A single
       write that clears SOFT_RESET and sets RUN starts the core at
       ``BOOT_ADDR``. The first register-space access of the restarted
       program waits until a request held through the soft reset has been
       answered.

The windows accept APB accesses after the release of ``rst_n`` as listed
below. A core register-space request to windows 0 to 9 follows the same
rules.

=======================================  =================================  ===================================
Window and registers                     Accepts an access from             Answer before that
=======================================  =================================  ===================================
windows 0 to 3, 8 and 9                  the first cycle after the release  none
TDM port, ``CTRL``, configuration reads  the first cycle after the release  none
TDM port, configuration writes           ``CTRL.SERIAL_RESET`` reading 1    PSLVERR, write ignored
TDM port, data-path registers            ``CTRL.IN_RESET`` reading 0        PSLVERR
data memory window                       ``INIT_CTRL.DONE`` reading 1       PSLVERR, PRDATA zero, write ignored
=======================================  =================================  ===================================

Configuration writes are refused for at least 1,023 cycles after the
release, and the walk ends 4,096 cycles after it. Every access to the data
memory window during the walk is refused, whichever software task makes
it, and a refused write is not made later. Software that was writing the
data memory when ``rst_n`` was asserted must therefore stop, wait for DONE
and write it again.

Address maps
============

The APB address space holds a 4 KiB register window per unit in the low
64 KiB and a 256 KiB window onto the data memory. The core's register space
at ``0x4000_0000`` maps onto the low 64 KiB with the same offsets. The
windows are listed below.

======  ==================  =========================  =====================================
Window  APB offset          Core address               Contents
======  ==================  =========================  =====================================
0       0x0_0000            0x4000_0000                control: ID, core, interrupts,
                                                       watchdog
1       0x0_1000            0x4000_1000                error unit
2       0x0_2000            0x4000_2000                instruction cache control
3       0x0_3000            0x4000_3000                data memory control and scrubber
4 to 7  0x0_4000-0x0_7FFF   0x4000_4000-0x4000_7FFF    TDM ports 0 to 3, 4 KiB each
8       0x0_8000            0x4000_8000                audio DMA
9       0x0_9000            0x4000_9000                sample-rate converter
none    0x4_0000-0x7_FFFF   not mapped                 data memory, little-endian
======  ==================  =========================  =====================================

An access to a window that is absent, to an APB offset from ``0x1_0000`` to
``0x3_FFFF`` or from ``0x8_0000`` up, or to an offset that no register
holds, ends with PSLVERR (APB) or the MMIO exception (core). The core's data
space holds the data memory at ``0x0000_0000`` to ``0x0003_FFFF``, so data
memory address ``a`` is APB offset ``0x4_0000 + a``.

Data memory
===========

Organization and access
-----------------------

The data memory holds 32,768 words of 64 bits, each with eight check bits of
a (72,64) Hsiao code, interleaved over eight banks on bits 5:3 of the byte
address. The core writes 8 to 64 bits at a time, and the DMA and the APB
window write 32 bits at a time. A write narrower than a word is an atomic
read-modify-write of the word that keeps its other bytes.

A 32-bit APB access at ``0x4_0000 + a`` reaches bytes ``a`` to ``a + 3``,
the half of the word chosen by address bit 2. A write uses PSTRB as its byte
mask. The window answers within 32 cycles, because the data memory serves
it within 16 cycles even behind a waiting DMA request.

Initialization
--------------

The arrays hold random data and check bits after power-up, and a read of
such a word could report an uncorrectable error. The data memory therefore
runs an initialization walk each time ``rst_n`` is released. The walk
writes zero with correct check bits to every word, in all eight banks at
once, and takes exactly 4,096 cycles from the first cycle after the
release. Until it is done the data memory accepts no access. Core loads
and the store-buffer drain are not granted, the DMA port is not ready, and
the APB data window answers every access with PSLVERR. ``INIT_CTRL`` reads
BUSY from the first cycle after the release and DONE once the walk is done.
A reset during the walk starts it again from the first word, so every
release of ``rst_n`` leaves the whole data memory zero. Software waits for
DONE before it uses the data memory over APB or starts a DMA channel. A
program on the core may start at once, because its accesses wait.

Software may run the walk again by writing START in ``INIT_CTRL``. Such a
walk takes 4,096 cycles when the memory is otherwise idle (45,056 cycles at
most under any traffic). Requests to rows that it has not reached yet wait,
so reads see zero and partial writes merge into zero, and the APB data
window answers every access with PSLVERR while BUSY is set.

Read errors
-----------

The outcome of a read depends on the word and the reader, as listed below.
A poisoned word decodes with syndrome ``0x7F`` and is handled as
uncorrectable.

===============  ==============  ================================  ==============================
Reader           Single-bit      Uncorrectable or poisoned         Logged on
===============  ==============  ================================  ==============================
core load        corrected data  data machine check (cause 7)      ``RDN_ERR_DMEM_LOAD``
core partial     merged and      data machine check at WB, word    ``RDN_ERR_DMEM_LOAD``
store            corrected       left as it is
DMA              corrected data  frame muted, ``DATA_ERR``         ``RDN_ERR_DMEM_DMA``
APB window       corrected data  PSLVERR, PRDATA zero, a write     ``RDN_ERR_DMEM_DMA``
                                 leaves the word poisoned
scrubber         corrected and   logged, word left as it is        ``RDN_ERR_DMEM_SCRUB``
                 written back
===============  ==============  ================================  ==============================

A single-bit error found by any reader is queued for an atomic
read-correct-write by the scrubber, which writes only when a second read
still finds a single-bit error.

Register-space accesses of the core
===================================

The core reaches the register windows through its register space,
``0x4000_0000`` to ``0x4000_FFFF``, where address ``0x4000_0000 + x`` is APB
offset ``x``. The APB data memory window is not reachable this way. The
register-space loads and stores of the core follow the rules below.

* Only 32-bit, naturally aligned loads and stores (``LDW`` and ``STW``) are
  allowed. Another size raises the access fault (cause 6), a misaligned
  address raises the misaligned exception (cause 5), and a second
  register-space access in one bundle raises the access fault in slot 3.
* The access is made when its bundle is at WB with every older bundle
  committed and the store buffer empty, so every older data memory store is
  visible to the DMA and the host before a register write (a doorbell)
  lands. A data memory store in the same bundle reaches memory after the
  access.
* A store writes all four bytes. A load drives no strobes.
* The request is held until the register bus answers, and the bundle then
  commits. An error answer raises the MMIO exception (cause 8) with
  ``BADADDR`` set to the address. An interrupt is never taken by a bundle
  whose access has started.
* The result of a register-space load reaches a dependent bundle at commit.

Requests that meet
==================

The outcome of requests that meet on one address or resource is given
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Core store and DMA write to one data memory word
     - Both take effect in the order the bank accepts them. Byte-disjoint
       writes both survive, because partial writes are atomic
       read-modify-writes with the bank held. For overlapping bytes the
       later write wins, and the order between the store-buffer drain and
       the DMA is free.
   * - Load and DMA write to one word
     - The load returns the word either before or after the write, never a
       mix of the two. Which one is free.
   * - Scrubber correction and any write to one word
     - The correction is an atomic read-correct-write that writes only when
       its own read still finds a single-bit error, so a write that lands
       first is never overwritten with old data.
   * - APB and core register-space access
     - They are served one after the other, round robin when both wait, and
       APB goes first after reset. Each sees the effect of the one served
       before it, so of two writes to one register the second stays.
   * - Preload-and-lock and a demand miss to one line
     - The second request joins the first one's miss, so the line is read
       from AXI once. It is locked whichever request allocated it.
   * - Invalidate and a fill of one line
     - The fill completes and its data reaches the requesters, but the line
       is not installed. A later request for the line waits until that fill
       is gone and then misses. L1 installs the refetch of a locked way that
       meets a non-forced invalidate.
   * - L1 syllable repair and a fill request to the same way
     - A request issued to the way in the cycle the check error is found
       keeps the way; no repair is made, and the fetch of the damaged line
       is replayed as an ordinary miss.
   * - L1 invalidate, lock or fill completion and a fetch of the same L1
       set
     - A fetch lookup sees every change of the L1 tags, valid and lock bits
       made up to and including its first fetch stage (F1), and none made
       in its second (Redondo-DSP Fetch Unit and L1 Instruction Cache,
       section Order of state writes and lookups).
   * - Non-forced invalidate and a locked or pinned line
     - The line is skipped, also while it is being refetched. A forced
       invalidate unlocks it and cancels its refetch.
   * - Cache command and a command in progress
     - A write to ``CMD`` while ``STATUS.BUSY`` is set is answered with
       PSLVERR and ignored.
   * - A fourth lock or pin in one L2 set
     - Refused. ``STATUS.REFUSED`` is set and the refusal is logged on
       ``RDN_ERR_LOCK`` as correctable with syndrome ``0x02``.
   * - Error event and the clear of its log or fault bit
     - An event in the cycle of the write-one-to-clear starts a new log, and
       a fault bit set in that cycle stays set, so no event is lost.
   * - Interrupt event and the clear of its pending bit
     - The source stays pending.
   * - Watchdog kick and timeout in one cycle (kick with reply cycle
       WDT_LOAD + 1)
     - The kick wins (Control Unit, section Watchdog).
   * - Clear of ``WDT_STATUS.FIRST`` and watchdog timeout in one cycle
       (clear with reply cycle WDT_LOAD + 1)
     - The timeout sees FIRST set and is the second timeout.
   * - TDM event and the clear of its ``STATUS`` bit
     - The bit stays set.
   * - Two RX slots mapped to one position of a port frame
     - The later slot wins.
   * - Two DMA channels on one endpoint
     - Refused. A ``CH_CTRL`` write that would enable an RX or TX channel on
       an endpoint that another enabled channel of the same kind serves is
       answered with PSLVERR, changes nothing and is logged on error source
       12 as correctable with syndrome ``0x03`` (section `Audio DMA
       window`_).
   * - Redirect and an instruction fill in flight that ends poisoned or
       with a bus error
     - The fill belongs to the flushed path. It is not installed, its
       status is dropped, and no bundle raises the instruction machine
       check or bus error for it. The next fetch of the line requests it
       again. L2 logs a poisoned line on ``L2_DATA`` when it reads it, whether
       a bundle uses it or not, and refetches it at once, or at its next
       access while another refetch is in progress.
   * - Fetch on a path that is flushed later and a bus error answer to its
       fill
     - A bus error on an instruction demand fill is logged on ``L2_BUS``
       only when a bundle takes it and raises the instruction bus error
       exception (cause 3), once for that read. A fill answered before the
       redirect, whose faulted packet no bundle commits, is dropped like a
       failed prefetch. It logs no event, and a later demand reads the line
       again and logs its own error if a bundle takes it. A fill that an
       L2 lock, pin or L1 lock preload also waits for is logged when it
       completes, and the bundle that takes it adds no second event.
   * - Next-line prefetch and a bus error answer to its fill
     - The line is dropped, the error is not logged, and no bundle sees it.
       An L1 or lock request that joined the prefetch's fill is answered
       from a second read of the line, made at once as an ordinary fill. A
       later demand for the line misses and reads it again.
   * - DMA AXI error and data error in one cycle
     - Both are logged on error source 12, the AXI error first and the data
       error in the next cycle that logs no AXI error (section `Audio DMA
       window`_).
   * - Two refused ``CH_CTRL`` writes before the first is logged
     - One event is logged, with the channel number of the later write.
   * - DMA channel reset and a data memory write of that channel
     - At most the one write already offered to the data memory lands after
       the reset request.
   * - Core soft reset and a core register-space access
     - A request that the core has raised completes on the register bus and
       its answer is dropped. An access whose request has not been raised is
       not made.

Registers
=========

General rules
-------------

Every register is 32 bits wide and is reached with 32-bit accesses.
Reserved bits read 0 and ignore writes. Reads ignore PSTRB. Read-write
fields honour the byte strobes in every window. For the other access types
the CTRL and ERR windows also honour the strobes, and a write there with no
strobe set changes nothing. Software writes registers with all four strobes
set. The access types are listed below.

======  ============================================================
Access  Meaning
======  ============================================================
RW      read and write
RO      read only, a write is ignored unless an error is listed
WO      write only, reads return 0
W1C     a written one clears the bit
W1S     a written one sets the bit
WC      any write clears the register
======  ============================================================

Error answers
-------------

The register bus answers with PSLVERR, or the MMIO exception for the core,
in the cases listed below. A unit that does not acknowledge within 64
cycles is also answered with an error.

==============================  ==================================================
Window                          Error answer
==============================  ==================================================
any                             an offset that no register holds
cache control                   a write to ``STATUS``, a write to ``CMD`` while
                                ``STATUS.BUSY`` is set
data memory (APB window only)   an access to a word with an uncorrectable error,
                                and every access while ``INIT_CTRL.BUSY`` is set
TDM port                        a data-path register (``STATUS``, the counters,
                                ``PERIOD``, ``RX_FRAMES``) while
                                ``CTRL.IN_RESET`` is set, a write to a
                                configuration register unless ``CTRL.RESET`` and
                                ``CTRL.SERIAL_RESET`` are both set
audio DMA                       ``CH_DESC``, ``CH_STATUS``, ``CH_SUBST`` or
                                ``CH_FRAMES`` of a channel whose reset is in
                                progress, a write to ``CH_RING`` while
                                ``CH_CTRL.ENABLE`` is set, a ``CH_CTRL``
                                write refused because its endpoint is
                                served
converter                       a channel register other than ``CH_CTRL`` of a
                                channel that is in reset or clearing
==============================  ==================================================

An access to the CTRL or ERR window is answered in the third cycle of the
APB access phase, or of the core's request, counted from the cycle in which
the register bus takes the access. An access that meets another in service
is taken in that access's reply cycle at the earliest. An access to any
other window is answered in the cycle after the unit acknowledges, which it
does within 32 cycles.

Control window
--------------

The CTRL window (window 0) holds identification, core control, the
interrupt controller and the watchdog. Its registers are listed below. The
timing of interrupts and of the watchdog is given in the Control Unit,
sections Interrupt controller and Watchdog.

======  ==============  ======  ===========  ==========================================
Offset  Name            Access  Reset        Fields
======  ==============  ======  ===========  ==========================================
0x000   ID              RO      0x5244_01xx  31:16 block ``0x5244``, 15:8 version
                                             ``0x01``, 1:0 instance ID
0x004   CORE_CTRL       RW      0x0          0 RUN, 1 SOFT_RESET
0x008   BOOT_ADDR       RW      0x0          31:2 boot address, 1:0 read 0
0x010   IRQ_PENDING     W1C     0x0          pending bit per source
0x014   IRQ_ENABLE      RW      0x0          enable per source
0x018   IRQ_CORE_MASK   RW      0x0          1 routes the source to the core
0x01C   IRQ_HOST_MASK   RW      0x0          1 routes the source to ``irq_host``
0x020   IRQ_PRIO_LO     RW      0x0          priority of source ``s`` (0 to 15) in
                                             bits ``2s+1:2s``, 3 highest
0x024   IRQ_PRIO_HI     RW      0x0          priority of source ``s`` (16 to 31) in
                                             bits ``2(s-16)+1:2(s-16)``
0x028   IRQ_CLAIM       RO      0x0          31 VALID, 4:0 source for the core
0x02C   IRQ_STATUS      RO      0x0          0 core interrupt, 1 ``irq_host``
0x030   HOST_DOORBELL   W1S     0x0          0 rings source 24, reads its pending bit
0x034   CORE_DOORBELL   W1S     0x0          0 rings source 25, reads its pending bit
0x040   WDT_LOAD        RW      0x00FF_FFFF  watchdog load value
0x044   WDT_CTRL        RW      0x0          0 ENABLE
0x048   WDT_KICK        WO      0x0          a write reloads the watchdog
0x04C   WDT_COUNT       RO      0x00FF_FFFF  watchdog counter
0x050   WDT_STATUS      W1C     0x0          0 FIRST, 1 SECOND timeout
======  ==============  ======  ===========  ==========================================

RUN is cleared while SOFT_RESET is set and during the watchdog's core reset.
A write that sets RUN and SOFT_RESET together leaves RUN clear, and a write
that sets RUN and clears SOFT_RESET starts the core. RUN can't be set during
the watchdog's core reset. A doorbell is
cleared through ``IRQ_PENDING``. ``IRQ_CLAIM`` gives the pending, enabled and
core-routed source of the highest priority, and of those the lowest-numbered.
Reading it changes nothing.

The interrupt sources are listed below.

========  ==================================================
Source    Event
========  ==================================================
0 to 15   DMA channel 0 to 15
16 to 19  TDM port 0 to 3
20        converter
21        watchdog timeout
22        correctable error logged
23        uncorrectable error logged
24        host doorbell
25        core doorbell
26 to 31  not used
========  ==================================================

Error window
------------

The ERR window (window 1) holds the fault outputs and one log per error
source. Source ``s`` has its log at ``0x100 + 8s``. The registers are listed
below.

===========  ==========  ======  =====  ========================================
Offset       Name        Access  Reset  Fields
===========  ==========  ======  =====  ========================================
0x000        FAULT       W1C     0x0    0 CORR, 1 UNCORR (``fault_correctable``
                                        and ``fault_uncorrectable``)
0x004        VALID       RO      0x0    15:0 VALID bit of each log
0x100 + 8s   LOG_STATUS  W1C     0x0    0 VALID (a one clears the whole log),
                                        1 UNCORR, 2 OVERFLOW, 15:8 SYND,
                                        23:16 COUNT
0x104 + 8s   LOG_ADDR    RO      0x0    address of the first error
===========  ==========  ======  =====  ========================================

The first event on an empty log records its syndrome, address and class and
sets COUNT to 1. Each later event sets OVERFLOW and increments COUNT, which
stops at 255. Every correctable event sets ``FAULT.CORR`` and raises
interrupt source 22, and every uncorrectable event sets ``FAULT.UNCORR`` and
raises source 23. The error sources are listed below.

========  ==============  ===========================  ============================
Source    Name            Syndrome                     Address
========  ==============  ===========================  ============================
0         L1I_DATA        one bit per syllable of the  packet byte address
                          packet failing its check
1         L1I_TAG         tag SECDED syndrome          line byte address, for a
                                                       double-bit error the set
                                                       index in bits 12:6
2         L2_DATA         SECDED syndrome of the       line byte address
                          lowest word in error
3         L2_TAG          tag SECDED syndrome          byte address of the request
4         L2_BUS          0, for a fill that L1 or     line byte address
                          the lock walker asked for
5         DMEM_LOAD       SECDED syndrome, ``0x7F``    byte address of the word
                          for a poisoned word
6         DMEM_DMA        as source 5                  as source 5
7         DMEM_SCRUB      as source 5                  as source 5
8 to 11   TDM0 to TDM3    section `TDM port windows`_  core cycle counter
12        DMA             ``0x01`` data error,         destination address, or the
                          ``0x02`` AXI error,          channel number
                          ``0x03`` endpoint served
                          (correctable), ``0x04``
                          frame corrected
                          (correctable)
13        ASRC            ``0x01`` sample buffer,      channel x 256 + entry,
                          ``0x02`` input FIFO,         plus the storage code x
                          ``0x03`` output FIFO         4096 when correctable
                          (uncorrectable), or the
                          SECDED syndrome
                          (correctable)
14        CORE            never raised
15        LOCK            ``0x01`` lock or pin lost    line byte address
                          (uncorrectable), ``0x02``
                          lock or pin refused
                          (correctable)
========  ==============  ===========================  ============================

The requirements ask for parity on every L1 syllable, with a refetch from
L2 on an error. Each 32-bit syllable carries seven check bits of the SECDED
code of section `Storage code`_ in place of that parity bit, and they are
used for detection only. A syllable whose check bits disagree with its data
(any nonzero syndrome) is never executed. The line is refetched from L2
exactly as for a parity error, and the event is logged as correctable on
``L1I_DATA`` with one syndrome bit per failing syllable, so flips in two
syllables of a packet set two bits. The refetch rule is kept, and two flips
in one syllable are caught as well. A double-bit error in an L1 syllable is
repaired from L2, because L2 holds a clean copy of every L1 line, so it is
logged as correctable and raises no machine check. The machine check of a
double-bit error applies to arrays that hold no clean copy. Every error of one, two or three bits in
one syllable is detected, because the code has a minimum distance of four.

Storage code
------------

The L1 data check bits, the TDM frame FIFOs and the DMA frame buffers use
one SECDED code with seven check bits over a 32-bit word. It is the Hsiao
code whose data columns are the 35 seven-bit columns of weight three in
ascending order, of which data bit ``i`` takes column ``i``. Check bit
``r`` is the even parity of the data bits whose column has bit ``r`` set.
The syndrome is the stored check bits XOR the check bits computed from the
stored data. The syndromes are decoded as listed below.

=========================  ==============  ==================================
Syndrome                   Class           Word delivered
=========================  ==============  ==================================
zero                       no error        as stored
equal to data column i     single-bit      data bit i inverted
weight one                 single-bit      as stored (a check bit flipped)
any other nonzero value    uncorrectable   none, the frame is muted
=========================  ==============  ==================================

A sample enters a frame FIFO or a frame buffer with one even parity bit, as
it travels on the endpoints. The parity is checked as the sample is
written, and the seven check bits are computed from the data. A sample
whose parity fails is stored with all seven check bits inverted (mask
``0x7F``). The mask has odd weight, as every column has, so the sample reads
back as uncorrectable, also after one more flip. A sample read out leaves
with the even parity of the word delivered.

Every stored frame is checked as a whole before its first sample leaves,
over the samples that it delivers. A frame with an uncorrectable sample is
muted as a whole. It is delivered or sent as zeros with zero parity, and
logged as uncorrectable. A frame with single-bit errors only is delivered
with every sample corrected, and logged as correctable once. A frame counts
as one event whatever number of its samples are in error. Neither the FIFO
nor the frame buffer is written back, so an error in a sample stays until
the frame is released.

Every sample is decoded again as it is read. A sample that reads as
uncorrectable after its frame was judged leaves on an endpoint with
inverted parity, so that the store it enters marks it and mutes its frame
there. The TX serial side sends such a sample and the rest of its frame as
zeros and logs ``TX_PAR``. A memory write of the DMA writes it as zero, and
the frame sets ``DATA_ERR`` and is logged once as a data error. A single
flip that arises after the judgement is corrected as the sample is read. A
frame that was judged clean and had such a read is logged once as corrected
when it is released (``RX_CORR`` or ``TX_CORR`` of the port, syndrome
``0x04`` of the DMA) and counts as one event like a frame judged corrected.

Cache control window
--------------------

The cache control window (window 2) runs range commands on the L2 and L1
instruction caches. Its registers are listed below.

======  ======  ======  =====  ============================================
Offset  Name    Access  Reset  Fields
======  ======  ======  =====  ============================================
0x000   CTRL    RW      0x1    0 PF_EN, next-line prefetch enable
0x004   CMD     RW      0x0    1:0 OP, 4 FORCE, a write starts the command
0x008   START   RW      0x0    first byte address of the range
0x00C   END     RW      0x0    last byte address of the range
0x010   STATUS  RO      0x0    0 BUSY, 1 REFUSED, 2 FAILED
======  ======  ======  =====  ============================================

START and END are byte addresses in the instruction address space. A range
covers every 64-byte line from the line that holds START to the line that
holds END, both included, so only bits 31:6 of each count. The range is
empty, and a range command does nothing, when START bits 31:6 are above END
bits 31:6. The commands are listed below.

==  ===========  ============================================================
OP  Name         Action
==  ===========  ============================================================
0   INV_ALL      invalidate every L2 line, except locked and pinned lines
                 unless FORCE is set, then every L1 line under the same rule
1   INV_RANGE    invalidate each line of the range in L2 and L1 under the
                 same rule
2   LOCK_L2      preload and lock each line of the range in L2
3   LOCK_L1      preload and pin each line of the range in L2, then preload
                 and lock it in L1
==  ===========  ============================================================

BUSY is set from the CMD write until the command has finished in both
caches. REFUSED and FAILED are cleared when a command starts. REFUSED is set
when a lock or pin is refused because the L2 set already holds three, and a
refused pin sends no lock to L1. FAILED is set when a preload fill ends in a
bus error, and that line is then not locked. L1 holds one locked line per
set, and a LOCK_L1 line whose L1 set already holds a locked line stays
pinned in L2 without an L1 lock and without an error. A forced invalidate
removes locks and pins without an error event.

Data memory control window
--------------------------

The data memory control window (window 3) holds the scrubber and the ECC
counters. Its registers are listed below.

======  ===============  ======  =====  ============================================
Offset  Name             Access  Reset  Fields
======  ===============  ======  =====  ============================================
0x000   SCRUB_CTRL       RW      0x0    0 EN
0x004   SCRUB_INTERVAL   RW      0x400  15:0 cycles between walk reads
0x008   SCRUB_POS        RW      0x0    14:0 next word address of the walk
0x00C   SCRUB_PASSES     RO      0x0    completed passes, saturating
0x010   ECC_STATUS       W1C     0x0    0 CORR, 1 UNCORR, 2 POISON, 3 FIX_DROP,
                                        4 EVENT_LOST
0x014   CORR_COUNT       WC      0x0    correctable events, saturating
0x018   UNCORR_COUNT     WC      0x0    uncorrectable events, saturating
0x01C   FIXED_COUNT      WC      0x0    words written back by read-correct-write,
                                        saturating
0x020   LAST_ADDR        RO      0x0    byte address of the latest event
0x024   LAST_INFO        RO      0x0    7:0 syndrome, 8 uncorrectable, 9 poison,
                                        11:10 source (0 load, 1 DMA port,
                                        2 scrubber)
0x028   INIT_CTRL        RW      0x2    0 START (write 1, reads 0), 1 BUSY (RO,
                                        set by reset and START), 2 DONE (RO,
                                        cleared by START and reset)
======  ===============  ======  =====  ============================================

The walk reads one word, then waits ``SCRUB_INTERVAL`` cycles before it asks
for the next, at the lowest priority until it has waited seven cycles on
the bank. A pass of 32,768 words therefore takes at least 32,768 x
(``SCRUB_INTERVAL`` + 2) cycles. Clearing EN stops the walk after any
request already made. ``FIX_DROP`` is set when a correction is dropped
because the bank's two-entry correction queue is full, and ``EVENT_LOST``
when an error event finds its queue full.

TDM port windows
----------------

Port ``p`` has window 4 + ``p``. Its registers are listed below. Registers
marked with an asterisk are configuration registers, which accept writes
only while the port is held in reset.

======  ==========  ======  ========  ==============================================
Offset  Name        Access  Reset     Fields
======  ==========  ======  ========  ==============================================
0x000   CTRL        RW      0x3       0 RESET, 1 IN_RESET (RO),
                                      2 SERIAL_RESET (RO)
0x004   CFG \*      RW      0x0       0 MASTER, 1 I2S, 2 FS_DELAY, 3 FS_SLOT,
                                      4 FS_LOW, 5 BCLK_FALL, 9:6 SLOTS - 1,
                                      11:10 SLOT_W (0: 16, 1: 24, 2: 32),
                                      15:12 RX_CH, 19:16 TX_CH
0x008   DIV \*      RW      0x0       7:0 divider, BCLK period 2 x (DIV + 1)
                                      ``mclk`` cycles
0x00C   TIMEOUT     RW      0x10000   23:0 core cycles, 0 disables
0x010   RX_EN \*    RW      0x0       15:0 slot enables
0x014   TX_EN \*    RW      0x0       15:0 slot enables
0x018   RX_MAP0 \*  RW      0x0       position of slot ``s`` (0 to 7) in bits
                                      ``4s+3:4s``
0x01C   RX_MAP1 \*  RW      0x0       slots 8 to 15
0x020   TX_MAP0 \*  RW      0x0       slots 0 to 7
0x024   TX_MAP1 \*  RW      0x0       slots 8 to 15
0x028   IRQ_EN      RW      0x0       interrupt enables at the bit positions of
                                      STATUS 15:8
0x040   STATUS      W1C     0x0       0 LOCKED (RO), 8 SYNC_ERR, 9 SYNC_LOST,
                                      10 CLK_LOST, 11 RX_OVF, 12 TX_UNF,
                                      13 RX_PAR, 14 TX_PAR, 15 TX_FRAME
0x044   SYNC_CNT    WC      0x0       15:0 FSYNC errors and sync losses,
                                      saturating
0x048   OVF_CNT     WC      0x0       15:0 RX overflows, saturating
0x04C   UNF_CNT     WC      0x0       15:0 TX underflows, saturating
0x050   PAR_CNT     WC      0x0       15:0 frames with a storage error,
                                      corrected or muted, RX and TX,
                                      saturating
0x054   PERIOD      RO      0x0       23:0 core cycles between the last two
                                      frame events, 0 until the second after
                                      a port reset
0x058   RX_FRAMES   WC      0x0       31:0 frames delivered on the RX endpoint,
                                      wrapping
======  ==========  ======  ========  ==============================================

``CTRL.RESET`` is set by ``rst_n``. The port reset is a four-phase
handshake. Software sets RESET, waits for ``SERIAL_RESET``, writes the
configuration, clears RESET and waits for ``IN_RESET`` to clear, as given in
TDM Serial Ports, section Port reset. In slave mode the port can leave reset
only while ``tdm_bclk_i`` runs. ``CFG.I2S`` overrides SLOTS, FS_DELAY,
FS_SLOT and FS_LOW with a two-slot frame, a one-bit delay and a one-slot,
active-low FSYNC.

A direction is enabled when its slot enable (RX_EN or TX_EN) has a bit set
for a slot of the frame, below SLOTS (below 2 in I2S). A port may run with
one direction enabled, or none. A direction that is not enabled moves no
frame and reports no event. Without RX, no frame enters the RX FIFO, the RX
endpoint is never valid and RX_OVF and RX_PAR are never reported. Without
TX, the TX endpoint takes and discards frames, with no length check, count,
event or log entry. It takes four frames after the port reset and one more
at every frame event, holding up to four, and once it has taken the first
sample of a frame it takes the rest without waiting. A DMA channel that
sends to the port therefore runs at the frame rate and never waits in the
middle of a frame. Nothing enters the TX FIFO, SDOUT is never driven and
TX_UNF, TX_PAR and TX_FRAME are never reported. Frame events, ``PERIOD`` and the FSYNC
checks do not depend on the directions.

Each ``STATUS`` event is also logged on error source 8 + ``p`` with the
syndrome listed below. ``RX_PAR`` and ``TX_PAR`` are frames of the RX and TX
FIFOs muted for an uncorrectable sample, and ``RX_CORR`` and ``TX_CORR`` are
frames delivered with corrected samples (section `Storage code`_). Both are
counted in ``PAR_CNT``. A corrected frame sets no ``STATUS`` bit and does not
pulse the port interrupt. When events meet in one cycle, the first in the table
is logged, and every event is still counted. The port interrupt (source
16 + ``p``) pulses whenever an event enabled in ``IRQ_EN`` occurs.

==========  =========  =============
Syndrome    Event      Class
==========  =========  =============
0x01        RX_PAR     uncorrectable
0x02        TX_PAR     uncorrectable
0x03        RX_CORR    correctable
0x04        TX_CORR    correctable
0x10        RX_OVF     correctable
0x11        TX_UNF     correctable
0x20        SYNC_ERR   correctable
0x21        SYNC_LOST  correctable
0x22        CLK_LOST   correctable
0x30        TX_FRAME   correctable
==========  =========  =============

Audio DMA window
----------------

The audio DMA window (window 8) holds one block of registers per channel.
The registers of channel ``c`` are at ``0x100 + 0x20 x c`` and are listed
below.

======  =========  ======  =====  ===============================================
Offset  Name       Access  Reset  Fields
======  =========  ======  =====  ===============================================
0x00    CH_CTRL    RW      0x0    0 ENABLE, 1 RESET (reads 1 while resetting),
                                  3:2 KIND (0 RX, 1 TX, 2 COPY), 6:4 EP,
                                  7 BUF_AXI, 11:8 WIDTH (samples per frame - 1,
                                  for substituted frames), 12 SRC_AXI
0x04    CH_RING    RW      0x0    17:4 data memory address of the first
                                  descriptor, writable only while ENABLE is 0
0x08    CH_DESC    RO      0x0    17:4 data memory address of the current
                                  descriptor
0x0C    CH_STATUS  W1C     0x0    0 ACTIVE (RO), 1 STARVED (RO), 2 RESETTING
                                  (RO), 3 BUSY (RO), 8 AXI_ERR (RO, cleared
                                  by channel reset), 9 DATA_ERR, 10 SLIP,
                                  11 DONE
0x10    CH_SUBST   WC      0x0    15:0 frames substituted or dropped
0x14    CH_FRAMES  WC      0x0    15:0 frames moved
======  =========  ======  =====  ===============================================

Endpoints 0 to 3 (``EP``) are the RX sources and TX sinks of TDM ports 0
to 3. Endpoints 4 to 7 are the input sinks and output sources of converter
groups 0 to 3, whose frames hold four samples, one for each channel of the
group (Sample-Rate Converter, section Sample FIFOs and group endpoints).
A converter input sink is closed while its group has no channel that is
enabled and out of reset, so a TX channel that serves it waits between
frames until such a channel exists.
Setting ENABLE
starts a descriptor fetch at ``CH_RING``.

An endpoint is served by at most one channel. An enabled RX channel serves
the source endpoint ``EP`` and an enabled TX channel the sink endpoint
``EP``, so an RX and a TX channel may use one endpoint number, and a copy
channel serves none. A ``CH_CTRL`` write that would leave ENABLE set on an
RX or TX channel whose endpoint another enabled channel of the same kind
serves is refused. ``CH_CTRL`` keeps its old value, the write is answered
with PSLVERR, and the refusal is logged on error source 12 as correctable
with syndrome ``0x03`` and the channel number of the write as address. A
write that sets RESET is never refused. A channel stops serving its
endpoint when ENABLE is cleared or the channel is reset, and a frame of it
still in flight is moved before any frame of the next channel on that
endpoint. Writing ``CH_CTRL.RESET`` resets
the channel as given in section `Effect of each reset`_. An AXI error
response stops the channel until it is reset. Channel ``c`` drives interrupt
source ``c``, and the DMA logs its errors on error source 12. The rules for
overrun, underrun and resumption are given in the Audio DMA, section Channel
operation.

A source endpoint that is reset drops its offer. A frame of an RX channel
whose source drops ``valid`` before its ``last`` sample is taken, or before
its first, is a cut frame. The channel takes no more of it and starts its
next frame with the source's next offer. A first sample withdrawn while
the channel's job waits for it is counted in the same way, also when the
source offers again before the job fills and the job takes that next frame
(Audio DMA, section Channel operation). When the channel owns a descriptor,
WIDTH + 1 zeros are written at the frame's buffer position. A cut frame is
counted in ``CH_SUBST`` and not in ``CH_FRAMES``, sets SLIP in ``CH_STATUS``
and in the descriptor status and raises the channel interrupt. It sets no
DATA_ERR and is not logged. A cut frame of a channel without an owned
descriptor is counted once, as its overrun. A TX frame whose sink closes
(a TDM port in port reset) before it takes the ``last`` sample, or that
reaches the sink while it is closed, is dropped with the same counts,
SLIP and interrupt, and is not logged.

Every DMA error is logged on error source 12, one event a cycle. An AXI
error is logged in the cycle its frame retires. A data error is logged in
the cycle its frame is checked, or, when an AXI error is logged in that
cycle, in the next cycle that logs no AXI error. Data errors are logged in
the order they occur. A frame whose read met an AXI error logs the AXI
error only, and a frame can log a data error when it is checked and an AXI
error of its write burst when it retires. A refusal is logged in the first
cycle that logs none of these and no corrected frame, and a second refusal
that comes while one waits replaces it, so the two give one event with the
channel number of the later write.

The frame buffers hold each sample with the check bits of section `Storage
code`_. A frame with an uncorrectable sample is muted, sets ``DATA_ERR`` and
raises the channel interrupt, and is logged with syndrome ``0x01``, as a
data error. A frame with single-bit errors only is written or sent with
every sample corrected, and is logged as correctable with syndrome ``0x04``
and the destination address. It sets no ``CH_STATUS`` bit and raises no
channel interrupt. A frame that is muted for another reason, or that carries
no data (a substituted frame), logs no correctable event. A corrected frame
is logged in the cycle it is checked when no AXI error or data error is
logged in that cycle. Otherwise it waits in a one-entry queue and is logged
in the next cycle that logs neither. No further frame is checked while
either queue holds an event or an event of the previous frame is on its way
to them, so no event ever finds its queue full.

Converter window
----------------

The converter window (window 9) holds the global registers listed below.
The design of the converter, with the arithmetic that these registers
steer, is given in the Sample-Rate Converter document.

=============  ============  ======  ===========  ==============================================
Offset         Name          Access  Reset        Fields
=============  ============  ======  ===========  ==============================================
0x000          ASRC_CTRL     RW      0x0          3:0 GEN_EN, rate generator enables
0x004          LOCK_CFG      RW      0x0004_0A40  7:0 LOCK_COUNT (0 stands for 256), 12:8
                                                  LOCK_SH, 20:16 UNLOCK_SH
0x008          GAIN_CFG      RW      0x1008_0602  4:0 KP_ACQ, 12:8 KI_ACQ, 20:16 KP_TRK,
                                                  28:24 KI_TRK (each 1 to 31)
0x00C          RAMP_CFG      RW      0x100        16:0 STEP (1 to 32768)
0x010 + 4g     GEN_PERIOD    RW      0x0          31:0 period of rate generator g in core
                                                  cycles, eight fractional bits
0x020          LANE_BUSY0    WC      0x0          31:0 cycles in which lane 0 started a
                                                  multiplication, wrapping
0x024          LANE_BUSY1    WC      0x0          31:0 the same for lane 1
0x028          CYCLES        WC      0x0          31:0 core cycles, wrapping
0x02C          IRQ_SUMMARY   RO      0x0          15:0 channel has a pending event bit that
                                                  is enabled
0x030          PAR_CNT       WC      0x0          15:0 uncorrectable storage errors,
                                                  saturating
=============  ============  ======  ===========  ==============================================

A write of any value to a WC register clears it. The registers of channel
``c`` are at ``0x100 + 0x20 x c`` and are listed below.

======  ============  ======  =====  ==================================================
Offset  Name          Access  Reset  Fields
======  ============  ======  =====  ==================================================
0x00    CH_CTRL       RW      0x0    0 ENABLE, 1 RESET (reads 1 while in reset or
                                     clearing), 6:4 IN_SRC, 10:8 OUT_SRC (0 to 3
                                     port frame events, 4 to 7 rate generators)
0x04    CH_STATUS     W1C     0x4    0 LOCKED (RO), 1 FORM (RO, 1 transposed),
                                     2 MUTED (RO, gain zero), 6:4 STATE (RO),
                                     8 LOCK, 9 UNLOCK, 10 PAR_ERR, 11 IN_UNF,
                                     12 OUT_OVF, 13 EVT_OVF, 14 RANGE, 15 LOSS
0x08    CH_IRQ_EN     RW      0x0    interrupt enables at the bit positions of
                                     CH_STATUS 15:8
0x0C    CH_RATIO      RO      0x0    31:0 step ``S`` bits 33:2 (two integer bits)
0x10    CH_PHASE      RO      0x0    31:0 last phase error ``e`` bits 47:16
0x14    CH_GAIN       RO      0x0    16:0 gain
0x18    CH_COUNT      WC      0x0    15:0 unlocks, 31:16 slips (IN_UNF, OUT_OVF
                                     and EVT_OVF events), each saturating
0x1C    CH_SAMPLES    WC      0x0    31:0 output samples pushed, wrapping
======  ============  ======  =====  ==================================================

Fields not listed read as zero and ignore writes. A channel's ``CH_CTRL``
can be written at any time. ``IN_SRC`` and ``OUT_SRC`` should be changed
only while the channel is disabled or in reset. The step, phase and gain
registers read the values left by the last event processed.

DMA descriptors
===============

A descriptor is four 32-bit words at a 16-byte aligned data memory address.
Its words are listed below.

====  ======  ==============================================================
Word  Offset  Fields
====  ======  ==============================================================
0     0x0     buffer address (copy source), byte address, 4-byte aligned
1     0x4     15:0 LEN in frames, 19:16 WIDTH (samples per frame - 1),
              29 WRAP, 30 IRQ, 31 OWN
2     0x8     second address: copy destination
3     0xC     status, written on completion: 15:0 SUBST, 28 SLIP,
              29 DATA_ERR, 30 AXI_ERR, 31 DONE
====  ======  ==============================================================

The buffer address is a data memory address, or a system memory address
when ``CH_CTRL.BUF_AXI`` is set. A copy channel moves WIDTH + 1 words a job
from the data memory at word 0 to system memory at word 2, or with
``CH_CTRL.SRC_AXI`` from system memory at word 0 to the data memory at
word 2. Frame ``k`` of a descriptor lies at the buffer address plus
4 x ``k`` x (WIDTH + 1). A buffer in system memory may cross a 4 KiB
boundary, and the DMA splits the burst of a frame that crosses one.

Software fills a descriptor and sets OWN last. The channel starts at
``CH_RING``, takes the next descriptor 16 bytes on, and returns to
``CH_RING`` after a descriptor with WRAP set. A ring of two descriptors is a
ping-pong buffer. On completion the channel writes word 3 and then word 1
with OWN cleared, in that order, so software that sees OWN clear also sees
the status. SUBST counts the frames substituted or dropped since the
previous completion on the channel, and SLIP is set when it is not zero. A
descriptor with IRQ set raises the channel interrupt on completion. A
descriptor with LEN 0 completes at once with no frame moved. After an AXI
error the current descriptor is written back with AXI_ERR and without DONE.
When ``CH_CTRL.ENABLE`` is set again, a descriptor that the channel holds
and has not completed is given up without a write-back and keeps OWN set,
and the channel starts at ``CH_RING`` (Audio DMA, section Channel
operation). ``CH_STATUS.BUSY`` reads 1 while the channel has a job, a
descriptor read or a write-back pending or under way. Once it reads 0 with
ENABLE clear, no write of the channel reaches memory until ENABLE is set
again. Software that clears ENABLE waits until BUSY reads 0 before it
rewrites the channel's descriptors or buffers, and then sets ENABLE.
