.. ===========================================================================
.. asrc.rst : sample-rate converter specification
.. ===========================================================================

Sample-Rate Converter
=====================

.. sectnum::

Design
------

``rdn_asrc`` (register window 9) converts sixteen channels of 24-bit audio
between two sample clocks that are asynchronous to each other. Each channel
has an input event source and an output event source. An event marks the
instant of one sample and carries a timestamp in core cycles. For every
output event the channel produces exactly one output sample, and for every
input event it takes exactly one input sample.

A channel tracks the ratio of its two event rates with a second-order
digital loop and from it places each output sample on the time axis of the
input samples (or, for downsampling, each input sample on the time axis of
the output samples). A degree-five Farrow interpolator with eight taps per
polynomial branch computes the samples. Two pipelined MAC lanes, shared by
all channels, do every multiplication of the interpolator. On loss of lock a
channel ramps its output to zero, acquires the new ratio and ramps back up.

The unit has these parts:

* sixteen input and output sample FIFOs of four entries, reached by the DMA
  through four group endpoints;
* the event capture, with four rate generators and the frame events of the
  four TDM ports, and a queue of two events per channel;
* the event processor, which runs the tracking loops and a shared divider
  and issues interpolation jobs;
* the job scheduler and the two MAC lanes;
* the sample buffer, one RAM behind the RAM wrapper holding 64 entries of
  47 bits per channel (40 data bits and seven check bits), used as input history
  by the direct form and as partial sums by the transposed form;
* the register window, the error source and the interrupt.

The arithmetic below is normative, because the converter is checked bit for
bit against a model written from this document. ``>>>`` is an arithmetic
(flooring) right shift of a signed value, ``mod`` wraps to the stated width,
and every product and sum is exact unless a width is stated.

Constants and formats
---------------------

The fixed design constants are listed below.

===============  =============  ======================================================
Name             Value          Meaning
===============  =============  ======================================================
``TAPS``         8              taps per polynomial branch
``DEGREE``       5              polynomial degree, six branches ``m`` = 0 to 5
``DELAY``        5              delay of the direct form, in input samples
``LAG``          10             emission lag of the transposed form, in output samples
``DEPTH``        64             sample buffer entries per channel
``FIFO``         4              entries of each input and output sample FIFO
``S_MIN``        2^30           smallest step (a ratio of 1/4)
``S_MAX``        0x1_0147_AE14  largest step of the transposed form, floor(1.005 x 2^32)
``S_MAX_DIR``    0x1_FFFF_FFFF  largest step of the direct form, 2^33 - 1
``EDGE``         18,000         core cycles in one period of 20 kHz at 360 MHz
``H_LOCK``       2^26           hysteresis of a locked direct-form channel, a step of 1/64
``UNITY``        32768          gain of one
===============  =============  ======================================================

The number formats are listed below.

===========  ===============  ==============================================
Quantity     Format           Meaning
===========  ===============  ==============================================
``x``        signed 24        sample, bits 31:8 of the endpoint word
``C[m][s]``  signed 28        coefficient, value ``C`` / 2^24
``pos``      unsigned 48      position, integer part in bits 47:32
``S``        unsigned 34      step, value ``S`` / 2^32
``e``        signed 48        phase error, units of 2^-32 sample
``gain``     unsigned 16      0 to ``UNITY``
timestamps   unsigned 32      core cycles, differences taken mod 2^32
counts       unsigned 16      event counts, mod 2^16
===========  ===============  ==============================================

