.. ===========================================================================
.. dma.rst : audio DMA channels, descriptors and stream endpoints
.. ===========================================================================

Audio DMA
=========

.. sectnum::

Design
------

``rdn_dma`` (register window 8) moves frames between stream endpoints and
memory on sixteen channels. Each channel connects one endpoint and a
descriptor ring in DMEM, or copies between DMEM and system memory. The unit
has three parts:

* the channel state and a descriptor engine, which fetches, prefetches and
  writes back descriptors through the DMEM DMA port, one operation at a
  time;
* a scheduler, which serves ready channels round robin and issues one frame
  job a cycle, with at most one job in flight per channel;
* the mover (``rdn_dma_mover``), which holds four frame entries of sixteen
  39-bit words (a sample and seven check bits) and runs them through fill,
  drain and retire stages in allocation order.

The modules of the unit are listed below.

=====================  =======================================================
Module                 Contents
=====================  =======================================================
``rdn_dma``            channel state and its updates, job register, wiring
``rdn_dma_csr``        register decode, endpoint check of ``CH_CTRL``,
                       read-back and reply
``rdn_dma_sched``      endpoint offer registers, channel pick and job issue
``rdn_dma_desc``       descriptor engine: channel pick, fetch and write-back
                       sequence, fetched words
``rdn_dma_port``       DMEM port register and the read tags that return
                       responses to the descriptor engine or the mover
``rdn_dma_errq``       error events onto the error line, the data and
                       corrected-frame queues and the refused-write event
``rdn_dma_mover``      frame entries, fill, drain and retire stages, DMEM
                       and AXI requests
``rdn_dma_buf``        frame buffer, check bit encoders, drain decoders and
                       AXI beat lanes
``rdn_dma_sink``       skid buffer onto the sink endpoints
=====================  =======================================================

The scheduler picks a channel one cycle ahead and issues its job in the
next cycle if the channel still wants one. The scan of that cycle leaves the
picked channel out, so a job can still issue in every cycle. The pick adds
one cycle between a channel becoming ready and its job reaching the mover.
The descriptor engine picks the next channel to serve in the same way.

Every endpoint output of the DMA is driven from a register. The ``ready`` of
a source is computed one cycle ahead from the next state of the fill stage,
so it is high in exactly the cycles in which that stage fills from the
source, and a frame still moves at one sample a cycle. The sinks are fed
through a two-entry skid buffer whose main stage drives the pins. The drain
pushes a sample while the spare stage is empty, and the spare stage takes
the sample pushed in a cycle where the sink stalls. The scheduler sees the
source offers and sink readiness one cycle late, which keeps the endpoint
pins off its path. A source holds ``valid`` until its frame is taken or
the source is reset, so a late offer is stale only after a reset, and its
fill then ends as a cut frame. A TX job issued on a ``ready`` that has since
dropped waits in the mover until the sink takes the frame or closes.

A job names a source and a destination, each one of none, endpoint, DMEM or
AXI. The fill stage reads the source into the entry and the drain stage
writes the entry to the destination. Each entry uses its index as its AXI
ID (local IDs 0 to 3, AXI IDs 4 to 7), so up to four AXI transactions are in
flight, one for each entry, and a read fill or a posted write does not stop
the next entry.

Stream endpoints
----------------

A stream endpoint carries frames of 32-bit samples, one sample per
transfer, with the valid/ready rule of the unit interfaces. The signals of
one endpoint are listed below, seen from its source.

===========  =====  =========  ==============================================
Signal       Width  Driven by  Meaning
===========  =====  =========  ==============================================
valid        1      source     a sample is offered
ready        1      sink       the sink takes it
closed       1      sink       the sink is in reset and takes nothing
data         32     source     sample, left-aligned
par          1      source     even parity of data
last         1      source     last sample of the frame
===========  =====  =========  ==============================================

A frame is the samples up to and including ``last``. Samples of a frame
follow each other in position order, and a source offers the first sample of
a frame only when the whole frame is available, so a sink that starts a
frame is never starved in its middle. A sink raises ``ready`` only when it
can take a whole frame. An endpoint whose logic is in reset holds ``valid``
and ``ready`` low. Parity travels with the sample on every endpoint. Where
a sample is stored in a frame FIFO or a frame buffer, its parity is checked
as it is written and it is kept with seven check bits instead, as given in
Redondo-DSP Interface, section Storage code.

