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
the output samples). A degree-five Farrow interpolator with twelve taps per
polynomial branch computes the samples at twice the input rate, from a
history that a 2x half-band interpolator fills, or at twice the output rate,
into partial sums that a 2x half-band decimator reduces. Two pipelined MAC
lanes, shared by all channels, do every multiplication of both filters. On
loss of lock a channel ramps its output to zero, acquires the new ratio and
ramps back up.

The unit has these parts:

* sixteen input and output sample FIFOs of four entries, reached by the DMA
  through four group endpoints;
* the event capture, with four rate generators and the frame events of the
  four TDM ports, and a queue of two events per channel;
* the event processor, which runs the tracking loops and a shared divider
  and issues interpolation jobs;
* the job scheduler and the two MAC lanes;
* the sample buffer, one RAM behind the RAM wrapper holding 64 entries of
  47 bits per channel (40 data bits and seven check bits), used as the
  history at twice the input rate by the direct form and as partial sums at
  twice the output rate by the transposed form;
* the half-band buffer, a second RAM of the same word with its own ports,
  holding 256 entries per channel, used as input history by the direct form
  and as decimator history by the transposed form;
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
``TAPS``         12             Farrow taps per polynomial branch
``DEGREE``       5              polynomial degree, six branches ``m`` = 0 to 5
``HB_TAPS``      80             taps of the computed half-band phase
``HB_MID``       39             tap of the computed phase that gives the other phase
``DELAY``        5              loop target offset, in reference samples
``LAG``          10             emission lag of the transposed form, in output samples
``DEPTH``        64             sample buffer entries per channel
``HB_DEPTH``     256            half-band buffer entries per channel
``FILL``         90             history fill needed to enter LOCKED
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
``C[m][s]``  signed 28        Farrow coefficient, value ``C`` / 2^24
``G[j]``     signed 28        half-band coefficient, value ``G`` / 2^26
``pos``      unsigned 48      position, integer part in bits 47:32
``S``        unsigned 34      step, value ``S`` / 2^32
``e``        signed 48        phase error, units of 2^-32 sample
``gain``     unsigned 16      0 to ``UNITY``
timestamps   unsigned 32      core cycles, differences taken mod 2^32
counts       unsigned 16      event counts, mod 2^16
===========  ===============  ==============================================