The output word of a sample ``y`` is ``{y, 8'h00}`` with even parity.

Interpolation filter
--------------------

The filter is a continuous impulse response ``h(t)`` on ``-4 <= t < 4``
input samples, symmetric (``h(t) = h(-t)``), made of eight quintic pieces.
Piece ``s`` covers ``s - 4 <= t < s - 3`` and is

``h(s - 4 + mu) = sum over m of C[m][s] x mu^m``, for ``0 <= mu < 1``.

The 48 coefficients are a generated constant table, ``rdn_asrc_coef``,
written by ``scripts/asrc_coef.py`` together with its design report. The
pieces sum to one at every ``mu`` (a constant input passes unchanged) and
the response is designed for a THD+N below -115 dB on a 1 kHz tone
converted from 44.1 kHz to 48 kHz. Every ``|C|`` is below 2^27 and, for
every branch ``m``, the sum of ``|C[m][s]|`` over ``s`` is below 2^31.

Filter forms
------------

A channel uses one of two forms, chosen when it acquires.

* The direct form (``FORM`` = 0) serves upsampling, and downsampling by
  ratios close enough to one that no alias of the input band lands inside
  20 kHz. Input events are the reference events and output events the
  driving events. The loop gives, for each output sample, its position on
  the input sample axis, and the output is interpolated from the input
  history. The filter's stopband follows the input rate.
* The transposed form (``FORM`` = 1) serves the other downsampling ratios.
  Output events are the reference events and input events the driving
  events. The loop gives, for each input sample, its position on the
  output sample axis. Each input sample is spread into the partial sums of
  the eight output samples around it, so the cutoff follows the output
  rate.

With the rates ``f_in`` and ``f_out`` of a channel, the direct form is
chosen when ``f_out >= f_in``, or when ``f_out - f_in / 2`` is at least
20 kHz, and the transposed form otherwise. The second condition keeps
every alias of the input band (up to ``f_in / 2``) at or above 20 kHz. The
rule is evaluated on the two event periods in core cycles, with 20 kHz
taken as one period of ``EDGE`` cycles (section `Acquisition`_). A 48 kHz
input therefore uses the direct form down to an output of 44 kHz, and a
96 kHz or 192 kHz input converted to 48 kHz uses the transposed form.

The step ``S`` is the reference samples per driving sample. It lies
between 1/4 and 1 in the transposed form, and between 1/4 and 2 in the
direct form, while the ratio is inside the rated range.

The form is chosen while a channel is muted for acquisition. A locked
channel keeps its form while its step stays inside the band of its form
listed below, so a playing channel never switches form. A channel in the
direct form must also keep its step below the locked threshold of section
`Lock detection`_, which is the form threshold moved by a hysteresis. It
does not lock past that threshold, and it is muted when it drifts past it
while locked. A direct form chosen on a period measured over a lost event
therefore holds only until the loop has settled on the true ratio, unless
that ratio lies within the hysteresis, where a locked channel keeps the
direct form as well. The transposed form is kept at every step of its band,
because its cutoff follows the output rate and no alias lands in the audio
band.

==========  =====================================  ===========================
Form        Band of the step ``S``                 Ratio ``f_out / f_in``
==========  =====================================  ===========================
direct      ``S_MIN`` to ``S_MAX_DIR``             above 1/2, up to 4
transposed  ``S_MIN`` to ``S_MAX``                 1/4 up to 1.005
==========  =====================================  ===========================

The two bands overlap between a ratio of 1/2 and 1.005, which holds the
threshold at every input rate, and the upper limit of the transposed band
covers the tolerance of two nominally equal crystals. A step outside the
band of the channel's form is handled as a rate change: the channel ramps
to mute, acquires again, chooses its form by the rule above and ramps back
up. The transposed form must not be switched while playing, because it
holds partial sums from earlier inputs and would start empty.

Channel states
--------------

A channel is in one of the states below. ``CH_STATUS.STATE`` reads the
code.

====  =======  ==============================================================
Code  State    Behaviour
====  =======  ==============================================================
0     WAIT     measuring the two event periods; output samples are zero
1     ACQ      loop at acquisition gains; output samples are zero
2     LOCKED   loop at tracking gains; gain ramps up to ``UNITY``
3     MUTE     loop at acquisition gains; gain ramps down, then WAIT
4     HOLD     input events lost; position held; gain ramps down, then WAIT
====  =======  ==============================================================

A disabled channel, or one in reset, processes no event. Enabling a channel,
and leaving channel reset while enabled, clears its sample buffer entries,
its counts ``in_cnt`` and ``out_cnt``, its FIFOs and its gain, and enters
WAIT. This register clearing takes at least 64 cycles, and ``CH_CTRL.RESET``
reads 1 until it ends. The channel's FIFOs are empty in the cycle in which
the write is acknowledged, and the channel is active at the group endpoints
from that cycle on (section `Sample FIFOs and group endpoints`_). It
therefore takes every sample of an input frame that the endpoint accepts
from that cycle, also while it clears, and its position of a frame accepted
before that cycle is discarded. Every entry into WAIT clears the channel's
64 sample buffer entries to zero with zero check bits, sets ``gain`` to
zero, and forgets the events seen so far for period measurement. An event
of a channel whose clearing has not finished waits for it.

Events
------

Sources
~~~~~~~

``CH_CTRL.IN_SRC`` and ``CH_CTRL.OUT_SRC`` select the event source of a
channel: 0 to 3 are the frame events of TDM ports 0 to 3, and 4 to 7 are
rate generators 0 to 3. A port's event carries the port's frame timestamp.
Rate generator ``g`` runs while ``ASRC_CTRL.GEN_EN[g]`` is set. On enable it
sets its next event time to the core cycle count plus ``GEN_PERIOD[g]`` /
256, kept with eight fractional bits, and each time the cycle count equals
the integer part it sends an event stamped with that count and adds the
current ``GEN_PERIOD[g]`` / 256 to the next time. Periods below 1,024
cycles are not supported.

The cycle count is zero in the first cycle after the converter's ``rst_n``
is released and adds one every cycle. That ``rst_n`` is the output of the
core-domain reset synchronizer, which rises two cycles after the top-level
``rst_n``. The ports' frame timestamps count from the same cycle. A write of
``ASRC_CTRL`` takes effect in the cycle in which the converter acknowledges
it on the register bus. A generator enabled by the write reads the count of
that cycle for its first event time. A generator disabled by the write
still sends an event whose time equals the count of that cycle, and none
after it.

An event reaches the converter in the cycle in which a port's frame event
is asserted at the converter's input, or, for a generator, in the cycle in
which the count equals the event's time.

Order and queue
~~~~~~~~~~~~~~~

Each channel queues up to two events in the order they reach the
converter. An input event and an output event that reach it in the same
cycle are queued input first. Events of one channel are processed in queue
order, each completely before the next. Timestamps enter only the
arithmetic, never the order.

An input event is given its sample when it reaches the converter. It takes
the oldest sample of the channel's input FIFO that no earlier input event
of the channel has taken, counting every sample that the group endpoint
accepted in or before the event's arrival cycle. An input event that finds
no such sample takes none, even if a sample arrives before the event is
processed. The first input event of a channel that leaves reset while its
group runs follows the same rule, so it finds its FIFO empty exactly when
no sample of the channel was accepted from the acknowledge cycle of the
write up to its own arrival cycle.

An event that finds the queue full is dropped, takes no sample and sets
``EVT_OVF``. The next event of the channel that is queued after a drop is
marked. Because a dropped event leaves the counts, timestamps and samples
of the channel out of step, a marked event enters WAIT before it is
processed further (section `Processing an event`_), so the channel's later
samples are zero until it has locked again.

Processing an event
~~~~~~~~~~~~~~~~~~~

Each channel keeps the timestamps of its last two input events (``in_t0``,
``in_t1``) and output events (``out_t0``, ``out_t1``), and the counts
``in_cnt`` and ``out_cnt``.

An input event with timestamp ``t`` takes these steps in order:

#. pop the sample ``x`` that the event was given from the channel's input
   FIFO (zero, with ``IN_UNF`` set, if it was given none; zero, with an
   uncorrectable error logged, if the popped entry is uncorrectable, see
   section `Storage protection`_);
#. set ``k = in_cnt``, shift ``t`` into ``in_t0``/``in_t1`` and add one to
   ``in_cnt``;
#. if the event is marked after a drop, enter WAIT at once as for lost
   output events (section `Loss of events`_), without setting ``LOSS``;
   otherwise, in ACQ, LOCKED, MUTE and HOLD, check for lost output events,
   which can enter WAIT;
#. in the direct form, or in WAIT, write ``x`` sign-extended to 40 bits into
   buffer entry ``k mod 64``;
#. in the transposed form in ACQ, LOCKED and MUTE, run the loop (section
   `Loop`_) and spread ``x`` (section `Transposed form`_);