A reset of the logic behind a source is the one exception to the handshake
rule. The source drops ``valid`` at once, also with a sample offered and not
taken and in the middle of a frame, and offers nothing until the reset
ends. Its next offer starts a new frame. The DMA therefore takes ``valid``
low in a cycle in which its own ``ready`` for that source is high as the end
of the frame (a cut frame, see section Channel operation). A sink raises
``closed`` while its logic is in reset, and never together with ``ready``.
``closed`` is the one exception to the handshake rule on the sink side. The
DMA withdraws its offer to a closed sink, also in the middle of a frame, and
sends nothing more of that frame, so a sink leaves reset at a frame
boundary. A sink with no reset of its own holds ``closed`` low.

The DMA has eight source and eight sink endpoints, packed as vectors
(``s_ep_*`` and ``m_ep_*``, endpoint e in bit e or bits 32e + 31 to 32e).
The TDM ports drive ``closed`` of sinks 0 to 3 from their port reset, and
the converter drives ``closed`` of sink ``4 + g`` while its group ``g`` has
no active channel.
The sink payload (``data``, ``par`` and ``last``) is the same on every sink,
and only ``m_ep_valid`` selects the sink that is offered a sample, so a sink
must not read the payload while its ``valid`` is low. At most one sink is
offered a sample at a time. A frame to a sink ends when the sink takes its
``last`` sample, so nothing of a mover entry is left in the skid buffer when
the entry retires. Endpoints 0 to 3 are the RX sources and TX sinks of TDM
ports 0 to 3. Endpoints 4 to 7 are reserved for converter channel groups,
whose frames are the samples of one group at one instant.

Descriptors
-----------

A descriptor is four 32-bit words at a 16-byte aligned DMEM address. Its
words are listed below.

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

Software fills a descriptor and sets ``OWN`` last. The channel starts at
``CH_RING`` and takes the next descriptor 16 bytes on, or at ``CH_RING``
again after a descriptor with ``WRAP``. A ring of two descriptors is a
ping-pong buffer. Frame k of a descriptor is at the buffer address plus
4 x k x (``WIDTH`` + 1). On completion the channel writes word 3 and then
word 1 with ``OWN`` cleared, in that order, so software that sees ``OWN``
clear also sees the status. ``SUBST`` counts the frames substituted or
dropped since the previous completion on the channel, and ``SLIP`` is set
when it is not zero. A descriptor with ``IRQ`` set raises the channel
interrupt on completion. A descriptor with ``LEN`` 0 completes at once with
no frame moved.

Channel operation
-----------------

``CH_CTRL.KIND`` selects the kind of channel, as listed below.

====  ======  ==============================================================
KIND  Name    Jobs
====  ======  ==============================================================
0     RX      source endpoint ``EP`` to the buffer, in DMEM or, with
              ``BUF_AXI``, in system memory
1     TX      buffer to sink endpoint ``EP``
2     COPY    ``WIDTH`` + 1 words a job from the buffer to the second
              address, DMEM to system memory, or the reverse with
              ``SRC_AXI``
====  ======  ==============================================================

An RX channel issues a job when its source offers a frame, a TX channel when
its sink is ready, and a copy channel whenever it owns a descriptor. Setting
``CH_CTRL.ENABLE`` starts a fetch at ``CH_RING``. As soon as a descriptor
becomes current, the descriptor after it is fetched, and while that one is
not yet owned it is read again after every frame of the channel. When the
current descriptor completes, the prefetched one takes over in the same
cycle, so no frame waits for a descriptor read. A prefetched descriptor
whose address is that of the completing descriptor never takes over. This
is the case in a ring of one descriptor, where the descriptor after the
current one is the current one itself. The channel reads it again after its
write-back has cleared ``OWN`` and uses it again only once software has set
``OWN`` again.

Clearing ``ENABLE`` stops new jobs of the channel, which keeps its
descriptors. A job already issued ends in the buffer of its descriptor, and
a descriptor that completes with it is written back as usual. Setting
``ENABLE`` again gives up the
descriptor that the channel holds and a prefetched one without a
write-back, so a descriptor that has not completed keeps ``OWN`` set and its
status word unchanged. A descriptor read of the channel that is under way
is discarded when its words arrive, and a write-back that is pending or
under way is completed at its own descriptor before the fetch at
``CH_RING`` starts. A job issued before ``ENABLE`` was set ends in its old
buffer, and the next job waits for it. The descriptor at ``CH_RING`` then
becomes current and fills from its first frame. A channel stopped by an
AXI error fetches nothing until it is reset. ``ENABLE`` set while
``CH_CTRL.RESET`` still reads 1 starts the fetch once the reset has
completed.