The output word of a sample ``y`` is ``{y, 8'h00}`` with even parity.

Filters
-------

Farrow kernel
~~~~~~~~~~~~~

The Farrow kernel is a continuous impulse response ``h(t)`` on ``-6 <= t <
6`` samples of the doubled rate, symmetric (``h(t) = h(-t)``), made of
twelve quintic pieces. Piece ``s`` covers ``s - 6 <= t < s - 5`` and is

``h(s - 6 + mu) = sum over m of C[m][s] x mu^m``, for ``0 <= mu < 1``.

The pieces sum to one at every ``mu`` (a constant input passes unchanged).
The kernel passes 0.2268 of the doubled rate (20 kHz at 88.2 kHz) and
places its images of that band, around every multiple of the doubled rate,
at least 114 dB down. Every ``|C|`` is below 2^27 and, for every branch
``m``, the sum of ``|C[m][s]|`` over ``s`` is below 2^31.

Half-band filter
~~~~~~~~~~~~~~~~

The half-band filter has 159 taps at the doubled rate. As an interpolator
by two it has one computed phase of 80 taps and one phase that is its
centre tap alone, a copy of the input 39 samples back. The computed phase
has the symmetric taps ``g_j = G[min(j, 79 - j)]`` for ``j`` = 0 to 79.
The filter passes 20/44.1 of the base rate and stops from 24.1/44.1 of it,
with a ripple and a stopband of -119 dB. It is longer than the 147 taps
that reach about 111 dB, because its images and ripple add to those of the
Farrow kernel in the THD+N of a 20 kHz tone. Used as a decimator by two,
it takes the same taps with half the gain.

The 40 values of ``G`` are listed below as the integers that
``rdn_asrc_hb_coef`` holds, of value ``G`` / 2^26. ``G[0]`` gives the outer
taps of the computed phase (``j`` = 0 and 79) and ``G[39]`` the two taps
next to the centre (``j`` = 39 and 40).

===  ==========  ===  ==========  ===  ==========  ===  ==========
j    G[j]        j    G[j]        j    G[j]        j    G[j]
===  ==========  ===  ==========  ===  ==========  ===  ==========
0    -192        10   -23225      20   -280394     30   -1650969
1    383         11   31561       21   341333      31   1963748
2    -754        12   -42201      22   -412853     32   -2351585
3    1349        13   55611       23   496502      33   2846718
4    -2262       14   -72317      24   -594109     34   -3504994
5    3608        15   92915       25   707889      35   4432179
6    -5534       16   -118067     26   -840587     36   -5855382
7    8221        17   148516      27   995706      37   8365862
8    -11885      18   -185086     28   -1177863    38   -14133056
9    16785       19   228701      29   1393333     39   42686756
===  ==========  ===  ==========  ===  ==========  ===  ==========

Tables
~~~~~~

Both coefficient sets are generated constant tables, written by
``scripts/asrc_coef.py`` together with its design report: ``rdn_asrc_coef``
holds ``C[m][s]`` (72 values) and ``rdn_asrc_hb_coef`` holds ``G[j]`` for
``j`` = 0 to 39. The generator's function ``coefficients()`` returns
``C`` as six lists (branches ``m``) of twelve integers (pieces ``s``), and
``halfband()`` returns ``G`` as one list of 40 integers. The tables in
``rtl/asrc`` are the normative values.

Filter forms
------------

A channel uses one of two forms, chosen when it acquires.

* The direct form (``FORM`` = 0) serves upsampling, and downsampling by
  ratios close enough to one that no alias of the input band lands inside
  20 kHz. Input events are the reference events and output events the
  driving events. The loop gives, for each output sample, its position on
  the input sample axis. Each input sample passes the half-band
  interpolator into a history at twice the input rate, and the output is
  interpolated from that history. The stopbands of both filters follow the
  input rate.
* The transposed form (``FORM`` = 1) serves the other downsampling ratios.
  Output events are the reference events and input events the driving
  events. The loop gives, for each input sample, its position on the
  output sample axis. Each input sample is spread into the twelve partial sums
  around it at twice the output rate, and the half-band decimator forms
  each output sample from the emitted sums, so the cutoff follows the
  output rate.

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
covers the tolerance of two nominally equal crystals.

The threshold, the hysteresis and the bands are unchanged by the half-band
stage. The half-band filter of the direct form passes the input band up to
its edge at 20/44.1 of the input rate, and its gain at half the input rate
is one half (-6 dB), so it does not stop the content of the input band
between 20 kHz and half the input rate. A direct-form channel locked
inside the hysteresis therefore still folds that content to
``f_out - f_in / 2`` and above, down to about 19.66 kHz at a 48 kHz input,
attenuated by at most about 6 dB. In the transposed form every alias is
taken by the decimator, whose stopband starts at 24.1/44.1 of the output
rate. A step outside the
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
and leaving channel reset while enabled, clears its sample buffer and
half-band buffer entries, its counts ``in_cnt`` and ``out_cnt``, its FIFOs
and its gain, and enters WAIT. This register clearing takes at least 64
cycles, and ``CH_CTRL.RESET`` reads 1 until it ends. The channel's FIFOs are empty in the cycle in which
the write is acknowledged, and the channel is active at the group endpoints
from that cycle on (section `Sample FIFOs and group endpoints`_). It
therefore takes every sample of an input frame that the endpoint accepts
from that cycle, also while it clears, and its position of a frame accepted
before that cycle is discarded. No output sample of an event that reached
the converter before the write enters the channel's output FIFO after it,
and the clearing ends after every buffer write of such an event and of its
job. Every entry into WAIT clears the channel's
64 sample buffer entries and 256 half-band buffer entries to zero with zero
check bits, sets the fill count ``fill`` and ``gain`` to zero, and forgets
the events seen so far for period measurement. Every clearing of the
buffers, also the one at an entry into ACQ in the transposed form, sets
``fill`` to zero. An event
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
``in_t1``) and output events (``out_t0``, ``out_t1``), the counts
``in_cnt`` and ``out_cnt``, and the fill count ``fill`` (0 to 127) of the
history written since the buffers were last cleared.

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
   half-band buffer entry ``k mod 128``, run the half-band interpolation of
   input ``k`` (section `Direct form`_) and add one to ``fill`` unless it is
   127;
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
   form the emission and decimation of index ``c - LAG`` (section
   `Transposed form`_), which adds one to ``fill`` unless it is 127;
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
that enters ACQ in the transposed form clears its sample buffer and
half-band buffer entries first (they held input history), which sets
``fill`` to zero, and sets ``last_emit = (2 x (out_cnt - LAG) - 1) mod
2^16``.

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
  sets ``RANGE`` and returns to WAIT exactly as for a step outside the band
  (whatever ``fill`` is), and otherwise except while ``fill`` is below
  ``FILL``, where the count is left one short of ``LOCK_COUNT`` (it is not
  changed) and the channel stays in ACQ;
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

The fill condition keeps the ramp-up from playing the start-up of the
filters. In the direct form ``fill`` counts the inputs written into the
cleared half-band history, and 90 of them cover the 80 taps of the
half-band and the twelve taps of the Farrow at the loop's delay. In the
transposed form it counts the emissions since the clearing at the entry
into ACQ, and 90 of them are ``LAG`` plus the 80 emitted even sums of the
decimator. A channel converting 48 kHz to 192 kHz therefore locks after
about 360 output samples at the earliest.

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

Half-band interpolation
~~~~~~~~~~~~~~~~~~~~~~~

After input ``k`` is written into half-band buffer entry ``k mod 128``, the
channel reads, for ``j`` = 0 to 79, the half-band entry ``(k - j) mod 128``
as ``w_j`` (the data bits, a signed 40-bit value) and computes

#. ``a = sum over j of g_j x w_j``;
#. ``even = a >>> 20``, a signed 40-bit value (``mod 2^40``);
#. ``odd = w_39 x 2^6``, a signed 40-bit value (``mod 2^40``).