#. in WAIT, count the event and try the form choice (section
   `Acquisition`_).

An output event with timestamp ``t`` takes these steps in order:

#. set ``c = out_cnt``, shift ``t`` into ``out_t0``/``out_t1`` and add one to
   ``out_cnt``;
#. if the event is marked after a drop, enter WAIT (its sample is zero and
   the buffer is cleared after the event); otherwise, in ACQ, LOCKED and
   MUTE, check for lost input events, which can enter HOLD;
#. in the direct form in ACQ, LOCKED and MUTE, run the loop and its lock
   detection, which can change the state;
#. find the sample ``y``: zero in WAIT; otherwise, in the direct form, the
   interpolation at ``pos`` (section `Direct form`_), and in the transposed
   form the emission of entry ``c - LAG``;
#. step the gain (section `Gain ramp`_) and push ``(y x gain) >>> 15`` into
   the output FIFO (dropped, with ``OUT_OVF`` set, if the FIFO is full);
#. in WAIT, count the event and try the form choice.

Acquisition
-----------

In WAIT a channel counts the input and output events it has seen since it
entered WAIT. Once it has seen at least two of each, at the end of every
event it computes ``Tin = in_t1 - in_t0`` and ``Tout = out_t1 - out_t0``
and chooses:

* ``FORM`` = 0 and ``S0 = floor(Tout x 2^24 / Tin)`` when ``Tout <= Tin``;
* otherwise, with ``R0 = floor(Tin x 2^24 / Tout)``, ``FORM`` = 0 and
  ``S0 = floor(Tout x 2^24 / Tin)`` when ``R0 > 2^23`` and ``Tin x 2^24 <=
  (R0 - 2^23) x EDGE``;
* ``FORM`` = 1 and ``S0 = R0`` otherwise.

The second case is the condition ``f_out - f_in / 2 >= 20 kHz`` of section
`Filter forms`_, written as ``(R0 / 2^24 - 1/2) / Tin >= 1 / EDGE``.

If ``S0 < 2^22`` the ratio is outside the rated range: ``RANGE`` is set and
the channel stays in WAIT with its ``FORM`` unchanged. Otherwise it sets ``S = S0 x 2^8``, clears its
lock count, marks the position as not yet valid and enters ACQ. A channel
that enters ACQ in the transposed form clears its sample buffer entries
first (they held input history) and sets ``last_emit = (out_cnt - LAG -
1) mod 2^16``.

Loop
----

Phase detector
~~~~~~~~~~~~~~

At a driving event with timestamp ``t``, let ``r0``, ``r1`` be the last two
reference timestamps and ``rc`` the reference count. Then

* ``period = r1 - r0`` and ``dt = t - r1``;
* ``frac = floor(dt x 2^24 / period)``, below 2^25;
* ``m = (((rc - 1) mod 2^16) x 2^32 + frac x 2^8) mod 2^48``, the measured
  position of the event on the reference axis;
* ``target = (m - DELAY x 2^32) mod 2^48``.

Update
~~~~~~

At the first driving event in ACQ the loop sets ``pos = target`` and ``e =
0``. At every later driving event in ACQ, LOCKED and MUTE it runs, with the
gains ``kp`` and ``ki`` of ``GAIN_CFG`` (the acquisition pair in ACQ and
MUTE, the tracking pair in LOCKED):

#. ``pred = (pos + S) mod 2^48``;
#. ``e = target - pred``, as a signed 48-bit value;
#. ``S = (S + (e >>> ki)) mod 2^34``;
#. ``pos = (pred + (e >>> kp)) mod 2^48``.

In HOLD the loop does not run and ``pos`` is kept.

Lock detection
~~~~~~~~~~~~~~

After an update (not after the first event of ACQ), with ``|e|`` the
magnitude of ``e``:

* in ACQ, a step outside the band of the form (``S_MIN`` to ``S_MAX_DIR``
  in the direct form, ``S_MIN`` to ``S_MAX`` in the transposed form) sets
  ``RANGE`` and returns to WAIT; otherwise ``|e| < 2^(32 - LOCK_SH)`` adds
  one to the lock count and any other error clears it, and the count
  reaching ``LOCK_COUNT`` enters LOCKED and sets ``LOCK``, except in the
  direct form with a step past the locked threshold, where the channel
  sets ``RANGE`` and returns to WAIT exactly as for a step outside the band;
* in LOCKED, ``|e| >= 2^(32 - UNLOCK_SH)``, a step outside the band of
  the form, or, in the direct form, a step past the locked threshold enters
  MUTE, sets ``UNLOCK`` and counts an unlock.

The step is past the locked threshold when the form rule, applied to the
step less ``H_LOCK``, would choose the transposed form. With ``S' = S -
H_LOCK`` and ``Tout = out_t1 - out_t0`` after this event's timestamp was
shifted in, that is when ``S' > 2^32`` and ``(2^33 - S') x EDGE < Tout x
2^33``. Because the step of the direct form is ``Tout / Tin``, these are the
conditions ``f_out >= f_in`` and ``f_out - f_in / 2 >= 20 kHz`` of section
`Filter forms`_ both failing for a step of ``S'``. The hysteresis keeps the
period jitter of a channel acquired just above the threshold from muting it,
and it keeps a pair of nominally equal rates at 40 kHz or below, where the
threshold is a ratio of one, locked while its ratio drifts across one. At a
48 kHz input a locked direct-form channel is muted once its output falls
below about 43.66 kHz, and at an output of 40 kHz or below once its step
passes ``2^32 + H_LOCK``.

A ``LOCK_COUNT`` of zero stands for 256 consecutive driving events.

Loss of events
~~~~~~~~~~~~~~

At an output event with timestamp ``t``, ``t - in_t1 >= 2 x (in_t1 -
in_t0)`` means the input events are lost: the channel enters HOLD and sets
``LOSS``, and the event goes on as in HOLD. At an input event, ``t - out_t1
>= 2 x (out_t1 - out_t0)`` means the output events are lost: the channel
enters WAIT at once (clearing its buffer) and sets ``LOSS``, and the event
goes on as in WAIT, so its sample becomes the first of the new history.
With these checks made first, the phase detector never finds ``dt >= 2 x
period``.

Direct form
-----------

At an output event in ACQ, LOCKED, MUTE and HOLD, after the loop, the
output is interpolated at ``pos``. With ``n = pos[47:32]`` and ``M = pos[31:8]``, tap ``i`` (0 to 7)
reads buffer entry ``(n - 3 + i) mod 64`` as ``x_i`` and uses piece
``s = 7 - i``:

#. ``A_m = sum over i of C[m][7 - i] x x_i``, for ``m`` = 0 to 5;
#. ``v_m = A_m >>> 18``, a signed 40-bit value;
#. ``t = v_5``, then ``t = v_m + ((t x M) >>> 24)`` for ``m`` = 4 down to 0,
   each ``t`` a signed 40-bit value;
#. ``y = sat24((t + 32) >>> 6)``, saturated to the signed 24-bit range.

If any of the eight entries is uncorrectable, ``y`` is zero and one
uncorrectable error is logged, with the entry of the lowest failing tap
``i`` that is not marked (section `Storage protection`_). At a
reference (input) event the direct form only writes the history.

Transposed form
---------------

At a driving (input) event in ACQ, LOCKED and MUTE, after the loop, the
input ``x`` is spread at ``q = pos``. With ``J = q[47:32]`` and ``N =
q[31:8]``:

#. ``u_0 = x x 2^6``, then ``u_m = (u_(m-1) x N) >>> 24`` for ``m`` = 1 to 5;
#. for each ``i`` from 0 to 7, with ``j = (J - 3 + i) mod 2^16`` and
   ``B_i = sum over m of C[m][7 - i] x u_m``, the value ``B_i >>> 24`` is
   added (mod 2^40) to buffer entry ``j mod 64`` when ``(j - last_emit) mod
   2^16`` is between 1 and 63, and is discarded otherwise.

An entry that was uncorrectable when read for the addition is written back
marked as known-bad, so the error reaches the output. The spread logs the
error before that write, unless the entry was marked already.

At a reference (output) event with index ``c`` in ACQ, LOCKED, MUTE and
HOLD, entry ``j = (c - LAG) mod 2^16`` is emitted: the channel reads entry
``j mod 64`` as ``P``, writes zero back to it, sets ``last_emit = j`` and
computes

``y = sat24((((P x (S >>> 8)) >>> 24) + 32) >>> 6)``.

If ``P`` is uncorrectable, ``y`` is zero, and an uncorrectable error is
logged unless ``P`` is marked.

Gain ramp
---------

At every output event the gain is stepped by ``RAMP_CFG.STEP``: set to zero
in WAIT and ACQ, raised towards ``UNITY`` in LOCKED, and lowered towards
zero in MUTE and HOLD, where a gain that reaches zero enters WAIT after the
sample is pushed. The sample pushed uses the gain after the step. A ramp
from ``UNITY`` to zero therefore lasts ``ceil(32768 / STEP)`` output
samples, 128 with the reset value.

Sample FIFOs and group endpoints
--------------------------------

Channels are served by the DMA in groups of four. Group ``g`` (0 to 3) holds
channels ``4g`` to ``4g + 3`` and is DMA endpoint ``4 + g`` in both
directions. A group frame has four samples, channel ``4g + i`` at position
``i``, with ``last`` on the fourth.