``CH_STATUS.BUSY`` reads 1 while the channel has a job issued and not
retired, a descriptor read pending or under way, a completed descriptor not
yet written back, a write-back pending or under way, or a DMEM write still
held in the port register, and while a channel reset is in progress.
Software that has cleared ``ENABLE`` rewrites the ring only once BUSY reads
0 (Redondo-DSP Interface, section DMA descriptors). A job that writes to
system memory ends only with its write response, so no number of cycles
bounds the wait. An enabled channel polls its ring after every frame, so
BUSY is of use only while ``ENABLE`` is clear. BUSY follows the channel
state one cycle late.

When an RX or TX channel has no owned descriptor, each frame of its endpoint
is handled whole: an RX frame is taken and dropped (overrun) and a TX frame
of zeros with ``CH_CTRL.WIDTH`` + 1 samples is sent (underrun). Each such
frame is counted in ``SUBST``, sets the ``SLIP`` status bit, raises the
channel interrupt and polls the ring once. The first frame after a poll that
finds the descriptor owned goes to that descriptor, so the channel resumes at
a frame boundary. A copy channel that finds no owned descriptor stops with
``STARVED`` and reads the ring again only when ``ENABLE`` is set again.

A frame that its source cuts before its ``last`` sample is taken, or that
its source withdraws before the first sample is taken, ends the fill at
once. The channel takes no further sample for it, and its next job starts
with the source's next frame. The cut frame is muted: for a channel with an
owned descriptor, ``WIDTH`` + 1 zeros are written in its place at its
buffer position, so the frames after it keep their positions. A cut frame
is counted in ``SUBST`` (not in ``CH_FRAMES``), sets the ``SLIP`` status
bit in ``CH_STATUS`` and in the descriptor and raises the channel
interrupt, like an overrun. A cut frame of a channel without an owned
descriptor is counted once, as the overrun it already is. A cut frame is
not a data error. It sets no ``DATA_ERR`` and is not logged, and the check
of its parity and ``last`` flag is skipped, because its missing samples were
never written.

A job may wait behind the fill of another entry when its source withdraws
the offer. The DMA notes the withdrawal for that source. If the source is
still silent when the fill reaches the job, the frame ends as a cut frame
as above. If the source offers its next frame first, the job takes that
frame whole, and the withdrawn frame is counted in ``SUBST``, sets ``SLIP``
and raises the channel interrupt, without a place in the buffer, so the
frames after it move up by one place. Every withdrawn frame that a job
waits for is therefore counted once. An offer withdrawn before a job for it
has reached the mover is discarded by the source reset together with the
frames still queued in the source, and the DMA does not count it.

A source that lets ``valid`` fall in the middle of a frame without a reset
breaks the rule that a frame is offered only when it is whole. The DMA
cannot tell this from a reset, so the frame is cut, written as zeros and
counted in ``SUBST`` with ``SLIP`` as above. The rest of the frame, when the
source offers it, starts a new job. Its ``last`` flag comes before the
descriptor width, so that frame is muted, sets ``DATA_ERR`` and is logged
as a data error.

While a job waits to fill from a source, a new offer of that source starts
no job. A channel that takes over an endpoint therefore never gets a job
for the frame that the job of the old channel takes.

A TX frame whose sink closes before it takes the ``last`` sample is
dropped: the offer is withdrawn and the rest of the entry is discarded. A
frame that reaches the drain while its sink is closed is dropped whole. A
dropped TX frame is counted in ``SUBST`` (not in ``CH_FRAMES``), sets
``SLIP`` and raises the channel interrupt, like a cut RX frame, and is not
logged. A dropped frame of a channel without an owned descriptor is counted
once, as the underrun it already is. No TX job is issued to a closed sink,
because it is not ready, so the channel waits between frames until the sink
opens, and no other channel waits on it.