It writes ``even`` into sample buffer entry ``(2k) mod 64`` and ``odd``
into entry ``(2k + 1) mod 64``. The history at twice the input rate thus
holds sample ``n`` of the doubled rate in entry ``n mod 64``, with six
fractional bits, where ``n = 2k`` is the computed phase of input ``k`` and
``n = 2k + 1`` is input ``k - 39``. The indices ``n`` are taken mod
2^16.

Interpolation
~~~~~~~~~~~~~

At an output event in ACQ, LOCKED, MUTE and HOLD, after the loop, the
output is interpolated at ``p = (2 x pos) mod 2^48``, the position on the
axis of the doubled rate. With ``n = p[47:32]`` and ``M = p[31:8]``, tap
``i`` (0 to 11) reads sample buffer entry ``(n - 5 + i) mod 64`` as
``x_i`` and uses piece ``s = 11 - i``:

#. ``A_m = sum over i of C[m][11 - i] x x_i``, for ``m`` = 0 to 5;
#. ``v_m = A_m >>> 24``, a signed 40-bit value;
#. ``t = v_5``, then ``t = v_m + ((t x M) >>> 24)`` for ``m`` = 4 down to 0,
   each ``t`` a signed 40-bit value;
#. ``y = sat24((t + 32) >>> 6)``, saturated to the signed 24-bit range.

If any of the twelve entries is uncorrectable, ``y`` is zero (section
`Storage protection`_). At a reference (input) event the direct form only
writes the history and runs the half-band interpolation.

Transposed form
---------------

Spread
~~~~~~

At a driving (input) event in ACQ, LOCKED and MUTE, after the loop, the
input ``x`` is spread at ``q = (2 x pos) mod 2^48``, its position on the
axis of twice the output rate. With ``J = q[47:32]`` and ``N = q[31:8]``:

#. ``u_0 = x x 2^6``, then ``u_m = (u_(m-1) x N) >>> 24`` for ``m`` = 1 to 5;
#. for each ``i`` from 0 to 11, with ``j = (J - 5 + i) mod 2^16`` and
   ``B_i = sum over m of C[m][11 - i] x u_m``, the value ``B_i >>> 24`` is
   added (mod 2^40) to sample buffer entry ``j mod 64`` when ``(j -
   last_emit) mod 2^16`` is between 1 and 63, and is discarded otherwise.

Emission and decimation
~~~~~~~~~~~~~~~~~~~~~~~

At a reference (output) event with index ``c`` in ACQ, LOCKED, MUTE and
HOLD, with ``r = (c - LAG) mod 2^16``, the sums of indices ``j_0 = (2r) mod
2^16`` and ``j_1 = (2r + 1) mod 2^16`` are emitted. For each, in that order,
the channel reads sample buffer entry ``j mod 64`` as ``P``, writes zero
back to it, and computes

``d = (P x (S >>> 8)) >>> 23``, a signed 40-bit value (``mod 2^40``).

The ``d`` of ``j_0`` is written into half-band buffer entry ``r mod 128``
and the ``d`` of ``j_1`` into entry ``128 + (r mod 128)``, and ``last_emit
= j_1``. The decimator then reads the half-band entries ``(r - j) mod 128``
as ``e_j`` for ``j`` = 0 to 79, and entry ``128 + ((r - 40) mod 128)`` as
``o``, and computes

#. ``z = (sum over j of g_j x e_j + o x 2^26) >>> 27``;
#. ``y = sat24((z + 32) >>> 6)``.

If any of the 81 entries read by the decimator is uncorrectable, ``y`` is
zero (section `Storage protection`_).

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

Every entry of the sample buffer, the half-band buffer and the sample
FIFOs carries seven check bits of the Hsiao SECDED code of
``rdn_secded7_enc``, over 40 data bits in the two buffers, the 32-bit
endpoint word in an input FIFO and the 24-bit sample in an output FIFO. The check bits are written with the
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
(XOR ``0x7F``). The data bits of an uncorrectable entry are never used, so
those of a marked entry are left open. An input word whose endpoint parity
fails is stored marked, and so is every buffer entry listed below. A marked
entry decodes with syndrome ``0x7F``, which is no column of the code. One
more flipped bit gives a syndrome of weight 2, 4 or 6, never the weight 1,
3 or 5 of a correctable error, so a marked entry stays uncorrectable. A
mask of weight 2 would lose the mark when one of its two bits flips,
because the syndrome left would be that of a single check-bit error.

An input FIFO entry that is uncorrectable gives the input sample zero. An
output FIFO entry is sent as zero with good parity.

Buffer entries
~~~~~~~~~~~~~~

In the two buffers a mark means that the error has been logged, so every
uncorrectable entry is logged once, by its first reader, and every sample
computed from it is marked in turn. The buffer reads of the converter are
grouped in the jobs below, whose taps are numbered in the order given.

=====================  ============================  ==========================
Job                    Taps                          Result of an uncorrectable
                                                     tap
=====================  ============================  ==========================
half-band              ``w_0`` to ``w_79``           ``even`` written marked;
interpolation                                        ``odd`` written marked when
                                                     ``w_39`` is uncorrectable