A channel is active when it is enabled and not in reset, from the cycle
in which the write of ``CH_CTRL`` that enables it or releases its reset is
acknowledged, including the register clearing that follows (section
`Channel states`_).

* Input (DMA sink ``4 + g``): ``ready`` is high, for a whole frame, when
  the group has an active channel and every active channel of the group
  has a free entry in its input FIFO. A group without an active channel
  holds ``ready`` low and raises ``closed`` in the next cycle, and lowers
  ``closed`` in the cycle after a channel of the group becomes active. The
  DMA therefore issues no TX job to the group while it has no active
  channel, and a frame in progress when the last active channel leaves is
  withdrawn and dropped by the DMA. The group's next frame starts at
  position 0. Each sample is
  pushed with its check bits into the FIFO of an active channel, marked as
  known-bad if its endpoint parity fails (section `Storage protection`_),
  and is discarded for any other channel, so a channel that is not active
  accepts no sample. The input positions are
  taken one a cycle, and each is pushed or discarded by the activity of
  its channel in the cycle in which the endpoint accepts it.
* Output (DMA source ``4 + g``): a frame is offered when the group has an
  active channel and every active channel of the group has a sample in its
  output FIFO. The channels active in that cycle are the channels that the
  frame carries. The positions are put on offer one at a time, and a
  channel that the frame carries and that has stayed active since the
  frame was offered has its head sample put on offer and popped when the
  DMA takes the position. Every other position carries zero with good
  parity and pops nothing, also for a channel enabled while the frame is
  in progress. A popped entry that is uncorrectable is sent as zero with
  good parity, and an uncorrectable error is logged.

A write of ``CH_CTRL`` takes effect in the cycle in which the converter
acknowledges it. Disabling a channel or putting it in reset empties its
FIFOs, and from that cycle its positions not yet on offer carry zero with
good parity. A position already on offer keeps the payload offered
(``data``, ``par`` and ``last``) until the DMA takes it, as the handshake
of every unit interface requires. Taking it pops nothing and logs no
error, also when the channel has been released from reset or
enabled again by then.

Storage protection
------------------

Every entry of the sample buffer and of the sample FIFOs carries seven
check bits of the Hsiao SECDED code of ``rdn_secded7_enc``, over 40 data
bits in the sample buffer, the 32-bit endpoint word in an input FIFO and
the 24-bit sample in an output FIFO. The check bits are written with the
data and decoded where the entry is read. The decode results are handled
as listed below.

=========================  =============================  ================
Decode result              Data used                      Logged as
=========================  =============================  ================
no error                   as stored                      nothing
one flipped bit            corrected                      correctable
two flipped bits, marked   zero (see below)               uncorrectable
entry, other syndromes
=========================  =============================  ================

A known-bad value is stored marked, with its seven check bits inverted
(XOR ``0x7F``). An input word whose endpoint parity fails is stored marked,
and so is a partial sum that a spread read as uncorrectable. A marked entry
decodes with syndrome ``0x7F``, which is no column of the code. One more
flipped bit gives a syndrome of weight 2, 4 or 6, never the weight 1, 3 or
5 of a correctable error, so a marked entry stays uncorrectable. A mask of
weight 2 would lose the mark when one of its two bits flips, because the
syndrome left would be that of a single check-bit error.

An uncorrectable entry is contained as follows. An output job that reads
one in the sample buffer pushes zero, and a spread writes it back marked.
An input FIFO entry gives the input sample zero. An output FIFO entry is
sent as zero with good parity.

In the sample buffer a mark means that the error has been logged, so each
uncorrectable partial sum is logged exactly once. A spread logs every
uncorrectable tap that it writes back and that is not marked, in tap order,
each before the write that marks it. The error is therefore logged also
when the channel enters WAIT, or is disabled or reset, before the entry is
emitted. An uncorrectable tap outside the spread window is neither written
nor logged, and the spread that next writes that entry logs it. An output
job logs one error at most, its lowest uncorrectable tap that is not
marked, or else its lowest corrected tap. A marked tap gives the output
zero and is not logged again.

A corrected entry keeps its flipped bit in storage until it is written
again. A history entry is read by up to eight output jobs, and each of them
logs the error. A spread writes its partial sums back with new check bits,
which removes the flip, and logs its lowest corrected tap after its
writes.

Errors and interrupt
--------------------

Both classes are logged on error source 13 (``ASRC``). An uncorrectable
error is logged with the storage code below as syndrome and the address
``channel x 256 + entry``, counts in ``PAR_CNT`` and sets
``CH_STATUS.PAR_ERR``. A corrected error is logged as correctable with the
seven-bit code syndrome (bit 7 zero) and the address ``storage x 4096 +
channel x 256 + entry``. It changes neither ``PAR_CNT`` nor ``PAR_ERR``.
The entry is the buffer entry (0 to 63) or the FIFO slot (0 to 3).

=======  ====================================================
Storage  Where
=======  ====================================================
0x01     sample buffer entry (history or partial sum)
0x02     input FIFO entry
0x03     output FIFO entry
=======  ====================================================

The converter interrupt (source 20) pulses whenever a channel sets a
``CH_STATUS`` event bit that is enabled in its ``CH_IRQ_EN``.

MAC lanes and load
------------------

Each MAC lane multiplies a signed 40-bit operand by a signed 28-bit
operand and accumulates into 72 bits, one multiplication a cycle, with a
pipeline of fixed depth. The jobs and their multiplications are listed
below.

