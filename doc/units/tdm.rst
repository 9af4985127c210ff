.. ===========================================================================
.. tdm.rst : TDM serial ports, frame FIFOs and port registers
.. ===========================================================================

TDM Serial Ports
================

.. sectnum::

Design
------

Each of the four ports is an ``rdn_tdm_port`` in register window 4 + p. A
port has a serial engine clocked by its bit clock, a core side clocked by
``clk``, and two frame-atomic asynchronous FIFOs between them, one for
receive (RX) and one for transmit (TX). The serial engine counts bits and
slots, checks or generates FSYNC, shifts SDIN into samples and SDOUT out of
them. The core side holds the registers, turns the FIFOs into the RX and TX
stream endpoints of the DMA, times the frame period and reports events.

The bit clock comes from ``rdn_clk_mux``. Input 0 is the master clock from
the ``mclk`` divider, input 1 is the slave clock, and the select follows
``CFG.MASTER``. The internal clock is inverted from the pin when
``CFG.BCLK_FALL`` is set, so the engine always samples SDIN and FSYNC on its
rising edge and launches SDOUT and FSYNC on its falling edge. The pin edges
are listed below.

=========  ==========================  ==============================
BCLK_FALL  SDIN and FSYNC sampled on   SDOUT and FSYNC launched on
=========  ==========================  ==============================
0          rising BCLK                 falling BCLK
1          falling BCLK                rising BCLK
=========  ==========================  ==============================

In master mode BCLK has a period of 2 x (``DIV`` + 1) ``mclk`` cycles, so
``DIV`` = 0 gives 24.576 MHz from 49.152 MHz. The divider toggles on the
falling edge of ``mclk``, because its clock is the output of a register and
its domain reads the ``mclk`` reset through a synchronizer. Every edge of the
master clock therefore falls half an ``mclk`` period away from the ``mclk``
registers. ``tdm_bclk_o`` is a second register of the divider that toggles
with the first and carries the ``BCLK_FALL`` inversion, so no logic sits on
the internal clock net. ``tdm_bclk_oe`` and ``tdm_fsync_oe`` equal
``CFG.MASTER``.

In slave mode a second ``rdn_clk_mux`` selects ``tdm_bclk_i`` (input 0) or
its inverse (input 1) by ``BCLK_FALL``, so no core register drives the clock
net. The port reset force (section Port reset) drives its ``force_clk0`` as
well. A port reset therefore clears its input 1 branch without a bit clock
and selects input 0, which opens once ``tdm_bclk_i`` runs, so a codec may
start ``tdm_bclk_i`` after the chip reset. The mux takes the edge that
``BCLK_FALL`` selects when the port leaves reset, which needs about seven
edges of ``tdm_bclk_i``. The port mux reaches the slave clock only through
this mux, and it needs at least two edges of the new polarity before it
opens its slave branch, so the serial side never leaves reset on the old
edge. The serial side reads the configuration registers without
synchronization, which is safe because they are written only while it is
held in reset.

Both muxes also take a clear from a register on ``clk``, which closes every
branch of its mux without a clock. Each branch then waits to see the other
one closed before it opens, as after a reset. The clears act in the cases
listed below.

=================  ==========================================================
Reset              Clear
=================  ==========================================================
``rst_n``          both muxes, from the first or second core cycle of
                   ``rst_n`` to its release, whatever the muxes and
                   ``mclk_rst_n`` did before
``mclk_rst_n``     the edge mux, from 255 core cycles after ``mclk_rst_n``
                   falls to about four core cycles after it rises
=================  ==========================================================

Under ``rst_n`` the clears drop for one core cycle in four. A simulator takes
an asynchronous clear on its rising edge only, so the drops make a clear
that powered up high act in simulation as it does in silicon. A branch needs
several edges of its own clock to open, so a drop opens none. A clear cuts
the high phase of a bit clock that passes the mux, so the serial side must
be reset after it. This holds for ``rst_n``, which resets the serial side
(section Port reset). ``mclk_rst_n`` keeps the serial state. The divider
stops low under it, so the master branch of the port mux passes no clock
and stays open, and a master port goes on with its frame when the divider
restarts. A running slave bit clock closes the branches of both muxes
through the synchronizers of ``mclk_rst_n`` on each polarity of
``tdm_bclk_i`` and on the slave clock, which take up to three of its
periods. The clear of the edge mux therefore waits 255 core cycles, and it
cuts no high phase of a slave bit clock of 4.3 MHz or more. It closes the
edge mux also when ``tdm_bclk_i`` is idle, so the slave clock stays stopped
until ``mclk_rst_n`` is released.