Each endpoint is served by at most one channel. An enabled RX channel
serves source endpoint ``EP`` and an enabled TX channel sink endpoint
``EP``. An RX and a TX channel may therefore use one endpoint number, and a
copy channel serves none. A ``CH_CTRL`` write that would leave ``ENABLE``
set on an RX or TX channel whose endpoint another enabled channel of the
same kind serves is refused, also when it only changes ``KIND`` or ``EP`` of
an enabled channel. ``CH_CTRL`` keeps its old value, the write is answered
with ``rb_err``, and the refusal is logged on ``RDN_ERR_DMA`` as correctable
with syndrome 0x03 and the channel number of the write as address. A write
that sets ``RESET`` is never refused. A channel stops serving its endpoint
when ``ENABLE`` is cleared or the channel is reset. A frame of it that is
still in the mover is moved before any frame of the next channel on the
endpoint, because the mover keeps allocation order.

Memory access
-------------

DMEM samples are moved one 32-bit word per request on the DMA port, with
byte mask 0x0F or 0xF0. System memory is reached in one INCR burst of
128-bit beats per frame, starting at the beat that holds the first sample,
with write strobes for the samples only. Because an AXI burst must not cross
a 4 KiB boundary, a frame that crosses one is moved in two bursts with the
entry's ID, the first up to the boundary and the second from it. The second
address is issued once the first has been taken, also when the channel is
being reset, and the beats of the second write burst wait until its address
has been taken. A frame has at most five beats, so it crosses at most one
boundary. A DMEM read response is registered before its
check bits are computed and it is written into the entry.

Errors and channel reset
------------------------

Every sample written into an entry gets the check bits of the storage code.
Samples from an endpoint have their parity checked first, and one whose
parity fails is stored with all seven check bits inverted, so that it reads
back as uncorrectable, also after one more flip. Every sample of the drain
entry has a decoder of its own, so a frame is checked as a whole before its
drain starts, and the drain and the AXI write lanes only select corrected
samples. A sample that becomes uncorrectable after the judgement goes to a
sink with inverted parity, and to memory as zero, in which case the frame
sets ``DATA_ERR`` and a data error is logged once. A single-bit error that
arises after the judgement is corrected as it is read. A frame that was
judged clean and met such an error in its drain is logged once as corrected
(syndrome 0x04) at the end of the drain, unless the frame logs a data error
or is dropped or aborted.

An uncorrectable sample in the entry, a DMEM read with an uncorrectable
error or a frame whose ``last`` flag disagrees with the descriptor width
mutes the frame (zeros are written or sent), sets ``DATA_ERR`` in the
channel and descriptor status, raises the channel interrupt and is logged on
``RDN_ERR_DMA`` as uncorrectable with syndrome 0x01 and the destination
address. A frame that is not muted and held single-bit errors only is
written or sent corrected and logged as correctable with syndrome 0x04 and
the destination address, without a status bit or an interrupt.

An AXI error response on a burst of the channel stops the channel. A frame
read with an error response is delivered muted. ``CH_STATUS.AXI_ERR`` is
set, the current descriptor is written back with ``AXI_ERR`` and without
``DONE``, the channel interrupt is raised and the error is logged with
syndrome 0x02 and the channel number. The channel stays stopped until it is
reset.

Every AXI error and every data error is logged, one event a cycle, in the
order listed below.

1. An AXI error is logged in the cycle its frame retires.
2. A data error is logged in the cycle it is found when no AXI error is
   logged in that cycle. Otherwise it waits in a one-entry queue and is
   logged in the next cycle that logs no AXI error, ahead of any later data
   error.
3. A corrected frame is logged in the cycle it is found when neither an AXI
   error nor a data error is logged in that cycle. Otherwise it waits in a
   one-entry queue of its own and is logged in the next cycle that logs
   neither.
4. A refused ``CH_CTRL`` write is held in one register and logged in the
   first cycle that logs none of the above. A refusal
   that comes while another is still held replaces it, so the two are logged
   as one event, with the channel number of the later write. A refusal that
   comes in the cycle the held one is logged is held in turn and logged as
   its own event.

A frame finds at most one data error and one corrected event. The drain of
the next frame does not start while either queue holds an event or an event
of the previous frame is on its way to the queues, so no event ever finds its
queue full.

Each event keeps its own syndrome, class and address. A frame that has met
an AXI error on its read is logged as an AXI error only, because that error
is known when the frame is checked. A write burst answers after the check,
so a frame can log a data error when it is checked and an AXI error of its
write when it retires.