=============================  ===============  ============================
Job                            Multiplications  Event
=============================  ===============  ============================
direct output                  54               output event, direct form
transposed input               53               input event, transposed
transposed output              2                output event, transposed
=============================  ===============  ============================

The multiplications count the 48 branch products, the five Horner or
power steps, the scale by ``S`` and the gain. A job runs on one lane from
start to end. Jobs of one channel run in event order, and a channel's job
that uses the sample buffer does not start before the previous job of that
channel has written its results. At 16 channels with 96 kHz events on both
sides the direct form needs 16 x 96,000 x 54 multiplications a second,
about 11.5 % of the two lanes at 360 MHz. ``LANE_BUSY0``, ``LANE_BUSY1``
and ``CYCLES`` measure the load.

Latency
-------

An event is processed, and the sample of an output event pushed into the
output FIFO, within 1,000 core cycles after the event reaches the
converter, as long as no channel receives events closer than 2,000 cycles
apart and the lanes are loaded below one half.

Registers
---------

The registers of window 9 are listed in the Redondo-DSP Interface
Specification, section Converter window. The reset values give the loop
below.

==============  =====  ==========================================
Setting         Reset  Effect
==============  =====  ==========================================
``KP_ACQ``      2      acquisition bandwidth, about 32 samples
``KI_ACQ``      6
``KP_TRK``      7      tracking bandwidth, about 1,000 samples
``KI_TRK``      16
``LOCK_SH``     10     lock when ``|e|`` is below 2^-10 sample
``LOCK_COUNT``  64     consecutive driving events inside
``UNLOCK_SH``   4      unlock when ``|e|`` reaches 1/16 sample
``STEP``        256    ramp of 128 output samples
==============  =====  ==========================================

Targets
-------

The converter is measured on its own testbench, because the subsystem runs
too slowly for the thousands of samples a measurement needs. The targets
are listed below.

==============================================  ==========================
Figure                                          Requirement
==============================================  ==========================
THD+N, 1 kHz at -1 dBFS, 44.1 to 48 kHz,        below -115 dB
20 Hz to 20 kHz
THD+N, 1 kHz at -1 dBFS, 48 to 44.1 kHz,        below -115 dB
20 Hz to 20 kHz
Relock after a source-rate change, from the     within 4,096 output
first input at the new rate to lock declared    samples
MAC lane load, 16 channels at 96 kHz            at most half of two lanes
==============================================  ==========================

Microarchitecture
-----------------

The sections above are normative. The sections below describe the RTL in
``rtl/asrc``, which implements them. The unit is split into the modules
listed below.

======================  ==================================================
Module                  Contents
======================  ==================================================
``rdn_asrc``            top: wiring of the parts below
``rdn_asrc_regs``       register window, channel status and counters,
                        storage error log, interrupt
``rdn_asrc_events``     cycle count, rate generators, source stage and the
                        two-entry event queue of every channel
``rdn_asrc_proc``       event processor: the three parts below
``rdn_asrc_seq``        sequencer: working copy of one channel, event
                        sequence, loss and drop handling, lock decision,
                        buffer clearing and job issue
``rdn_asrc_track``      arithmetic of the processor: loop, shared divider,
                        form choice, input word decode and history code
``rdn_asrc_store``      per-channel state records, busy and clearing flags,
                        round-robin channel choice, register view
``rdn_asrc_acq``        form choice and acquisition step ``S0``
``rdn_asrc_div``        shared fraction divider, two quotient bits a cycle
``rdn_asrc_loop``       loop, loss-check and gain-ramp arithmetic of the
                        processor, with the registers of its steps
``rdn_asrc_sched``      job scheduler over the two lanes
``rdn_asrc_lane``       one MAC lane with its job sequencer (two instances)
``rdn_asrc_mac``        five-stage multiply-accumulate pipeline of a lane
``rdn_asrc_coef``       coefficient table, generated by
                        ``scripts/asrc_coef.py``
``rdn_asrc_buf``        sample buffer behind ``rdn_ram_1r1w`` and its port
                        arbiter
``rdn_asrc_fifo``       input and output sample FIFOs, group endpoints and
                        the output FIFO error queue
``rdn_asrc_add``        parallel-prefix adder used on every wide sum
======================  ==================================================

Event flow
~~~~~~~~~~

The frame events of the ports and the generator events are registered once
in a source stage and then routed, by ``IN_SRC`` and ``OUT_SRC``, into the
queue of every active channel. A channel that is disabled or in reset keeps
its queue empty.

Each queue entry carries two flags besides the kind and the timestamp. The
input FIFOs count, per channel, the samples already given to queued or
running input events. An input event is queued in the cycle after its
arrival, when the FIFO count holds every sample accepted up to the arrival
cycle, and it is marked as given a sample when the count exceeds the given
samples. The processor pops the FIFO only for an event marked so. The
second flag marks the first event queued after a drop on that channel.