Frame format
------------

A frame is ``SLOTS`` slots of ``SLOT_W`` bits, sent MSB first. Bit 0 of
slot 0 is the first bit of the frame. Each sample is carried in a 32-bit
word, left-aligned, so a 16-bit slot fills bits 31:16 and reads back with
bits 15:0 zero. The FSYNC leading edge (the change to the active level set by
``FS_LOW``) is sampled on bit 0 of slot 0 when ``FS_DELAY`` is 0, and one bit
earlier, on the last bit of the previous frame, when ``FS_DELAY`` is 1. A
master drives FSYNC active for one bit, or for one slot when ``FS_SLOT`` is
set. A slave looks only at the leading edge, so the width is free.

``CFG.I2S`` overrides four fields with the I2S frame, shown in the table
below. The slot width stays programmable.

==========  ==========
Field       I2S value
==========  ==========
SLOTS       2
FS_DELAY    1
FS_SLOT     1
FS_LOW      1
==========  ==========

``FS_SLOT`` needs at least two slots, because a one-slot frame would hold
FSYNC active for good.

Slot map
--------

Each direction has a 16-bit slot enable and a 4-bit map entry per slot. An
enabled RX slot is written to position ``RX_MAP[s]`` of the port frame, and
an enabled TX slot sends position ``TX_MAP[s]``. The stream frame has
``RX_CH`` + 1 (or ``TX_CH`` + 1) positions. An RX position that no enabled
slot maps to, or that lies above ``RX_CH``, reads as zero. A TX slot mapped
to a position above ``TX_CH`` sends zero. SDOUT is not driven
(``tdm_sdout_oe`` low) in a disabled slot. When two RX slots map to one
position, the later slot wins. The map is static while the port runs and is
applied unchanged after every resync.

Directions
----------

A direction is enabled when its slot enable (``RX_EN`` or ``TX_EN``) has a
bit set for a slot of the frame, that is below ``SLOTS``, or below 2 in I2S.
A port may run with one direction enabled, or with none for its frame
events only. A direction that is not enabled moves no frame and reports no
event, as listed below. Frame events, ``PERIOD``, the FSYNC checks and the
timeouts do not depend on the directions.

=========  ==================================================================
Direction  When not enabled
=========  ==================================================================
RX         No frame is written to the RX FIFO. The RX endpoint is never
           valid, ``RX_FRAMES`` stays zero, and ``RX_OVF`` and ``RX_PAR`` are
           never reported.
TX         The TX endpoint takes frames and discards them, at the pace at
           which the TX FIFO would free them. No frame enters the TX FIFO,
           no frame length is checked, no counter steps, and SDOUT is never
           driven. ``TX_UNF``, ``TX_PAR`` and ``TX_FRAME`` are never
           reported.
=========  ==================================================================

Without TX the sink keeps a count of frames it may take. The count is
four when the port leaves reset, steps up by one at every frame event up to
four, and steps down by one at the first sample of every frame taken. The
sink is ready while the count is not zero, and from the first sample of a
frame until its ``last`` sample in any case. A DMA channel that sends to a
port without TX therefore runs at the frame rate, as it would with TX, and
never waits in the middle of a frame. The serial side decodes both enables
from the static configuration, and the core side holds the TX enable in a
register that follows it.

Frame FIFOs
-----------

``rdn_frame_fifo`` stores ``FRAMES`` x 16 words of 39 bits, a 32-bit
sample and seven check bits, addressed by frame index and position. The
check bits are those of the storage code of Redondo-DSP Interface, section
Storage code. Only a Gray-coded frame counter of log2(``FRAMES``) + 1 bits
crosses the clock boundary, and it steps once for each frame committed or
released. The reader therefore sees whole frames only, and a slip moves
whole frames. The port uses four frames in each direction.