direct output          ``x_0`` to ``x_11``           ``y`` is zero
spread                 entries ``j`` of ``i`` = 0    the sum written back marked
                       to 11
emission and           ``P`` of ``j_0``, ``P`` of    ``d`` written marked; ``y``
decimation             ``j_1``, ``e_0`` to           is zero when a decimator
                       ``e_79``, ``o``               tap is uncorrectable
=====================  ============================  ==========================

Every job logs each uncorrectable tap that is not marked, in tap order, and
writes it back marked right after its log. The exceptions are the spread,
which writes back only the taps inside its window (section `Transposed
form`_) and neither logs nor writes an uncorrectable tap outside it, and
the emission, which writes zero with good check bits to its two sums as
always, after the log. A marked tap is never logged again. A tap with one
flipped bit is used corrected and written back corrected with new check
bits, and the job logs its first corrected tap once, as correctable, after
all its writes. A tap written back corrected by the half-band
interpolation, the direct output or the decimator is written right after
it is read, ahead of the job's later taps, and a spread writes all its
taps inside the window with new check bits anyway.

Within one job the writes come in the order of the table: the write-backs
of the taps in tap order, then the results. The log of a job reaching a
channel that has entered WAIT, or that was disabled or reset, is still
made.

A marked entry therefore mutes every output that it reaches, without a
further log. An uncorrectable half-band history entry of input ``k``
marks the computed samples of inputs ``k`` to ``k + 79`` and the copied
sample of input ``k + 39``, that is 159 samples of the doubled rate, and
every output whose twelve taps reach one of them is zero: the outputs of
about 85 input periods. An uncorrectable sample of the doubled rate mutes
the outputs whose taps reach it, about six input periods. In the
transposed form an uncorrectable partial sum marks its emitted ``d``. A
marked even sum (entry ``r mod 128``) mutes the 80 outputs of emission
indices ``r`` to ``r + 79``, and a marked odd sum (entry ``128 + (r mod
128)``) the one output of index ``r + 40``.

Errors and interrupt
--------------------

Both classes are logged on error source 13 (``ASRC``). An uncorrectable
error is logged with the storage code below as syndrome and the address
``channel x 256 + entry``, counts in ``PAR_CNT`` and sets
``CH_STATUS.PAR_ERR``. A corrected error is logged as correctable with the
seven-bit code syndrome (bit 7 zero) and the address ``storage x 4096 +
channel x 256 + entry``. It changes neither ``PAR_CNT`` nor ``PAR_ERR``.
The entry is the sample buffer entry (0 to 63), the half-band buffer entry
(0 to 255) or the FIFO slot (0 to 3).

=======  ====================================================
Storage  Where
=======  ====================================================
0x01     sample buffer entry (history at the doubled rate or partial sum)
0x02     input FIFO entry
0x03     output FIFO entry
0x04     half-band buffer entry (input history or decimator history)
=======  ====================================================

The converter interrupt (source 20) pulses whenever a channel sets a
``CH_STATUS`` event bit that is enabled in its ``CH_IRQ_EN``.

MAC lanes and load
------------------

Each MAC lane multiplies a signed 40-bit operand by a signed 28-bit
operand and accumulates into 72 bits, one multiplication a cycle, with a
pipeline of fixed depth. The jobs and their multiplications are listed
below.

=========================  ===============  =================================
Job                        Multiplications  Event
=========================  ===============  =================================
half-band interpolation    80               input event, direct form or WAIT
direct output              78               output event, direct form
spread                     77               input event, transposed form
emission and decimation    84               output event, transposed form
=========================  ===============  =================================

The multiplications count the 72 branch products, the five Horner or
power steps, the 80 half-band products and the centre tap of the
decimator, the two scales by ``S`` and the gain. A job runs on one lane
from start to end. Jobs of one channel run in event order, and a job of a
channel does not start before the previous job of that channel has
written its results.

At 16 channels with 96 kHz events on both sides the direct form needs 16 x
96,000 x 158 multiplications a second, 33.7 % of the two lanes at
360 MHz. Converting 192 kHz to 48 kHz on 16 channels in the transposed
form needs 16 x (192,000 x 77 + 48,000 x 84), 41.8 %. ``LANE_BUSY0``,
``LANE_BUSY1`` and ``CYCLES`` measure the load.

Buffer ports
------------

The sample buffer and the half-band buffer each have one read port and one
write port. The half-band taps are read from the half-band buffer only, so
the 80 reads of a half-band job or a decimation do not compete with the
Farrow reads of the other lane. The half-band buffer is built of four
banks of 64 entries per channel, and a clearing writes the same entry of
all four banks and of the sample buffer in one cycle, so it takes 64
cycles for both buffers.

Latency
-------

An event is processed, and the sample of an output event pushed into the
output FIFO, within 2,500 core cycles after the event reaches the
converter, as long as no channel receives two events of one side closer
than 2,500 cycles apart and the lanes are loaded below one half. The
bound covers 16 channels at 96 kHz on both sides with all events in one
cycle, whose half-band jobs take 16 x 80 reads of the half-band buffer.