The event processor serves one event at a time. The state store picks,
round robin, a channel that has a queued event or a pending buffer clear
and no job in flight. The processor copies the channel's record into
working registers, runs the steps
of section `Processing an event`_ over several cycles and writes the state
back in one cycle at the end. Because a channel is picked only when its
previous job has ended, the jobs of a channel run in event order and a
buffer write of the processor never overtakes a job of the same channel.
The divisions of the unit (the phase detector fraction, and ``R0`` and
``S0`` of the form choice) share one divider, which is started by the
processor or the form choice and gives 26 quotient bits in thirteen
cycles, of which the lowest is dropped. The form choice multiplies
``R0 - 2^23`` by ``EDGE`` / 16 = 1,125 as five shifted additions and
compares the result, shifted right by 20, with ``Tin``.
The locked threshold of the direct form is evaluated in the range step as
two terms, ``S > 2^32 + H_LOCK`` and ``1125 x S + Tout x 2^29 > 1125 x
(2^33 + H_LOCK)``, and the step is past it when both hold. The product
compare is made with its seven terms reduced by four carry-save levels and
one prefix carry chain, and ``Tout`` comes from the period register that
the check step loads at every event. The result is registered with the
range compare, so the lock decision adds no cycle.

An entry into WAIT marks the channel's buffer for clearing. The processor
clears the 64 entries at once when an input event finds the output events
lost, because the input sample is then written into the cleared history.
In every other case the clearing runs as a separate task of the processor
before the channel's next event, after the job of the event that entered
WAIT has ended. A register-initiated clearing (enable, or leaving channel
reset) also resets the counts, the gain and the state and keeps
``CH_CTRL.RESET`` reading 1 until it ends.

Event processor pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

The processor steps are listed below with their cycle counts. An output
event of a locked channel in the direct form takes about 31 cycles, and an
input event of that channel 7 cycles.

==================  =======  ==============================================
Step                Cycles   Work
==================  =======  ==============================================
pick, load          2        round-robin choice, state copy, queue pop
start, check        2        counts, timestamps, input FIFO pop, gap and
                             period of the other side, loss compare
loss, history       1 to 2   state change on loss, history write
detect              15       divider start and wait
target              1        measured position minus ``DELAY``
predict, error      2        ``pred`` and ``e``
shift, update       2        ``e >>> ki`` and ``e >>> kp`` registered, then
                             the step and position sums
range, lock         2        range and threshold compares registered, then
                             the lock state change
sample, job         1 to 3   gain step, job issue or direct push of zero
count, choose       3 to 42  WAIT only: one division, or below one a
                             division, the threshold product in five
                             additions and a second division
store               1        write-back, status events
==================  =======  ==============================================

Lane scheduler and lanes
~~~~~~~~~~~~~~~~~~~~~~~~

The processor offers one job at a time. The scheduler starts it on an idle
lane, alternating between the lanes when both are idle, and the processor
marks the channel busy until the lane reports the job done. A lane runs
one job from start to end and pushes the output sample of its job into the
channel's output FIFO itself.

The MAC pipeline of a lane has five stages, listed below. A lane issues
one multiplication a cycle. The branch products are streamed as their
taps arrive from the buffer. The Horner steps of the direct form and the
powers of ``N`` of the transposed form depend on the previous result, so
each is issued in the cycle that result leaves the accumulator, taken
straight from it, five cycles after the previous step.

=======  ===================================================================
Stage    Work
=======  ===================================================================
1        operand registers: the 40-bit and 28-bit operands, the preload
         and a result tag
2        six partial products of at most 15 by 15 bits, the 40-bit
         operand cut into three digits and the 28-bit one into two
3        one 44-bit row per digit of the 40-bit operand, prefix adders
4        the three rows through one carry-save level and a 72-bit prefix
         adder
5        accumulate: the product plus the accumulator, or plus the
         preload shifted left by 24 for the first product of a sum
=======  ===================================================================

The preload realizes the additions of the normative arithmetic without a
multiplication: a Horner step is ``(v_m x 2^24 + t x M) >>> 24`` and a
spread contribution is ``(entry x 2^24 + B_i) >>> 24``, which equal the
normative expressions exactly. The tag of the last product of a sum names
the register that takes the result (``v_m``, ``t``, ``u_m``, a tap, the
scaled emission or the output sample).

The cycle counts of the jobs are listed below.

=====================  ======  ==========================================
Job                    Cycles  Sequence
=====================  ======  ==========================================
direct output          about   8 tap reads streamed under 48 branch
                       89      products, 5 chained Horner steps, rounding,
                               gain, push
transposed input       about   5 chained powers with the 8 tap reads
                       90      under them, 48 branch products, up to 8
                               buffer writes
transposed output      about   1 read, zero write, scale, rounding, gain,
                       20      push
=====================  ======  ==========================================

RAM use
~~~~~~~

The sample buffer is one ``rdn_ram_1r1w`` of 1,024 words of 47 bits, the
64 entries of channel ``c`` at addresses ``64c`` to ``64c + 63``. The
wrapper maps it onto eight register-file macros of 128 words by 64 bits, as
it did for 41 bits. The 32 by 46 macro cannot hold a 47-bit word in one
tile, and it was not the wrapper's choice at 41 bits either.
The read port serves the two lanes, lane 0 first. The write port serves
the processor first (history writes and clearing, never refused), then
lane 0, then lane 1. A lane waits for its grant. The read data is taken
into a read register in the cycle after the grant, and decoded from that
register into the lane's tap registers one cycle later, so the decoder adds
no logic after the RAM output. A direct-form job therefore takes one cycle
more than with parity, and its multiplications are unchanged. Reads and writes of one address in
one cycle cannot occur, because a channel's entries are used by one agent
at a time.