A sample enters the FIFO with its even parity. The parity is checked and the
check bits are computed as the sample is written, and a sample whose parity
fails is stored with all seven check bits inverted, so that it reads back as
uncorrectable, also after one more flip. Every slot of the head frame has a
decoder of its own, so the whole frame is judged before its first sample
leaves and a read only selects the corrected sample of a slot, with its
parity. The FIFO reports an uncorrectable error (``rd_check_err``) when a
position named in ``rd_check`` holds one, and otherwise a corrected frame
(``rd_check_corr``) when such a position held a single-bit error. An
uncorrectable error mutes the complete frame. A sample that becomes
uncorrectable after the judgement is read with inverted parity. On the RX
side it leaves so, and the store it enters mutes it. The TX serial side
sends it and the rest of the frame as zeros and pulses ``TX_PAR``.

A single-bit error that arises after the judgement is corrected as the
sample is read, and ``rd_fixed`` flags it for the slot read. The reader of a
frame that was judged clean keeps a flag for such a read and logs the frame
once as corrected when it releases it: the RX side after the DMA takes the
``last`` sample, the TX serial side at the start of the last slot. The
frame is counted in ``PAR_CNT`` like a frame judged corrected. A frame that
leaves muted, or a TX frame cut by a late uncorrectable sample, is not
logged as corrected as well.

The rules at the FIFO ends of an enabled direction are listed below.

===========================  ============================================
Event                        Action
===========================  ============================================
RX frame while FIFO full     frame dropped whole, ``OVF_CNT`` + 1,
                             ``RX_OVF`` event
TX frame start, FIFO empty   silent frame sent in the enabled slots,
                             ``UNF_CNT`` + 1, ``TX_UNF`` event
RX uncorrectable sample      frame delivered as zeros, ``PAR_CNT`` + 1,
                             ``RX_PAR`` event, logged uncorrectable
TX uncorrectable sample      frame sent as zeros, ``PAR_CNT`` + 1,
                             ``TX_PAR`` event, logged uncorrectable
RX single-bit errors only    frame delivered corrected, ``PAR_CNT`` + 1,
                             logged correctable as ``RX_CORR``, at the
                             judgement or, for an error found only as
                             the sample is read, at the release
TX single-bit errors only    frame sent corrected, ``PAR_CNT`` + 1,
                             logged correctable as ``TX_CORR``, at the
                             judgement or at the release
===========================  ============================================

The RX space check is made on bit 2 of slot 0, after the commit of the
previous frame has reached the FIFO counter in either FSYNC delay.

Frame sync in slave mode
------------------------

The port expects exactly one FSYNC leading edge per frame, at the expected
bit. A received frame is committed to the RX FIFO only when the next FSYNC
arrives at its expected bit, so a frame shifted by a spurious BCLK edge is
dropped before the late FSYNC reveals it.

The outcomes of the FSYNC check are listed below.

========================  ==================================================
FSYNC                     Action
========================  ==================================================
at the expected bit       frame committed, if the port is passing
missing or late           frame dropped, ``SYNC_ERR`` event, port hunts for
                          the next leading edge
early                     partial frame dropped, ``SYNC_ERR`` event, the
                          edge is taken at once as the new position
========================  ==================================================

After a resync, slot 0 starts at the new FSYNC and the slot map applies
unchanged. The two frames that follow the new FSYNC confirm the position and
are dropped. The port passes frames again from the third frame, so with a
disturbed frame X whose closing FSYNC is late or early, frames X, X + 1 and
X + 2 are dropped and X + 3 is the first frame delivered. With a missing
FSYNC the new position is one frame later. The same rule holds after a port
reset in either mode, so the first two frames after reset are never
delivered. In master mode the frames are counted from the port's first
frame, with either ``FS_DELAY``, so its third frame is the first delivered.
A TX frame starts only while the port is passing. A TX frame in
progress when sync is lost is released and lost, and SDOUT stays undriven
until the port passes again.

Frame timer and frame events
----------------------------

Every FSYNC leading edge (generated in master mode, detected in slave mode)
sends a pulse to the core side. It leaves the port as ``tdm_frame_event``
with ``tdm_frame_time``, the value of a free-running 32-bit counter of core
cycles, for the converter. ``PERIOD`` holds the number of core cycles
between the last two frame events. It reads 0 after a port reset until the
second frame event that follows it, because the count up to the first one
starts at the release.