Writing ``CH_CTRL.RESET`` clears ``ENABLE`` and aborts the channel. An entry
of the channel finishes every bus transfer it has started, so an AXI burst
whose address was issued sends its beats with zero strobes, a read burst is
received and discarded, and a frame already started on a sink is completed
with zeros. A frame whose first sample has not been offered when the channel
sees the reset is not sent. A beat or sample already offered when the reset
comes keeps its payload, as the handshake rule requires. The next DMEM write is withdrawn at
once, so at most the one write already held in the port register lands after
the reset request. A descriptor write-back that has not started is
cancelled, and one in progress stops after its status word.
``CH_CTRL.RESET`` reads 1 until nothing of the channel is in flight. The
channel state, its counters and its status are then cleared. While the reset
is in progress the channel's ``CH_DESC``, ``CH_STATUS``, ``CH_SUBST`` and
``CH_FRAMES`` answer with ``rb_err``.

Registers
---------

The registers of channel c are at 0x100 + 0x20 x c in window 8, as listed
below. Other offsets answer with ``rb_err``.

======  =========  ======  ===============================================
Offset  Name       Access  Fields
======  =========  ======  ===============================================
0x00    CH_CTRL    RW      0 ENABLE, 1 RESET (reads 1 while resetting),
                           3:2 KIND, 6:4 EP, 7 BUF_AXI,
                           11:8 WIDTH (samples per frame - 1, for
                           substituted frames), 12 SRC_AXI
0x04    CH_RING    RW      17:4 first descriptor address; writable only
                           while ENABLE is 0
0x08    CH_DESC    RO      17:4 current descriptor address
0x0C    CH_STATUS  RW1C    0 ACTIVE, 1 STARVED, 2 RESETTING (RO),
                           3 BUSY (RO), 8 AXI_ERR (RO, cleared by reset),
                           9 DATA_ERR, 10 SLIP, 11 DONE
0x10    CH_SUBST   RW      frames substituted or dropped; a write clears
0x14    CH_FRAMES  RW      frames moved; a write clears
======  =========  ======  ===============================================

Channel c drives interrupt ``RDN_IRQ_DMA_LO`` + c.

Verification
------------