The sample FIFOs are flip-flops, four entries per channel and direction.
An input entry holds the 32-bit endpoint word and its check bits, and an
output entry the 24-bit sample and its check bits. The processor takes the
popped input entry into a register and decodes it in the following step.
An output entry is decoded as it is loaded into the group's offer register,
and the parity sent with it is the parity of the stored data bits, inverted
when a data bit was corrected. An output group offers the head of
each channel's FIFO from a register and pops it when the DMA takes the
sample. The register is loaded with zero for a position that carries no
sample, and it is never changed while it is on offer. A four-bit register
per group holds the channels that the frame in progress carries.

Choices left open by the arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL makes the choices below where the normative sections leave room.

* An output FIFO error of either class is logged when the DMA takes the
  sample. The errors of one group wait in a four-bit mask, and a new frame
  of that group is offered once the mask is empty.
* Errors that meet in one cycle are logged one per cycle, the input
  FIFO first, then lane 0, lane 1 and the output groups. A source whose
  error waits holds its work.
* ``CH_SAMPLES`` counts the samples that entered the output FIFO, not the
  dropped ones.
* ``CH_STATUS`` and ``CH_COUNT`` are kept through a channel reset.

Timing
~~~~~~

Every sum wider than about 32 bits goes through ``rdn_asrc_add``, a
Kogge-Stone adder, because the synthesis maps a plain ``+`` to a ripple
carry chain of about 60 ps a bit at the slow corner, so a 48-bit ripple
sum alone exceeds the 2,778 ps period. The loop update is split so that
each cycle holds one shift or one sum, and the range and threshold compares
are registered before the lock decision.

The last run of ``make synth`` of the whole design that included the
converter was made on the design with its storage code and its form choice
below one, before the group sinks were closed, the spread logged its
uncorrectable taps and the processor was split into its three modules. In
that run the converter met the 2,778 ps period at the slow corner with no
failing endpoint. Its worst path ran from the processor's event kind
register, which drives 77 loads, through the 32-bit period subtraction of
the loss check into the loop's period register, with a logic depth of 48
and a slack of +153.6 ps. The path from the input channel select to the
input head, which misses the period in the FIFO unit alone, had a slack
of +1,292 ps in that run, because there it starts at a register of the
processor.

With the check bits in place, the lane and the FIFO unit were synthesized
alone at the slow corner by ``make pnr UNIT=<unit> PNR_STEPS=synth``, beside
the same units of the design with parity. The lane has a worst slack of
+432 ps against +380 ps with parity, on the same path from the job base to
the buffer write request, because its decoder works from a register. The
FIFO unit misses the period by 358 ps against 429 ps with parity, on the
same combinational path from the input channel select to the input head,
which crosses the unit's boundary and is timed with half the period. The
processor unit could not be synthesized alone, because its state records
exceed the synthesis memory limit.

The lane now registers the spread window of its eight taps one cycle after
the job starts, from the job's base and last emission, so the window
subtractions feed neither the buffer write request nor the error log of a
spread. With that register and the spread's own error log, the lane alone
has a worst slack of +365.9 ps at the slow corner (``make pnr
UNIT=asrc_lane PNR_STEPS=synth``). That step reports the slack only, so
the path is not named here.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured on the design as committed. The lane load
and latency come from the smoke testbench with sixteen channels in the
direct form at 96 kHz on both sides, all driven by the same two rate
generators, so that their events arrive in the same cycle. The THD+N
figures were computed from the samples that the converter delivered in the
THD+N testbench of ``make asrc-measure``, which also compares every sample
with the bit-exact model. The run was completed, with every sample equal
to the model.

==============================================  ============  =====================================
Figure                                          Value         Measured by
==============================================  ============  =====================================
MAC lane load, 16 channels at 96 kHz            11.52 %       ``make sim TB=asrc/tb_asrc_smoke``
(both lanes, of two lanes)
Latency, output event to sample pushed,         894 cycles    ``make sim4 TB=asrc/tb_asrc_smoke``
16 channels with simultaneous events
Relock after a source-rate change (input        195 output    ``make sim TB=asrc/tb_asrc_smoke``
period 1,100 to 1,320 cycles, output period     samples
2,200 cycles, direct form), from the change
to ``LOCK``
THD+N, 1 kHz at -1 dBFS, 44.1 to 48 kHz,        -131.8 dB     ``make asrc-measure``
20 Hz to 20 kHz
THD+N, 1 kHz at -1 dBFS, 48 to 44.1 kHz         -132.6 dB     ``make asrc-measure``
(direct form), 20 Hz to 20 kHz
THD+N, 10 kHz at -1 dBFS, 44.1 to 48 kHz        -51.7 dB      ``make asrc-measure``
THD+N, 19 kHz at -1 dBFS, 44.1 to 48 kHz        -26.5 dB      ``make asrc-measure``
THD+N, 10 kHz at -1 dBFS, 48 to 44.1 kHz        -52.9 dB      ``make asrc-measure``
THD+N, 19 kHz at -1 dBFS, 48 to 44.1 kHz        -17.9 dB      ``make asrc-measure``
THD+N, double-precision conversion with the     -145.1 dB     ``scripts/asrc_coef.py``
coefficient table, 1 kHz at -1 dBFS,
44.1 to 48 kHz, 20 Hz to 20 kHz
==============================================  ============  =====================================

The 10 kHz and 19 kHz figures have no target. Their images lie outside the
narrow stopbands of the eight-tap filter, and the 19 kHz tone is also
attenuated in the passband (-4.6 dBFS delivered for -1 dBFS in). The 1 kHz
figures from 96 and 192 kHz to 48 kHz (transposed form) were not measured
on the design as committed.