The core side counts core cycles since the last frame event and since the
last BCLK activity. A frame gap of ``TIMEOUT`` cycles reports ``SYNC_LOST``
once. A BCLK gap of ``TIMEOUT`` cycles then reports ``CLK_LOST``, and never
before ``SYNC_LOST``. ``TIMEOUT`` = 0 disables both reports.

Port reset
----------

``CTRL.RESET`` is set by ``rst_n`` and by software. Setting it forces the
clock mux onto the divider clock without the handshake of the old clock,
which is safe because the serial side is being reset, and asserts the serial
reset through two reset synchronizers. The force follows ``CTRL.RESET`` one
core cycle later and is held low while ``rst_n`` is asserted, because the
slave branches take the force and the clear as one asynchronous clear, whose
rising edges under ``rst_n`` must be kept (section Design). The reset is a
four-phase handshake.

1. The core sets the request (``CTRL.RESET`` = 1) and holds all
   data-path state in reset at once, so its side of both FIFOs stops
   moving (the RX endpoint is not valid and the TX endpoint not ready).
2. The serial side enters reset and returns the acknowledge, which sets
   ``CTRL.SERIAL_RESET``. The core flushes its side of both FIFOs from the
   acknowledge on, not at the request, because the serial side still runs
   until then and would see the FIFO counters jump.
3. The core clears the request. The serial side leaves reset and drops the
   acknowledge.
4. The core sees the acknowledge low and releases its side, which clears
   ``CTRL.IN_RESET``.

Both FIFO sides stay flushed until step 4. ``rst_n`` sets the request,
holds the core side as in step 1 and flushes its side of both FIFOs from
its second core cycle on. It also closes every branch of both clock muxes
(section Design), so the serial side stops within two core cycles, and it
asserts the serial reset without a clock through a clear of the two reset
synchronizers, so the serial side is in reset at its first bit clock edge
after ``rst_n``. The serial side therefore never runs while the core side is
flushed by ``rst_n``, and it never sees a FIFO counter jump. ``mclk_rst_n``
alone stops the bit clock and resets neither side. The state of the FIFOs
under each reset is listed below.

=====================  =======================================================
Reset                  FIFO state
=====================  =======================================================
power-up and ``rst_n`` core side flushed from the second core cycle of
                       ``rst_n`` until the port runs, serial side reset from
                       its first bit clock edge after ``rst_n`` until the
                       port leaves port reset
``mclk_rst_n``         both sides kept, the serial side without a bit clock
port reset             core side flushed from the acknowledge until step 4,
                       serial side reset from the request until step 3
=====================  =======================================================

After ``rst_n`` the run flag and ``CTRL.SERIAL_RESET`` ignore the
acknowledge for 1,023 core cycles. ``mclk`` must run and ``mclk_rst_n`` must
be released no later than 800 core cycles after ``rst_n`` (Redondo-DSP
Interface, section Clock domains). In slave mode the port can leave reset
only with ``tdm_bclk_i`` running, because the mux must switch to it.

While ``CTRL.IN_RESET`` is set the data-path registers (``STATUS``, the
counters, ``PERIOD`` and ``RX_FRAMES``) answer with ``rb_err``, the RX
endpoint is not valid and the TX endpoint is not ready. The configuration
registers (``CFG``, ``DIV``, the enables and maps) can be written only while
both ``CTRL.RESET`` and ``CTRL.SERIAL_RESET`` are set, and a write at any
other time answers with ``rb_err``, because the serial side reads them
without synchronization. ``CTRL``, ``TIMEOUT`` and ``IRQ_EN`` are always
accessible.

The pin enables take their values from registers on ``clk`` that
``rst_n`` resets, so each is low from the third ``clk`` edge after ``rst_n``
falls, with no ``mclk`` or bit clock running. Their values from the release
of ``rst_n`` are listed below.

================  ======================================================
Enable            From the release of ``rst_n``
================  ======================================================
``tdm_bclk_oe``   ``CFG.MASTER``, which reads 0 until software sets it
``tdm_fsync_oe``  ``CFG.MASTER``
``tdm_sdout_oe``  low while ``CTRL.IN_RESET`` is set, then high in each
                  enabled TX slot while the port passes
================  ======================================================