``dv/dma/tb_dma`` runs the DMA against frame-level port models (sources and
sinks with four-frame FIFOs and their own frame rates), a DMEM port model
with random stalls, in-order reads of random latency and poisoned words, and
an AXI memory model that reorders bursts of different IDs, stalls every
channel at random and answers with SLVERR inside an address window. The
expected data comes from the descriptor rules above. The test runs RX and TX
ping-pong rings in DMEM and in system memory at the same time, with frames
that are not beat aligned, and checks every sample, the order of frames and
the descriptor status. It returns descriptors late to force overrun and
underrun. Dropped RX frames must match ``SUBST`` exactly, silent TX frames
must appear and be reported, the frame order must hold across both, and the
channel must resume. It checks that an AXI error stops its channel only,
resets a TX channel in the middle of a frame with its sink held (``rb_err``
on ``CH_STATUS`` while resetting, nothing of the channel left in the mover
and no descriptor write afterwards), resets an RX channel in the middle of a
DMEM frame (at most one write after the request, none after completion) and
in the middle of an AXI write burst (only an offered beat keeps its strobes,
the rest go with zero strobes, and no transaction is left), runs four copies
at once in both directions, copies frames across a 4 KiB boundary of system
memory in both directions and checks that each is split there, refuses a
second TX channel on a served sink and the move of an enabled channel onto
it (``rb_err``, ``CH_CTRL`` unchanged, one correctable event each with the
channel number), accepts an RX channel on the same endpoint number, a reset
with the refused fields, and the second channel once the first is
disabled, after which the first is refused, flips a stored bit in a filled
mover entry and checks the muted frame, flips one bit of a waiting entry and
one bit of the last sample of a clean frame in its drain and requires two
corrected events with the data intact, and poisons DMEM words under TX
frames. Its sources cut an RX frame after its second sample, withdraw an
offer that a job already waits for, withdraw an offer whose job waits behind
a copy held by DMEM stalls and offer the next frame two cycles later, and
cut a frame and then stay silent. The test checks that each cut frame lies
in the ring as zeros in its own place, or is missing from the ring when its
job took the next frame, that ``SUBST``, ``SLIP`` and the interrupt count
it, that nothing is logged, and that a copy channel completes within 5,000
cycles while the source stays silent. A source that then drops ``valid``
after the second sample of a frame without a reset must leave one zero frame
counted in ``SUBST`` and, for the rest of that frame, one muted frame with
``DATA_ERR`` and one data error logged.
It makes a frame muted by an AXI
read error retire in the cycle in which a poisoned frame is checked, up to
eight attempts until they meet, and requires both events, the AXI error
first. It closes a sink while the DMA offers the second sample of a TX
frame and holds it closed for 7,000 cycles. The offer must be withdrawn in
the next cycle, a copy channel must complete within 5,000 cycles, exactly
one frame must be missing at the sink, and the descriptor must count it in
``SUBST`` with ``SLIP`` and an interrupt and no error event.
It runs RX, TX and copy rings of one descriptor with ``LEN`` 1, 2 and 5.
Once ``OWN`` reads clear, no frame may reach the buffer, the sink or the
copy destination, the descriptor must not be written again, and
``CH_FRAMES`` must equal ``LEN``. Every RX
and TX frame until software sets ``OWN`` again must be an overrun or an
underrun, counted in ``SUBST`` with ``SLIP`` and an interrupt, and the
channel must then resume in frame order. A copy channel must copy its
descriptor once, with one interrupt, and then show ``STARVED``, and a
source refilled as soon as ``OWN`` reads clear must reach the destination
only after ``OWN`` and ``ENABLE`` are set again.
It clears ``ENABLE`` of RX, TX and copy channels on a ring of three
descriptors with ``LEN`` n, n + 1 and n + 2 (``IRQ`` on the second,
``WRAP`` on the third), with the second descriptor held and its successor
prefetched (n from 3 to 5), with the prefetch read under way, with the
write-back of the second descriptor under way, with a job of the second
descriptor in flight, with the ``OWN`` word of that write-back held in the
DMEM port and, for RX and copy channels, with the last frame write of a job
held in the DMEM port after the job has retired. In the three cases with an operation under way it sets
``ENABLE`` again at once on the old ring and clears it after three frames.
Nothing may then be written into the buffers but the frame of a job in
flight, in its old buffer, and a descriptor that completed with ``ENABLE``
clear must hold its own frames. With a write held in the port, ``BUSY``
must read 1 until the port takes it. In every case software waits
until ``BUSY`` reads 0, checks that no write reaches the ring or its
buffers from then until ``ENABLE`` is set, rebuilds the ring with markers
in the buffers and sets ``ENABLE``. Every write-back must carry the word 1
of its own address, the descriptor at ``CH_RING`` and the ones after it
must fill with consecutive frames, nothing may be written past them, the
given-up descriptor must not be written back, ``CH_FRAMES`` must count
exactly the frames moved, and ``CH_SUBST`` must not grow while every
descriptor is owned. A copy channel whose
``ENABLE`` is set while its reset is in progress must copy its descriptor
once the reset has completed.
Over the whole run every data error found by the mover and every AXI error of a channel
not in reset must be logged. The test
passes in Verilator and in the four-state simulator, from reset and from a
random initial state at the seed of ``make test``. From a random initial
state it fails the closed-sink frame count at seed 3 in both simulators
and at seed 5 in the four-state simulator, and the endpoint refusal check
at seed 7 in Verilator. Bound checkers (``dv/dma/rdn_dma_sva.sv``) check the
register bus, every sink endpoint, the DMEM port and the AXI AR, AW and W
channels for valid held and payload stable (on a sink unless it is
closed), an offer to a closed sink withdrawn in the next cycle, beat-aligned
bursts inside 4 KiB, and the job handshake. They check that a prefetched
descriptor takes over only from a descriptor at another address, that
the two reads of a descriptor fetch address one descriptor, that every
write-back goes to the address its descriptor was fetched from, that
``BUSY`` of a channel with ``ENABLE`` clear, once 0, stays 0 until
``ENABLE`` is set or the channel is reset, that a
data error or a corrected frame never finds its queue full and that every
AXI error, and every data error that meets none, is logged in the next cycle. In the mover they check that the registered
source ``ready`` matches the entry being filled in every cycle, that at most
one sink is offered a sample, that the spare stage is never full while the
main stage is empty, and that the drain of a frame ends with its ``last``
sample taken.