Under that condition an event of a channel leaves its queue before the
next event of the same side arrives, so the queue holds at most one input
and one output event and its two entries are never exceeded. An input
sample is popped from its FIFO within 2,500 cycles of its event, and an
output sample is pushed within 2,500 cycles, both less than one sample
period at 96 kHz (3,750 cycles), so each side of a channel holds at most
one sample more than the DMA's own lead in its four-entry FIFO.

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
``KP_TRK``      8      tracking bandwidth, about 2,000 samples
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
THD+N, 1, 5, 10, 15, 19 and 20 kHz at -1 dBFS,  below -110 dB
44.1 to 48 kHz, 48 to 44.1 kHz and 48 to 48
kHz with a 100 ppm offset, 20 Hz to 20 kHz
THD+N, 1 kHz at -1 dBFS, 96, 192 to 48 kHz      below -110 dB
and 48 to 96, 192 kHz, 20 Hz to 20 kHz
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
``rdn_asrc``            top: wiring of the parts below, and the drop of
                        output pushes while a channel restarts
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
``rdn_asrc_lane``       one MAC lane with its job sequencer and repair
                        queue (two instances)
``rdn_asrc_mac``        five-stage multiply-accumulate pipeline of a lane
``rdn_asrc_coef``       Farrow coefficient table, generated by
                        ``scripts/asrc_coef.py``
``rdn_asrc_hb_coef``    half-band coefficient table, generated by
                        ``scripts/asrc_coef.py``
``rdn_asrc_buf``        sample buffer behind ``rdn_ram_1r1w`` and its port
                        arbiter
``rdn_asrc_hbuf``       half-band buffer, four banks behind
                        ``rdn_ram_1r1w``, and its port arbiter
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

An entry into WAIT marks the channel's buffers for clearing. The processor
clears them in 64 cycles, each writing one sample buffer entry and the same
entry of the four half-band banks. It clears at once when an input event
finds the output events lost, because the input sample is then written
into the cleared history.
In every other case the clearing runs as a separate task of the processor
before the channel's next event, after the job of the event that entered
WAIT has ended. A register-initiated clearing (enable, or leaving channel
reset) also resets the counts, the gain and the state and keeps
``CH_CTRL.RESET`` reading 1 until it ends.

The clearing task waits for the channel's job in flight, and the
processor finishes the event it holds before it starts another task, so
every buffer write of an event picked before the write lands ahead of the
clearing. The sample of such an event can still be pushed after the write,
by a lane or as the processor's zero in WAIT. The top therefore keeps a
flag per channel, registered from the channel being active with no
register-initiated clearing requested or running, and drops every output
push of a channel whose flag is clear. The FIFO drops the pushes of an
inactive channel itself, and no event of the new run is processed before
the clearing ends, so only samples of the old run are dropped, although
the flag follows a cycle late.

Event processor pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

The processor steps are listed below with their cycle counts. An output
event of a locked channel in the direct form takes about 31 cycles, and an
input event of that channel about 9 cycles, including the issue of its
half-band job.

==================  =======  ==============================================
Step                Cycles   Work
==================  =======  ==============================================
pick, load          2        round-robin choice, state copy, queue pop
start, check        2        counts, timestamps, input FIFO pop, gap and
                             period of the other side, loss compare
loss, history       1 to 2   state change on loss, half-band history
                             write, fill count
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
taps arrive from the buffer, and the half-band and decimator products are
issued straight from the decoder of the read register, one per tap, with
the coefficient looked up a cycle ahead. The Horner steps of the direct form and the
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
normative expressions exactly. The decimator's centre tap is one more
product, with the coefficient 2^26. The tag of the last product of a sum
names the register that takes the result (``v_m``, ``t``, ``u_m``, a tap,
an emitted sum, the half-band or decimator sum, or the output sample).

A tap of a direct output, a half-band job or a decimation that decodes as
uncorrectable and unmarked, or as corrected, enters the lane's repair
queue of four entries with its entry and decoded data. The queue logs a
failed tap and then writes it back marked, and writes a corrected tap back
with new check bits. The lane issues no read while the queue holds an
entry or its half-band write is still waiting in the write register, so
only the two reads already in flight can join the queue. The spread and
the emission keep their write phase, which logs a failed tap before the
write that marks or clears it.

The cycle counts of the jobs are listed below.

=====================  ======  ==========================================
Job                    Cycles  Sequence
=====================  ======  ==========================================
half-band              about   80 half-band reads streamed into 80
interpolation          90      products, two sample buffer writes
direct output          about   12 tap reads streamed under 72 branch
                       110     products, 5 chained Horner steps,
                               rounding, gain, push
spread                 about   5 chained powers with the 12 tap reads
                       120     under them, 72 branch products, up to 12
                               buffer writes
emission and           about   2 reads, 2 zero writes, 2 scales, 2
decimation             110     half-band writes, 81 half-band reads
                               streamed into 81 products, rounding, gain,
                               push
=====================  ======  ==========================================

The counts hold for a lane that has its read port to itself. When both
lanes stream from the half-band buffer, they take turns on its read port
and each job takes about 80 cycles more.

RAM use
~~~~~~~