``tdm_sdout_oe`` is the enable of the serial engine gated with the run flag
of the core side, which reads back inverted as ``CTRL.IN_RESET``. The gate
is needed because the serial side is reset only through the handshake, once
``rst_n`` has risen and the divider clock reaches it, and its own enable is
unknown until then. The run flag rises a few core cycles after the serial
side leaves reset, with the serial enable still low, because the port passes
two frames later at the earliest. The flag falls at the reset request, ahead
of the serial reset. The gate therefore adds no pulse, except a possible
runt inside a slot that the port drives anyway when a request meets the
start of that slot. The enable leaves the block unsampled, so the two clocks
meet at no register. In master mode BCLK keeps running through a port reset,
because the reset runs on it, and FSYNC is held at its inactive level while
the serial side is in reset, so no frame starts.

Stream endpoints
----------------

The RX endpoint is a source and the TX endpoint a sink of the DMA stream
interface (Audio DMA, section Stream endpoints). An RX frame has ``RX_CH`` +
1 samples. A TX frame must have ``TX_CH`` + 1 samples. A TX frame whose
``last`` flag comes early or late is dropped with a ``TX_FRAME`` event, and
the sink starts a new frame after the next ``last``.

A port reset request closes both endpoints before ``CTRL.IN_RESET`` first
reads 1. The RX endpoint drops ``valid`` at once, also in the middle of a
frame or with a sample offered and not taken, and the rest of that frame is
lost with the RX FIFO. The DMA takes it as a cut frame. After the reset the
RX endpoint offers whole frames again from the first frame delivered. The
TX endpoint drops ``ready`` and raises ``closed`` (``s_tx_closed``) while
``CTRL.IN_RESET`` reads 1, so the DMA withdraws a frame in progress and
drops the rest of it, and the sink forgets the samples of that frame that
it has taken. The sink therefore starts at a frame boundary after the
reset. A source that keeps its offer through the reset (which the DMA does
not) has the rest of its frame taken as a new frame, dropped with a
``TX_FRAME`` event when TX is enabled and samples were taken before the
reset, and discarded with no event without TX.

Registers
---------

The port registers are listed below, at byte offsets in window 4 + p.

======  ==========  ======  ==============================================
Offset  Name        Access  Fields
======  ==========  ======  ==============================================
0x000   CTRL        RW      0 RESET (reset 1), 1 IN_RESET (RO),
                            2 SERIAL_RESET (RO)
0x004   CFG         RW\*    0 MASTER, 1 I2S, 2 FS_DELAY, 3 FS_SLOT,
                            4 FS_LOW, 5 BCLK_FALL, 9:6 SLOTS - 1,
                            11:10 SLOT_W (0: 16, 1: 24, 2: 32),
                            15:12 RX_CH, 19:16 TX_CH
0x008   DIV         RW\*    7:0 divider
0x00C   TIMEOUT     RW      23:0 core cycles (reset 0x10000)
0x010   RX_EN       RW\*    15:0 slot enables
0x014   TX_EN       RW\*    15:0 slot enables
0x018   RX_MAP0     RW\*    4 bits per slot, slots 0 to 7
0x01C   RX_MAP1     RW\*    slots 8 to 15
0x020   TX_MAP0     RW\*    slots 0 to 7
0x024   TX_MAP1     RW\*    slots 8 to 15
0x028   IRQ_EN      RW      15:8 enables, same bits as STATUS 15:8
0x040   STATUS      RW1C    0 LOCKED (RO), 8 SYNC_ERR, 9 SYNC_LOST,
                            10 CLK_LOST, 11 RX_OVF, 12 TX_UNF, 13 RX_PAR,
                            14 TX_PAR, 15 TX_FRAME
0x044   SYNC_CNT    RW      FSYNC errors and sync losses, saturating;
                            a write clears
0x048   OVF_CNT     RW      RX overflows
0x04C   UNF_CNT     RW      TX underflows
0x050   PAR_CNT     RW      frames with a storage error, corrected or
                            muted, RX and TX
0x054   PERIOD      RO      core cycles between the last two frame events
0x058   RX_FRAMES   RW      frames delivered on the RX endpoint
======  ==========  ======  ==============================================

\* writable only while the port is held in reset.

Errors and interrupts
---------------------

Each ``STATUS`` event is also logged on the port error source
``RDN_ERR_TDM0`` + p, with the syndromes below. A corrected frame is logged
as ``RX_CORR`` or ``TX_CORR`` as well, but it sets no ``STATUS`` bit and does
not pulse the port interrupt. When events meet in one
cycle, the first in the table is logged, and every event is still counted.
``err_addr`` carries the core cycle counter.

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

The port interrupt ``RDN_IRQ_TDM_LO`` + p pulses for one cycle whenever an
event enabled in ``IRQ_EN`` occurs.

Verification
------------

``dv/tdm/tb_tdm_port`` drives the port with a codec model written from this
section, as bit clock master for a slave port and as slave for a master
port. It sweeps both roles over every slot count from 1 to 16 and every slot
width, and I2S at each width, with random FSYNC delay, width, polarity, BCLK
edge, slot maps, divider and bit clock periods of 40 to 100 ns with 5 %
jitter. In slave mode it injects an FSYNC that is late, early, missing,
one slot late, and one extra BCLK edge in slot 3, and checks every frame
delivered against the frame numbering rule above and the slot map. In
each role, in TDM and in I2S, it runs a port with only RX enabled and one
with only TX enabled for 40 frames each, with the other endpoint left
unserved, except that the TX source offers frames in the runs without TX.
The enabled direction is checked frame by frame, and the error, interrupt
and counter outputs must stay quiet. Without RX the endpoint must never
offer a sample. Without TX, nothing may enter the TX FIFO and SDOUT must
stay undriven, and in every cycle of every run the sink's ``ready`` must
equal that of a model of the frame count above. ``s_tx_closed`` must equal
the inverse of the run flag in every cycle, and ``ready`` must never be high
with it. In master mode it resets the port while the TX source is in the
middle of a frame, with a source that keeps its offer through the reset and
with one that drops the rest of its frame when the sink closes, as the DMA
does, and brings the port back once without TX and once with it. Four
frames must be taken within 2,000 core cycles. Without TX nothing may be
reported. With TX a rest of a frame must be dropped with one ``TX_FRAME``
event, no event may come when the source dropped the rest, and the frames
after it must be sent. It
stalls the RX endpoint and starves the TX endpoint and compares the missing
and silent frames with the counters, flips one and then two stored bits of
a sample in each FIFO and checks the corrected and the muted frame with
their log entries, marks a TX sample with bad parity and flips one of its
check bits, flips two bits of a sample after its frame was judged in each
direction and checks the bad parity on the RX endpoint and the TX frame sent
as zeros from that sample on, flips one bit of a sample after its frame was
judged in each direction and checks the corrected frame with one
``RX_CORR`` or ``TX_CORR`` entry and one step of ``PAR_CNT``, stops BCLK in mid-frame and checks that sync
loss comes before clock loss, and then resets the port with BCLK
stopped, configures it as master and reads ``STATUS`` in the first cycle
after the reset ends. It reads the data-path registers of a running port,
writes all ones to every other register while the port is held in reset,
and checks that every reserved bit reads 0 and every defined bit reads back
as written. Then it asserts ``rst_n`` alone twelve times, each time for 8
to 60 core cycles at a random point of traffic on a master port with two
16-bit slots, with the TX FIFO kept full and RX frames arriving, and checks
the frames of the run that follows each reset. Last it configures a master
port with one to four slots, releases it from port reset twice, reads
``PERIOD`` every 5 to 40 core cycles until the third frame event after each
release, and checks that it reads 0 before the second event and then the
distance of the last two frame stamps. At seed 1 the test passes in
Verilator and in the four-state simulator from reset, and in the four-state
simulator from a random initial state (``make sim4 RANDINIT=1``). From a
random initial state in Verilator (``make sim RANDINIT=1``, seed 1) the
slot-map checker ``a_slot_written`` fails at time zero, and that run is not
part of ``make test``. The top-level testbench ``dv/gate/tb_gate_reset``
starts the design with every register unknown and checks that the three pin
enables of every port are known in every core cycle after the release of
``rst_n``.