The sample buffer is one ``rdn_ram_1r1w`` of 1,024 words of 47 bits, the
64 entries of channel ``c`` at addresses ``64c`` to ``64c + 63``. The
wrapper maps it onto eight register-file macros of 128 words by 64 bits, as
it did for 41 bits. The 32 by 46 macro cannot hold a 47-bit word in one
tile, and it was not the wrapper's choice at 41 bits either.
The read port serves the two lanes, lane 0 first. The write port serves
the processor first (clearing, never refused), then lane 0, then lane 1.

The half-band buffer is four ``rdn_ram_1r1w`` banks of 1,024 words of 47
bits, eight macros of 128 by 64 each. Entry ``e`` of channel ``c`` is in
bank ``e[7:6]`` at address ``64c + e[5:0]``, so the input history and the
even decimator sums (entries 0 to 127) take banks 0 and 1, and the odd sums
banks 2 and 3. Its read port serves the two lanes in turn when both read,
and its write port serves the processor first (input history and the
clearing of all four banks in one write), then lane 0, then lane 1. A
lane's write word, with its check bits, is registered after the encoder and
offered to the arbiter in the next cycle, and the lane waits for the grant
before it registers another write. A lane issues no read while this
register holds a write, and it reports its job done only after the write
has been granted. A later access to the entry by the same lane, by the
other lane or by the processor's history and clearing writes therefore
comes after the write. The read data is taken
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

The lane registers the spread window of its taps one cycle after the job
starts, from the job's base and last emission, so the window subtractions
feed neither the buffer write request nor the error log of a spread. The
half-band and decimator products are issued from the decoder of the read
register, with the coefficient index computed and the coefficient looked
up one cycle ahead.

With the half-band jobs and the repair queue, and before the half-band
write register was added, the lane alone had a worst slack of +325.7 ps at
the slow corner (``make pnr UNIT=asrc_lane PNR_STEPS=synth``, 14,934 cells
of which 2,547 registers). Its latest path ran from the lane's inner loop
counter to the write data of the half-band buffer. In the whole design the
same path, through the write select, the check-bit encoder and the
buffer's write arbiter into a bank macro, missed the 2,778 ps period by
194.9 ps. The lane's half-band write word is therefore registered after
the encoder, as described in `RAM use`_.

In the run of ``make synth`` of the whole design with that register,
``u_asrc`` meets the 2,778 ps period at the slow corner with a worst slack
of +246.7 ps at a logic depth of 33, on a path inside the MAC pipeline of
lane 0 (from the operand register ``s1_b_reg`` to the partial products of
stage 2). No endpoint of the design has a negative slack. The worst write
input of a half-band bank has a slack of +606.2 ps, and the write data of
the sample buffer, which is still formed and encoded in the cycle of the
write, has +732.5 ps. The whole design has a worst slack of +126.1 ps, in
the core's fetch unit. The lane was not synthesized alone with the
register.

With the register, the testbenches ``tb_asrc``, ``tb_asrc_hist``,
``tb_asrc_hbmark``, ``tb_asrc_burst``, ``tb_asrc_edc``, ``tb_asrc_mark``
and ``tb_asrc_smoke`` of ``dv/asrc`` pass with seed 1 in both simulators
(``make sim`` and ``make sim4``). The other converter testbenches and
``make test`` were not run on this change.

With the drop of output pushes while a channel restarts (section `Event
flow`_), ``make synth`` gives ``u_asrc`` a worst slack of +160.5 ps at the
slow corner, on a path inside the MAC pipeline of lane 1, and the whole
design +92.1 ps, in the core's divider. The write inputs of the output
FIFO entries, which the drop feeds, have a slack of +850.7 ps.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured on the design as committed. The lane load
and latency come from the smoke testbench with sixteen channels in the
direct form at 96 kHz on both sides, all driven by the same two rate
generators, so that their events arrive in the same cycle. With the
half-band write register, the smoke testbench gives the same three figures
in both simulators (``make sim TB=asrc/tb_asrc_smoke`` and ``make sim4
TB=asrc/tb_asrc_smoke``, seed 1).

==============================================  ============  =====================================
Figure                                          Value         Measured by
==============================================  ============  =====================================
MAC lane load, 16 channels at 96 kHz            33.71 %       ``make sim4 TB=asrc/tb_asrc_smoke``
(both lanes, of two lanes)
Latency, output event to sample pushed,         2,256 cycles  ``make sim4 TB=asrc/tb_asrc_smoke``
16 channels with simultaneous events
Relock after a source-rate change (input        195 output    ``make sim4 TB=asrc/tb_asrc_smoke``
period 1,100 to 1,320 cycles, output period     samples
2,200 cycles, direct form), from the change
to ``LOCK``
==============================================  ============  =====================================

The latency is set by the half-band buffer's read port, which serves the
16 half-band jobs of the burst one read a cycle, and by the processor,
which waits for a free lane before it takes the next event.