``dv/tdm/tb_tdm_bclk_late`` runs four slave ports whose codecs start the bit
clock only after the chip reset. Every ``tdm_bclk_i`` is held idle (low on
ports 0 and 2, high on ports 1 and 3) through ``rst_n`` and ``mclk_rst_n``,
which is released 0 to 299 core cycles after ``rst_n``. The bit clocks start
200 core cycles later at 24.576 MHz, each at a random phase, while the ports
stay in port reset. After another 3,000 core cycles each port is configured
as a slave with a random ``BCLK_FALL`` and two 32-bit RX slots and leaves
reset. Eight RX frames of each port are checked against the codec data,
with their parity, last flag and frame order, and ``STATUS`` must then show
``LOCKED`` and no event. The clock-mux checker of the common cells is bound,
so the branch checks of the port mux and of the edge mux run on every port.
Assertions are switched on only after time zero, because the mux clock nets
are computed from the random start state. The checkers of
``dv/tdm/rdn_tdm_sva.sv`` are not bound, because from a random start they
can fire before the serial side has been reset. At seed 1 the test passes
in ``make sim4`` and in ``make sim RANDINIT=1``.

``dv/tdm/tb_tdm_powerup`` starts eight ports from a random state, in both
simulators and at each seed of its list in ``dv/tdm/tests.mk``, also in the
runs of ``make test`` that otherwise start from reset. The codecs of ports 0
to 3 run ``tdm_bclk_i`` at 24.576 MHz from power-up, each at a random phase,
and ports 4 to 7 keep it idle, low or high. ``rst_n`` and ``mclk_rst_n`` are
held together for 40 core cycles, and the seed then either releases both or
releases ``mclk_rst_n`` and holds ``rst_n`` for another 60 to 300 core
cycles. Each port is configured with two 32-bit slots and leaves reset,
ports 0 to 3 as slaves and ports 4 to 7 as masters whose SDOUT returns on
SDIN and whose TX source offers a frame in every cycle. Eight RX frames of
each port are checked against the codec data or the TX frames sent, with
their parity, last flag and order, and ``STATUS`` must then show ``LOCKED``
and no event. ``rst_n`` alone is then asserted for 8 to 60 core cycles at a
random point of this traffic, with the TX FIFOs of the master ports full,
and every port is configured and checked again. In every core cycle of
``rst_n`` from the sixth on, every branch of both clock muxes of every port
must be closed, and from the fourth on the core side of both frame FIFOs
must hold its reset state. The clock-mux checker and the checkers of
``dv/tdm/rdn_tdm_sva.sv`` are bound, and assertions are switched on at the
second core clock edge, because the mux clear is a register of ``clk``.

Bound checkers (``dv/tdm/rdn_tdm_sva.sv``) check that the FIFOs never write
or commit when full or release when empty, that each counter steps by one
Gray bit, that occupancy never exceeds the storage, the order of the reset
handshake, the register bus and RX endpoint handshakes, that slot 0 starts at
an accepted FSYNC, that every RX write lands on the position that the map
gave at the end of its slot, and that ``tdm_sdout_oe`` is low whenever the
core side is held. The
checkers of each serial and FIFO clock domain start at the first reset seen
in that domain, because a random start state holds until the reset reaches
its clock. A check that compares with the previous edge also needs that edge
out of reset. A reference queue of committed frames
(``rdn_frame_fifo_props_sva``) checks every sample read at a position named
in ``rd_check`` against the sample written, which it must equal, with any
single flipped bit corrected, unless the FIFO reports the frame
uncorrectable.

Two SymbiYosys proofs cover the port. The FIFO proof shows by
k-induction, unbounded, that a four-frame FIFO of two slots of three data
bits stores every sample with the check bits of the encoder and delivers
every frame once, in order, clean and with good parity, and never holds
more than four frames, with both clocks free. Its synchronizer model lets
every bit that changed since the previous edge resolve to its old value,
each bit on its own, and each frame counter steps at most once between two
edges of the other clock. Both sides leave reset only after each has been
clocked in reset with the other side settled, as the port reset handshake
ensures. The slot map proof shows by k-induction, unbounded and at full
size, that after any FSYNC sequence every RX sample write of a slave port
goes to the mapped position of the slot counted from the last accepted
FSYNC, and that a master port counts its slots from reset. The engines,
depths and time limits of both are given in the Formal Proofs
document, section Results. The FIFO occupancy, slot map and resync properties also run as
concurrent assertions in simulation. Frame order and data are checked there
by the testbench scoreboards.