The THD+N figures below were measured by ``make asrc-measure`` with
``GAIN_CFG`` at its reset value, at -1 dBFS over 20 Hz to 20 kHz, on 8,192
output samples from output 2,048. The rows of 44.1 to 48 kHz and 48 to
44.1 kHz are RTL figures, computed from the samples that the RTL
delivered, each of them equal to the model's. They hold for one pair of
event clocks only, the 44.1 kHz clock nominal and the 48 kHz clock 3 ppm
slow (period 7,500.0225 cycles), and their 1 kHz figures miss the target
at other crystal offsets (see below). The row at 48 kHz with a
100 ppm offset comes from the bit-exact model, after the RTL matched it
over at least 2,000 output samples of every tone after the lock
(Redondo-DSP Top-Level Verification, section Measurements).
``python3 dv/asrc/asrc_model_thdn.py`` gives the same figures from the
model alone.

==========================  ======  ======  ======  ======  ======  ======  ======
Conversion                  1 kHz   5 kHz   10 kHz  15 kHz  19 kHz  20 kHz  Source
==========================  ======  ======  ======  ======  ======  ======  ======
44.1 to 48 kHz              -127.3  -120.9  -116.0  -113.5  -109.3  -107.4  RTL
48 to 44.1 kHz              -130.9  -123.2  -117.8  -114.3  -112.3  -110.6  RTL
48 to 48 kHz, 100 ppm       -116.8  -102.9  -96.7   -93.1   -91.3   -93.3   model
==========================  ======  ======  ======  ======  ======  ======  ======

The 1 kHz tone gives -116.5 dB from 96 kHz and -115.9 dB from 192 kHz to
48 kHz, and -114.4 dB to 96 kHz and -137.5 dB to 192 kHz from 48 kHz, from
the model after the same check (``make asrc-measure``). The 19 kHz and
20 kHz tones from 44.1 kHz and every tone from 5 kHz up at 48 kHz with a
100 ppm offset miss the target of -110 dB.

The 1 kHz figures between 44.1 and 48 kHz over crystal offsets were
measured by ``make asrc-sweep`` on the bit-exact model, with one channel
per direction and ``GAIN_CFG`` and ``LOCK_CFG`` at their reset values, on
the record above. Each event is taken at the core cycle nearest to its
exact instant, the first event of its clock plus a whole number of
periods. The sweep steps both clocks together within 100 ppm of nominal
in three stages:

#. a grid over both offsets in steps of 10 ppm, with the first events at
   cycle 1,000 (44.1 kHz) and cycle 333 (48 kHz);
#. fine steps around every pair of periods on multiples of 1/q cycle
   (q from 1 to 5), and around every such period of one clock with the
   other off every fraction (44.1 kHz at -80, +20 or +50 ppm, 48 kHz at
   -10, +20 or +60 ppm);
#. a search from the worst point of each of the six worst families of
   each direction, a family being the pair of nearest fractions and the
   sides of them on which the two periods lie. Each search steps both
   offsets and both first events, at first by 0.00002/q cycle of period
   and 0.1/q cycle of start, moves to its worst neighbour and halves its
   steps when no neighbour is worse. A direction stops after two rounds
   that each made its worst figure less than 0.3 dB worse.

The fine steps are listed below. A distance d puts a period at
j/q + d/q cycles, so that its rounding drifts through 1/q cycle every 1/d
events, and every distance is taken on both sides. The first events
(44.1 kHz, 48 kHz) are taken from the list (1,000, 333), (1,000.25,
333.6), (1,000.5, 333.25), (1,000.6, 333.75), (1,000.75, 333.5),
(4,000.5, 333), (1,000, 2,500.5) and (5,000.6, 1,250.25) cycles, from its
start or, where one pair is used, in turn.

===============================  ==========================  ===============
Periods near                     Distances d, cycles         First events
===============================  ==========================  ===============
both whole numbers               0.00003, 0.00006, 0.0001,   first 6 pairs
                                 0.00015, 0.00022, 0.00033,
                                 0.0006
a whole number and a half        as above for the whole      first 2 pairs
                                 number, 0.00006, 0.00015,
                                 0.00033 and 0.0006 for the
                                 half
both halves                      0.00006, 0.00015, 0.00033,  1 pair
                                 0.0006
a whole number or a half, and    0.0001, 0.00025             1 pair
1/3 to 1/5
both 1/3 to 1/5                  0.00015                     1 pair
a whole number or a half, the    0.00006, 0.00015, 0.00033,  1 pair
other off every fraction         0.0006
1/3 to 1/5, the other off every  0.0001, 0.00025             1 pair
fraction
===============================  ==========================  ===============

The sweep ran 14,380 points, 882 on the grid, 12,904 fine and 594 in the
search. The worst figure of each direction, where it occurs, and the
number of points at or above -115 dB are listed below.

==============  ========  ========================  ========================  ==========  ======
Conversion      Worst     44.1 kHz clock            48 kHz clock              Misses      Target
==============  ========  ========================  ========================  ==========  ======
44.1 to 48 kHz  -95.4 dB  +32.4888 ppm,             +0.0133 ppm,              5,507 of    missed
                          8,163.0001 cycles,        7,499.9999 cycles,        7,231
                          first event at 1,000      first event at 333.05
48 to 44.1 kHz  -95.5 dB  +32.5194 ppm,             -0.0200 ppm,              5,559 of    missed
                          8,162.99985 cycles,       7,500.00015 cycles,       7,149
                          first event at 1,000.35   first event at 333.6
==============  ========  ========================  ========================  ==========  ======

The worst figure of each kind of pair is given below. A period counts as
near a multiple of 1/q cycle when it lies within 0.002/q cycle of it, and
as off every fraction when it lies near none for q up to 5.

===================================  ======  ======  ==============  ==============
Periods near                         Points  Misses  44.1 to 48 kHz  48 to 44.1 kHz
===================================  ======  ======  ==============  ==============
both whole numbers                   5,300   4,965   -95.4 dB        -95.5 dB
a whole number and a half            2,688   2,558   -98.2 dB        -98.8 dB
a whole number and 1/3 to 1/5        1,224   957     -100.5 dB       -100.9 dB
a whole number, the other off        216     146     -101.8 dB       -101.4 dB
both halves                          512     463     -103.9 dB       -102.9 dB
a half and 1/3 to 1/5                1,600   1,058   -104.4 dB       -105.5 dB
a half, the other off                192     160     -107.4 dB       -107.8 dB
both 1/3 to 1/5                      1,248   648     -106.7 dB       -107.3 dB
1/3 to 1/5, the other off            760     111     -110.9 dB       -111.4 dB
both off every fraction              640     0       -115.9 dB       -117.5 dB
===================================  ======  ======  ==============  ==============

Every miss has at least one period near a fraction. The figures are
worst with both periods near whole numbers on opposite sides of them, so
that the rounding of the two clocks jumps in opposite directions. At both
worst points each clock's rounding jumps once within the record, the two
jumps lie within 160 output samples of each other near its middle, and
the first events decide where they fall. The search stops at a local
worst point, so the figures above are the worst that the sweep found,
not a bound, and fractions of 1/6 cycle and finer were stepped on the
grid only. The same ``make asrc-sweep`` ran the RTL at the worst point of
each direction, both directions on one testbench run of 2,400 output
events, and the RTL matched the model sample by sample over 2,302
(44.1 to 48 kHz) and 2,122 (48 to 44.1 kHz) output samples after the lock
at both points.

The error that remains is mostly timing error of the output positions.
The phase detector sees each event at a whole core cycle, so every
measured position carries the rounding of two timestamps, about 0.4 cycle
rms. The rounding follows the fraction of the event period in cycles, and
its low-frequency part is an idle tone rather than white noise. Between
44.1 and 48 kHz it lies near 1 kHz, where the tracking loop attenuates it,
and a ``KP_TRK`` of 8 in place of 7 halves the timing error of the 48 to
44.1 kHz record. At 48 kHz with a 100 ppm offset the output period is
7,499.250075 cycles, so the rounding error averaged over four events
drifts through one cycle every 3,333 output samples. The result is a
sawtooth at 14.4 Hz of about 1/8 cycle peak. Attenuating it eightfold
takes a tracking bandwidth near 1 Hz, whose time constant of about 8,000
output samples is longer than the lead of the record.

When an event period lies within about 0.002 cycle of a whole number of
cycles, the rounding of its timestamps drifts through one cycle so slowly
that the tracking loop follows it, and the output positions carry a
sawtooth of about one cycle (2.8 ns) peak to peak. Near a fraction 1/q of
a cycle the sawtooth is about 1/q cycle. A tracking loop narrow enough to
reject it (``KP_TRK`` of 10 to 12 with ``KI_TRK`` of 20 to 24) is still
settling from its gear shift on the record from output 2,048, where it
gives -82.0 to -96.6 dB from 44.1 to 48 kHz with the 44.1 kHz clock at
+32.49 ppm (8,163.0001 cycles) and the 48 kHz clock nominal. A loop that narrows in steps after the lock gives -98.0 dB
there. The rounding of an event instant to a whole core cycle therefore
limits the 1 kHz figure at those offsets.

With ``--exact`` the direct form interpolates at the exact positions of the
event clocks instead of the loop's, which leaves the error of the two
filters alone. The table below gives the rms timing error of the loop's
positions over the record and over its second half, and the THD+N at
exact positions (``python3 dv/asrc/asrc_model_thdn.py --exact``).

=====================  ========  ========  ======  ======  ======  ======  ======  ======
Conversion             Timing    Second    1 kHz   5 kHz   10 kHz  15 kHz  19 kHz  20 kHz
                       (rms)     half
=====================  ========  ========  ======  ======  ======  ======  ======  ======
44.1 to 48 kHz         39.5 ps   23.0 ps   -127.8  -124.0  -121.8  -123.0  -111.0  -108.4
48 to 44.1 kHz         18.5 ps   18.2 ps   -131.6  -127.9  -123.9  -120.6  -114.7  -112.1
48 to 48 kHz, 100 ppm  233.9 ps  244.0 ps  -135.4  -130.7  -125.6  -122.1  -114.9  -116.7
=====================  ========  ========  ======  ======  ======  ======  ======  ======

The 20 kHz tone from 44.1 kHz misses the target at exact positions by
1.6 dB, so no loop setting can bring it below -110 dB. At 19 kHz from 44.1
kHz the filters leave 1 dB of margin, which the timing error of the first
half of the record, where the loop is still settling from its gear shift,
takes up.
