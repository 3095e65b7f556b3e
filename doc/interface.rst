Salakot-PSD interface specification
===================================

Salakot-PSD turns the pulses on 16 ADC lanes into event records. Each lane
carries one 14-bit sample per clock from a 500 MSPS digitizer. For every
accepted pulse the block forms short, tail and total charge integrals from a
delay line, a tail-to-total ratio, an energy bin and a class, together with a
time stamp in 1/64 of a sample and a set of quality flags. Records from all
channels leave in time-stamp order on one 128-bit AXI4-Stream port, two beats
per record. An APB4 port holds the configuration, the threshold tables and the
counters, and an asynchronous sync input loads the time base.

This document describes what you see at the ports and registers. It is the
reference for the testbench and the transaction-level model, and it decides
any disagreement between them and the RTL.

Clock, reset and time
---------------------

Everything runs on ``clk`` (500 MHz, equal to the sample rate). ``rst_n`` is a
synchronous, active-low reset for the whole block, including the APB slave.
There is one reset domain.

In this document, clock *t* is the *t*-th rising-edge interval after reset,
counted so that the first clock in which ``rst_n`` is high is *t* = 0. The
sample of channel *c* that is on the input port in clock *t* is called sample
*t* of that channel.

The time base ``now`` is a 64-bit count of clocks. It is 0 in clock 0 and
increases by one every clock, except when a sync load sets it (see `Time base
and sync`_). The time of sample *t* is the value of ``now`` in clock *t*.
Records carry the low 48 bits as the time stamp and the upper 16 bits as a
time-stamp extension, so that software can follow the 6.5-day wrap of the
48-bit value. The merger orders records by the full 64-bit value.

Ports
-----

``slk_top`` has flat ports and the parameter ``NUM_CHANNELS`` (16 in the
delivered block). Inputs are sampled on the rising edge of ``clk``; outputs
change only after it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 500 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``adc_data``
     - in
     - 14 x N
     - Sample of channel *c* in bits [14c+13:14c], unsigned
   * - ``adc_valid``
     - in
     - N
     - Sample present; low marks a missing sample
   * - ``adc_over_range``
     - in
     - N
     - Over-range flag from the ADC receiver
   * - ``sync_in``
     - in
     - 1
     - Time-base sync, asynchronous to ``clk``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``m_axis_tvalid``
     - out
     - 1
     - Record beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Sink ready
   * - ``m_axis_tdata``
     - out
     - 128
     - Record beat
   * - ``m_axis_tlast``
     - out
     - 1
     - High on the second beat of each record

N is ``NUM_CHANNELS``. There are no TKEEP, TSTRB, TID or TUSER signals; every
beat is a full 128-bit word.

Reset
-----

While ``rst_n`` is low:

* ``pready``, ``pslverr`` and ``prdata`` are low, and no APB transfer is
  accepted.
* ``m_axis_tvalid`` is low.
* ADC lanes and ``sync_in`` are ignored.

A reset clears every register to the reset value in `Register map`_, empties
every queue and pipeline, sets ``now`` to 0 in clock 0, clears every counter
and snapshot, disables every channel (``ENABLE`` = 0, ``RUN`` = 0), makes bank
0 the active threshold bank with ``BANK_VALID`` = 0, and restores the identity
fraction-correction table. The threshold RAMs and the delay lines are not
cleared. Their contents are unknown until written, which is why a class stays
``INVALID`` until the first swap and a channel warms up before it arms.

In clock 0 the block is fully operational. An APB transfer whose setup phase
is in clock 0 completes normally, and sample 0 enters the delay line. No
record can appear in clock 0, because every queue is empty. An APB transfer
that was already under way when reset was asserted is abandoned. If ``psel``
and ``penable`` are both high in clock 0, the slave treats clock 0 as the first
clock of that access phase.

Operation overview
------------------

Each channel runs the same pipeline on its own lane:

1. The input conditioner applies the polarity, marks over-range and missing
   samples, tracks the baseline and noise, and watches for stuck bits and
   baseline excursions.
2. The trigger arms on a fast rise, runs a constant-fraction discriminator
   (CFD) from the level latched at arming, and interpolates the crossing to
   1/64 sample.
3. The pile-up detector looks for a second rising edge in the shape of the
   smoothed second difference.
4. The gate integrator keeps a prefix-sum delay line, holds up to 8 open
   events, and forms the three gate integrals when an event closes.

A shared event processor takes one closed event per clock from the channels
in round-robin order and computes the ratio, energy bin and class. The merger
keeps a queue of 8 records per channel and releases them in time-stamp order.

The sections below define every value in a record exactly. The arithmetic
is written in terms of samples; where a rule depends on when something happens
in clocks, the clock is stated.

Input conditioner
-----------------

Polarity and bad samples
~~~~~~~~~~~~~~~~~~~~~~~~

Let *d(t)* be the lane value, *v(t)* its valid bit and *o(t)* its over-range
bit. With ``POLARITY`` = 1 the code is inverted (16383 - *d*) so that pulses
always rise. The conditioned sample is

* *x(t)* = *d(t)* or 16383 - *d(t)*, when *v(t)* = 1;
* *x(t)* = *x(t* - 1), when *v(t)* = 0 (the previous value is held), except
  in clock 0 and in an enable clock (see `Channel enable`_), where it is 0.

Sample *t* is over-range when *v(t)* = 1 and (*o(t)* = 1 or *d(t)* = 0 or
*d(t)* = 16383). It is missing when *v(t)* = 0. A sample that is either is
*bad*. Bad samples are used as they are (an over-range code is summed like any
other), counted in the channel's ``OVER_RANGE`` and ``MISSING`` counters while
the channel is enabled, and flagged on every record whose gate holds them.

Evaluated samples
~~~~~~~~~~~~~~~~~

The baseline, noise and excursion logic runs on every second sample, because
each update closes a loop that has room for one carry-propagate add per clock.
Sample *t* is *evaluated* when *t* is even and the channel is on in clock *t*.
Odd samples, and the samples of a channel that is off, take no part in these
three quantities.

Busy samples
~~~~~~~~~~~~

Sample *t* is *busy* when it lies inside any interval below. Busy samples never
update the baseline, the noise estimate or the excursion timers, so that the
light of a pulse, including its slow tail, cannot bias them.

* An arm from its first sample *n*\ :sub:`a` to its last sample *e*, whether
  it ends as a trigger or as a rejected arm.
* For a trigger (including one lost because the queue was full), the samples
  from *e* + 1 to the later of *e* + ``HOLDOFF`` and the last sample of its
  gates, *s* + *G* - 1, where *s* and *G* are defined in `Gates`_.

An enable clock ends both kinds of interval of every earlier arm, including an
arm that is still in progress (see `Channel enable`_).

Baseline
~~~~~~~~

The baseline *B* is unsigned Q14.10 (24 bits). With *X(t)* = 1024 *x(t)*, the
shift *k* = ``BL_SHIFT`` and the window *W* = 1024 ``BL_WINDOW``, an evaluated
sample *t* first forms

* *D* = *X(t)* - *B* (signed), and
* *inside* = (\|*D*\| <= *W*).

If sample *t* is a *seed sample* (below), then *B* = *X(t)*, the settle count
*U* and both excursion timers are set to 0, and nothing else happens for that
sample. Otherwise, if the sample is not busy and *inside* holds:

* *B* = *B* + floor(*D* / 2\ :sup:`k` + 1/2), that is, *D* / 2\ :sup:`k`
  rounded half up (for *k* = 0 this sets *B* = *X(t)*);
* *A* = *A* - floor(*A* / 256) + floor(\|*D*\| / 256);
* *U* = min(*U* + 1, 2\ :sup:`18` - 1).

*A* is the noise accumulator (unsigned Q14.10). A seed sample leaves it
alone, except the first seed sample at or after an enable clock, which sets
*A* to 0 as well. The noise estimate is *N* = min(*A* + floor(*A* / 4),
2\ :sup:`24` - 1), which is 1.25 times the mean absolute deviation of quiet
samples, close to the rms for Gaussian noise. Rounding the baseline step half up keeps the baseline free of
the bias that a plain floor would give, which would otherwise shift the tail
integral of every event.

The baseline is *settled* when *U* >= 2\ :sup:`k+2`. This test is made again
on every evaluated sample, busy or not, with that sample's *k*, and a seed
sample clears it.

After reset *B*, *A*, *U* and both excursion timers are 0. While the channel
is off they keep their values.

Seed samples are the first evaluated sample of each warm-up (busy or not) and
every evaluated, non-busy sample at which the excursion timer *E*, as it stood
before that sample, is at least 16 ``EXC_TIME`` with ``EXC_TIME`` not 0.

Excursion and re-seed
~~~~~~~~~~~~~~~~~~~~~

Two timers run on evaluated samples that are neither busy nor seed samples.
The excursion timer *E* counts samples outside the window, and the run counter
*R* counts consecutive samples inside it.

* If *inside*: *R* = min(*R* + 1, 16), and when *R* reaches 16, *E* = 0.
* Otherwise: *R* = 0 and *E* = min(*E* + 1, 2\ :sup:`22` - 1).

A trigger does not restart *E*. Busy samples pause both timers, so a DC step
on a busy channel is still found. With *T* = ``EXC_TIME`` not 0, the channel
shows ``EXCURSION`` while *E* >= *T*, and once *E* reaches 16 *T* the next
evaluated, non-busy sample re-seeds the baseline. ``EXC_TIME`` = 0 turns both
off. Timers count evaluated samples, so
one count is two clocks.

Stuck bits
~~~~~~~~~~

The raw lane code is watched while the channel is on, over windows of
2\ :sup:`16` clocks counted from the latest enable clock *t*\ :sub:`w`
(clocks *t*\ :sub:`w` + *j* 2\ :sup:`16` to *t*\ :sub:`w` + (*j* + 1)
2\ :sup:`16` - 1). Within a window, a bit has *toggled* when it differs
between two consecutive valid samples that both lie inside the window (a
missing sample is skipped). At the end of a window, bit *b* (0 to 12) is
reported stuck when it has not toggled but some bit above it has. It is
reported stuck-at-0 or stuck-at-1 according to its value in the last valid
sample of the window. Stuck bits are sticky in ``STUCK`` until software
clears them or an enable clock clears them all. While any stuck bit of a
channel is set, its records carry ``CHANNEL_FAULT``.

Bit 13, the top bit, is never reported, because no more significant bit
exists to show that the input is moving.

Warm-up
~~~~~~~

A channel is in warm-up for 512 clocks from each enable clock (whatever
``RUN`` is), and for 512 clocks after a change of its active polarity while
it is on. Switching the channel off ends the warm-up, and a polarity change
made while it is off starts none. Warm-up covers samples *t*\ :sub:`w` to
*t*\ :sub:`w` + 511, where *t*\ :sub:`w` is the enable clock or the first
sample with the new polarity. The first evaluated sample of the warm-up is a
seed sample. The channel arms nothing during warm-up, and warm-up clocks are
dead time.

Trigger and timing
------------------

Arming
~~~~~~

Let *r(t)* = *x(t)* - *x(t* - ``RISE``). Sample *t* is *armable* when, in
clock *t*, ``RUN`` is 1, the channel's ``ENABLE`` bit is 1, no ``APPLY`` is
pending for the channel, the channel is not in warm-up, no arm is in progress
and the sample is not in a hold-off. An arm starts at the first armable sample
*n*\ :sub:`a` with *r(n*\ :sub:`a`) >= ``THRESHOLD``. Its *onset* is
*n*\ :sub:`a`. The level *L* = *x(n*\ :sub:`a` - ``RISE``) is latched.

From the arm on, the CFD signal is

  *y(t)* = 256 *x(t* - ``CFD_DELAY``) - *F* *x(t)* - (256 - *F*) *L*,

with *F* = ``CFD_FRACTION``. Because *L* is the local level, a pulse on the
tail of another pulse or in an undershoot crosses at the same point on its
own edge.

Decision
~~~~~~~~

* The width test passes when *r(n*\ :sub:`a` + *i*) >= ``THRESHOLD`` for
  every *i* from 0 to ``MIN_WIDTH`` - 1.
* The crossing sample *m* is the first *m* in *n*\ :sub:`a` + 1 to
  *n*\ :sub:`a` + 16 with *y(m* - 1) < 0 and *y(m)* >= 0.

If the width test fails, the arm is rejected at the first failing sample. If
it passes and *m* exists, the arm becomes a trigger at sample
*e* = max(*m*, *n*\ :sub:`a` + ``MIN_WIDTH`` - 1). If it passes and no *m*
exists, the arm is rejected at sample *e* = *n*\ :sub:`a` + 16. The arm covers
samples *n*\ :sub:`a` to *e*. A rejected arm is counted in ``REJECTED``, and
the channel can arm again at sample *e* + 1. A trigger is counted in
``TRIGGERS`` and starts a hold-off over samples *e* + 1 to *e* + ``HOLDOFF``,
during which no arm starts. ``HOLDOFF`` is at least 16, which the event
processor's throughput relies on. The pile-up figure of the requirements
needs ``HOLDOFF`` at 16. At the reset value of 32, a second pulse that rises
after the pile-up detector has returned to ``IDLE`` but inside the first
trigger's hold-off is neither marked nor triggered, so the pair is not
flagged.

A channel whose ``ENABLE`` or ``RUN`` goes low during an arm finishes the arm
and its event, and arms nothing new.

Time stamp
~~~~~~~~~~

With *a* = -*y(m* - 1) > 0 and *b* = *y(m)* >= 0, the raw fraction is

  *q* = min(63, floor(64 *a* / (*a* + *b*))),

computed by six compare-and-subtract steps (no divider). The fraction-
correction table then gives the final fraction *f* = ``FRACTION_TABLE[q]``,
using the entry as it stands when the trigger looks it up. The table is
shared by all channels and is the identity after reset. The time-stamp figure
of the requirements needs a table fitted to the detector's pulse shape at the
``CFD_DELAY`` and ``CFD_FRACTION`` in use.

The record's time stamp is the time of sample *m* - 1 plus *f*/64 of a
sample. The integer sample *k* = *m* - 1 is the trigger's reference for its
gates. Note that the CFD point lies about ``CFD_DELAY`` samples after the
start of the pulse, so the time stamp has a constant offset from the pulse
onset that depends on the configuration.

Pile-up detector
----------------

The detector works on the smoothed second difference

  *p(t)* = (*x(t)* - *x(t* - 1)) - (*x(t* - *M*) - *x(t* - *M* - 1)),

which is the sum of the second differences of the last *M* = ``PU_SMOOTH``
samples. The hysteresis is

  *h(t)* = max(1, floor(``PU_K`` *N'* / 2\ :sup:`14`)),

where ``PU_K`` is Q4.4 and *N'* is the noise estimate *N* as it stood after
the last evaluated sample at or before *t* - 16.

Samples before reset count as 0 here and in the trigger. A positive
excursion starts at each sample *t* with *p(t)* > 0 and *p(t* - 1) <= 0. The
detector keeps the start *P* of the latest one and steps through these states
on every sample:

.. list-table::
   :header-rows: 1

   * - State
     - Condition on *p(t)*
     - Next state and action
   * - ``IDLE``
     - *p* > *h*
     - ``RISING``
   * - ``RISING``
     - *p* < -*h*
     - ``FALLING``
   * - ``FALLING``
     - *p* > *h*
     - ``TAIL``
   * - ``TAIL``
     - *p* < -*h*
     - ``FALLING``; mark pile-up with onset max(*P*, *t* - 15)

In every state other than ``IDLE``, 16 consecutive samples with \|*p*\| <= *h*
return the detector to ``IDLE``; the sample that completes the run takes no
other action. The detector is held in ``IDLE`` during warm-up.

A single pulse shows a positive lobe, a negative lobe and a positive tail
lobe, whatever the height of the tail lobe. Only a second negative lobe below
-*h* marks pile-up, and the mark carries the start of the positive excursion
before it, which is the onset of the second edge. When a second pulse rises
out of the first one's tail lobe without a zero crossing, that start lies
early, so the onset is limited to 15 samples before the mark. This also bounds
the delay of every mark, which ``L_LOOK`` relies on. Marks are matched to gates
by onset, like triggers.

Gate integrator
---------------

Delay line
~~~~~~~~~~

The channel keeps the prefix sums

* *C(t)* = (*C(t* - 1) + *x(t)*) mod 2\ :sup:`23`, and
* *K(t)* = (*K(t* - 1) + bad(*t*)) mod 2\ :sup:`9`,

over the samples that enter its 512-sample delay line. Any gate then costs two
reads, and the gates of successive events can overlap freely, so there is no
integration dead time. Every sample enters the delay line while the channel is
on, and after the channel is switched off until it is idle (see `Channel
enable`_). No gate spans that pause, so it does not show in any sum.

Gates
~~~~~

A trigger at reference sample *k* has gate start *s* = *k* - ``PRE``. With
*S* = ``SHORT``, *T*\ :sub:`o` = ``TAIL`` and *L* = ``LONG``:

.. list-table::
   :header-rows: 1

   * - Gate
     - Samples
     - Length
   * - Short
     - *s* to *s* + *S* - 1
     - *S*
   * - Total
     - *s* to *s* + *L* - 1
     - *L*
   * - Tail
     - *s* + *T*\ :sub:`o` to *s* + *L* - 1
     - *L* - *T*\ :sub:`o`, or 0 when *T*\ :sub:`o` >= *L*

The last sample of the event's gates is *s* + *G* - 1 with *G* = max(*S*,
*L*). A short gate longer than the total gate is allowed and is simply longer.
A tail start at or past the end of the total gate gives an empty tail gate,
whose integral is exactly 0.

Integrals
~~~~~~~~~

For a gate from *u* to *u* + *n* - 1, the raw sum is
*Q* = (*C(u* + *n* - 1) - *C(u* - 1)) mod 2\ :sup:`23` (0 for an empty gate).
With the baseline *B* latched for the event, the integral in Q2 is

  *I* = 4 *Q* - floor((*n* *B* + 128) / 256),

that is, *n B* is rounded once, half up, to the integral's two fraction bits.
*I* saturates at -2\ :sup:`23` and 2\ :sup:`23` - 1 and sets the gate's
saturation flag when it does. It never wraps.

*B* is the baseline after the update of the last evaluated sample before the
onset. Because busy samples never update the baseline, this is also its value
at the decision and at the end of the event. The event takes *settled* from the
same sample, and the channel-fault state at the trigger. The two readings of
*settled* differ only for an arm that an enable clock interrupts, whose
baseline comes from before the seed.

Event flags
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - ``PILEUP``
     - a pile-up mark has its onset in *s* to *s* + *L* - 1
   * - ``SECOND_TRIGGER``
     - another trigger of the channel (lost ones included) has its onset in
       *s* to *s* + *L* - 1
   * - ``RIDING``
     - ``TAIL_WINDOW`` is not 0 and the previous trigger of the channel had
       its onset at most ``TAIL_WINDOW`` samples before this one's
   * - ``BAD_SAMPLE``
     - (*K(s* + *G* - 1) - *K(s* - 1)) mod 512 is not 0
   * - ``BASELINE_UNSETTLED``
     - the baseline was not settled at the trigger
   * - ``SAT_SHORT``, ``SAT_TAIL``, ``SAT_TOTAL``
     - that integral saturated
   * - ``RATIO_INVALID``
     - total <= 0 or tail < 0 (set by the event processor)
   * - ``CHANNEL_FAULT``
     - a stuck bit of the channel was set at the trigger
   * - ``AFTER_LOSS``
     - this is the channel's first record after a trigger lost to a full
       queue or a record dropped by the merger

Marks and triggers are matched by onset in both directions: a later pulse
inside an earlier event's gate flags the earlier event, and an earlier pulse
whose onset lies inside a later event's gate, which ``PRE`` can reach, flags
the later event. "Previous trigger" and earlier marks count only from the
start of the channel's latest warm-up before the event's onset.

At a gate edge the rule is exact. For an event with gate start *s* and total
length *L*, a second pulse whose onset is *s* + *L* - 1 flags it, and one whose
onset is *s* + *L* does not. An onset at *s* flags it, and one at *s* - 1 does
not.

Open events and losses
~~~~~~~~~~~~~~~~~~~~~~

A channel holds at most 8 events, open or closed and waiting for the event
processor. A trigger that finds 8 held is lost. It is counted in ``LOST``,
still counts as a trigger for the flags of other events, and sets
``AFTER_LOSS`` on the next event that the channel opens after it, which is the
first record whose trigger came after the lost one. An event closes ``L_LOOK`` clocks
after sample *s* + *G* - 1 has entered the delay line, so every trigger and
mark whose onset lies in its gates has been seen by then. Events close in
trigger order.

Event processor
---------------

The processor takes one closed event per clock from the channels in
round-robin order. It never stalls, and every event it takes reaches the
merger a fixed number of clocks later.

Ratio
~~~~~

Let *T* be the total integral and *Y* the tail integral (both in Q2).

* If *T* <= 0 or *Y* < 0, the ratio is 0 and ``RATIO_INVALID`` is set.
* Otherwise, if *Y* >= *T*, the ratio is 0xFFFF.
* Otherwise, with *p* = floor(log2 *T*) and *i* the 10 bits below the leading
  one of *T* (zero-filled on the right when *p* < 10), the ratio is

    min(65535, floor(*Y* *R[i]* / 2\ :sup:`p+2`)),

  where *R[i]* = floor(2\ :sup:`29` / (2049 + 2 *i*) + 1/2) is the 18-bit
  reciprocal of the midpoint of interval *i*.

The ratio is unsigned Q0.16. Saturation at 65535 is needed because a midpoint
reciprocal can be slightly too large for a total near the top of its interval.

Energy bin
~~~~~~~~~~

For *T* > 0, with *p* as above and *j* the two bits below the leading one of
*T* (zero-filled when *p* < 2), the bin is 4 (*p* - ``BIN_BASE``) + *j*,
clamped to 0 to 31. For *T* <= 0 the bin is 0. There are four bins per octave
of total charge, and bins 0 and 31 also collect under- and overflow.

Class
~~~~~

The active threshold bank holds, for each channel *c* and bin, the word at
index 32 *c* + bin, with ``LOW`` in bits 15:0 and ``HIGH`` in bits 31:16, both
Q0.16. The class is:

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Condition, first match
   * - Invalid
     - 3
     - ``RATIO_INVALID``, any saturation flag, or no swap since reset
   * - Neutron
     - 1
     - ratio >= ``HIGH``
   * - Gamma
     - 0
     - ratio < ``LOW``
   * - Ambiguous
     - 2
     - otherwise

Both thresholds come from one read, so an event never mixes banks, and the
record's ``BANK`` bit names the bank that was read. An event whose lookup
happens in the clock that completes a ``SWAP`` uses the old bank. Which events
fall on either side of a swap under traffic depends on processor timing, and
only the ``BANK`` bit tells.

Event merger
------------

The merger keeps one queue of 8 records per channel. A record that arrives
for a full queue is dropped and counted in the channel's ``DROPPED`` counter,
and the channel's next accepted record carries ``AFTER_LOSS``. Nothing else is
dropped.

A head record becomes eligible when its age, (``now`` - *ts*) mod 2\
:sup:`64`, is at least ``L_REL`` and below 2\ :sup:`63`. Every record arrives
before its age reaches ``L_REL``, so once a record is sent no record with a
smaller key can follow. Among eligible heads, the record with the smallest key
(time stamp, then fraction, then channel number) goes next. Time stamps are
compared by the sign of their difference modulo 2\ :sup:`64`. Two records with
equal time stamp and fraction leave in channel order, lower channel first.

The output sustains one record every four clocks while ``m_axis_tready`` is
high. ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast`` hold while
``m_axis_tready`` is low. With ``m_axis_tready`` high and no other record
competing, a record's first beat appears between ``L_REL`` and ``L_REL`` + 8
clocks after the clock of its time-stamp sample *m* - 1.

Record format
-------------

A record is 256 bits sent as two beats. Beat 0 carries bits 127:0 and beat 1
carries bits 255:128 with ``m_axis_tlast`` high. Unused bits are 0. Integrals
are sign-extended from 24 to 32 bits.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
     - Format
   * - 0
     - 47:0
     - ``TIMESTAMP``
     - time of sample *m* - 1, low 48 bits of ``now``
   * - 0
     - 53:48
     - ``FRACTION``
     - 1/64 sample (31.25 ps)
   * - 0
     - 59:56
     - ``CHANNEL``
     - channel number
   * - 0
     - 79:64
     - ``RATIO``
     - unsigned Q0.16
   * - 0
     - 84:80
     - ``BIN``
     - energy bin 0 to 31
   * - 0
     - 86:85
     - ``CLASS``
     - 0 gamma, 1 neutron, 2 ambiguous, 3 invalid
   * - 0
     - 87
     - ``BANK``
     - threshold bank used
   * - 0
     - 103:88
     - ``FLAGS``
     - quality flags, below
   * - 0
     - 127:112
     - ``TIMESTAMP_EXT``
     - bits 63:48 of the time stamp
   * - 1
     - 31:0
     - ``SHORT``
     - short integral, Q2, sign-extended
   * - 1
     - 63:32
     - ``TAIL``
     - tail integral, Q2, sign-extended
   * - 1
     - 95:64
     - ``TOTAL``
     - total integral, Q2, sign-extended

Flag bits, numbered within ``FLAGS``:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
   * - 0
     - ``PILEUP``
   * - 1
     - ``SECOND_TRIGGER``
   * - 2
     - ``RIDING``
   * - 3
     - ``BAD_SAMPLE``
   * - 4
     - ``BASELINE_UNSETTLED``
   * - 5
     - ``SAT_SHORT``
   * - 6
     - ``SAT_TAIL``
   * - 7
     - ``SAT_TOTAL``
   * - 8
     - ``RATIO_INVALID``
   * - 9
     - ``CHANNEL_FAULT``
   * - 10
     - ``AFTER_LOSS``

Bits 15:11 are 0. A record is *pile-up flagged* when any of bits 0 to 2 is set.

Time base and sync
------------------

Write ``COMMAND.SYNC_ARM`` to arm the sync input. ``sync_in`` passes through a
two-flop synchronizer. Let clock *t*\ :sub:`0` be the clock whose ending
rising edge is the first to sample ``sync_in`` high after it was sampled low.
If the input is armed, the block decides in clock *t*\ :sub:`0` + 2:

* If ``RUN`` is 0 in that clock and in the clock before, and nothing is in
  flight (so ``STATUS.IDLE`` is 1), ``now`` is loaded so that it reads ``SYNC_VALUE`` + 3 in clock *t*\ :sub:`0` +
  3, as if ``now`` had been ``SYNC_VALUE`` in clock *t*\ :sub:`0`. The sum is
  formed on 64 bits from the zero-extended 48-bit value, so bits 63:48 become
  0 unless the sum carries into bit 48. ``STATUS.SYNC_LOADED`` is set.
* Otherwise ``now`` keeps counting and ``STATUS.SYNC_MISSED`` is set.

Either way the arm is used up, so one arm allows at most one load. Because a
load needs an empty block with ``RUN`` low, output time stamps never decrease
within a run. A sync edge while records are in flight is ignored and only
reported.

``STATUS`` shows ``SYNC_LOADED`` or ``SYNC_MISSED`` from clock *t*\ :sub:`0` +
3, the clock in which ``SYNC_ARMED`` clears.

"In flight" means any channel with an arm in progress, a trigger on its way to
the integrator or a held event, any event in the processor, or any record in
the merger. A channel also counts as in flight in clocks *t* + 2 to *t* + 5
of every sample *t* that arrives with ``RUN`` and its ``ENABLE`` bit both set
and no ``APPLY`` pending, because that sample may start an arm while it
passes the ``L_BUSY`` (4) clocks from the conditioner's output to the arming
step. The channel therefore stays in flight for five clocks after either bit
clears or an ``APPLY`` becomes pending. An idle channel with an ``APPLY`` is
out of flight in the five clocks from two before the copy to two after it.

Time stamps inside the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channels do not carry ``now``. Every sample carries a 16-bit tick, the
count of clocks since reset modulo 2\ :sup:`16`, so sample *t* has tick *t*
mod 2\ :sup:`16`. An event leaves its channel with the tick *k* of its
time-stamp sample *m* - 1 and the fraction. The event processor keeps the same
count. Five clocks after it grants the event, in a clock whose tick is *T*, it
forms the age *a* = (*T* - *k*) mod 2\ :sup:`16` and the time stamp ``now`` -
*a*. The subtraction is split into two 32-bit halves, and the high half takes
the borrow one clock after the low half is formed.

The result is the time of sample *k* exactly when two conditions hold. The
true age must be below 2\ :sup:`16` clocks, and ``now`` must have counted by
one in every clock since sample *k*.

The pipeline bounds the age. The last gate sample lies at most 255 samples
after the time-stamp sample (``PRE`` = 0, ``LONG`` = 256). The event is offered
to the processor 49 clocks after that sample arrives, waits at most 15 clocks
for its grant and is rebuilt 5 clocks after the grant, which gives a largest
age of 324 clocks. The open-event queue adds nothing to this, because the
time-stamp samples of one channel's events are at least 18 clocks apart and
each event is taken within 15 clocks. Independently, every record reaches the
merger below ``L_REL`` (416 clocks), which the release rule relies on. Both
bounds are far below 2\ :sup:`16` = 65,536, and the processor's checker
asserts that no event reaches the rebuild at an age of ``L_REL`` or more.

``now`` counts by one in every clock except at a sync load, and a load is made
only while nothing is in flight. A sample can start an arm only if ``RUN`` was
1 in the clock it arrived. ``RUN`` is 0 in the decision clock, and
``STATUS.IDLE`` stays 0 in the first five clocks with ``RUN`` at 0, while the
last sample that arrived with ``RUN`` = 1 passes the conditioner's input
register and the arming step. A sync decision in the sixth clock with
``RUN`` at 0 or later loads, if nothing else is in flight. Every event whose time-stamp sample arrived before a load has
therefore left the processor by then, and every later event has its sample
after the load.

Configuration and apply
-----------------------

Per-channel settings are written to a shadow copy. Writing 1 to a channel's
bit in ``APPLY`` requests a copy of the whole shadow to the active set. While
the request is pending, the channel starts no new arm (those samples are dead
time). The copy is made in the first clock that is at least 8 clocks after the
``APPLY`` write completes and in which the channel is idle: no arm in
progress, no trigger on its way to the integrator, and no held event. The
8 clocks let the samples that arrived before the request leave the arming
step. The pending bit reads 1 until the copy is made, and the copy of an idle
channel is made exactly 8 clocks after the write completes. A busy channel therefore
drains within the length of its open gates and then applies.

After reset the active set holds the reset values, which govern every sample
from sample 0 on. After a copy, the active values govern every sample that
arrives in the clock after the copy or later. Samples that arrived earlier are finished with the old values. A
polarity change starts a warm-up, which re-seeds the baseline.

``ENABLE`` and ``RUN`` act at once, from the clock after the write completes.
``BIN_BASE`` and the fraction-correction table are used as they stand when an
event reaches the step that uses them. Write the fraction-correction table
while ``RUN`` is 0 if every trigger must see the same table.

Channel enable
--------------

A channel is *on* in every clock in which its bit in ``ENABLE`` is 1, and
*off* in every other clock. A clock in which the bit is 1 and was 0 in the
clock before is an *enable clock*. After reset every channel is off, so the
first clock with the bit set is an enable clock.

When the bit goes to 0, the channel arms nothing new, but it finishes an arm
in progress and every event it holds. Until it is idle (no arm in progress, no
trigger on its way to the integrator and no held event), its samples still
enter the delay line, the trigger and the pile-up detector, so that those
events get their full gates and their flags. The channel is idle at most 512
clocks after the bit goes to 0. From then on it holds still until its next
enable clock:

* no sample enters the delay line, and neither delay-line RAM is enabled;
* the pile-up detector makes no mark and the trigger makes no decision;
* ``TRIGGERS``, ``REJECTED``, ``LOST``, ``OVER_RANGE``, ``MISSING``,
  ``LIVE`` and ``DEAD`` do not count.

Records that the channel handed on before are still sent, and counted by class
or as dropped, in the usual way.

From the first clock in which the channel is off, its baseline, noise and
excursion tracker, its stuck-bit monitor and its warm-up stand still.
``BASELINE_STATUS``, ``NOISE_STATUS``, ``STUCK`` and the ``EXCURSION`` and
``SETTLED`` bits keep the values of the earlier samples, and ``WARMUP`` reads
0, each from the clock that `Per-channel registers`_ gives for the first
sample of the off channel. Writing 1 to a ``STUCK`` bit still clears it. An
``APPLY`` is copied as for any idle channel, and a change of polarity made
while the channel is off starts no warm-up.

An enable clock *t*\ :sub:`w` returns the channel to its state after reset:

* the held sample is 0 unless sample *t*\ :sub:`w` is valid;
* a warm-up starts, and its first evaluated sample seeds the baseline and sets
  the noise accumulator to 0;
* the stuck-bit windows restart at *t*\ :sub:`w`, and ``STUCK`` is cleared;
* the hold-off and the busy samples of earlier arms and triggers end at
  *t*\ :sub:`w` - 1;
* earlier triggers and marks no longer flag the events of later arms (see
  `Event flags`_).

The trigger and the pile-up detector look back at most 16 samples and arm or
mark nothing during the warm-up, so from the end of the warm-up the channel
behaves exactly as it would after a reset. Two things are kept. The prefix sums
of the delay line carry on, and only their differences are ever used. A
pending ``AFTER_LOSS`` is kept too, so that a loss or a drop before the
channel was switched off is still reported on its next record.

If the bit is set again before the channel is idle, the enable clock acts as
above, and the arm in progress and the held events are still finished. An arm
in progress at *t*\ :sub:`w` is decided and forms its event as usual, and the
triggers and marks from before *t*\ :sub:`w` still flag that event. The arm
makes no sample from *t*\ :sub:`w` on busy, and a trigger it ends in starts
no hold-off.

Register map
------------

Every register is 32 bits wide and word aligned. An access completes with
exactly two wait states: ``pready`` is high in the third clock of the access
phase. A write takes effect at the end of that clock. A read returns the
contents as they stand in the clock before the one with ``pready``, the second
clock of the access phase. ``pstrb`` selects the
bytes written, and a write with ``pstrb`` = 0 to a writable register is a
legal no-op.

``pslverr`` is asserted with ``pready`` when:

* the address is not mapped, including channel windows at or above
  ``NUM_CHANNELS``;
* ``paddr[1:0]`` is not 0;
* a write targets a read-only register or a snapshot, whatever ``pstrb``
  is;
* a write to the threshold window has ``pstrb`` other than 4'b1111.

An access with an error changes nothing and reads 0.

Values written to a field outside its range are clamped when stored, and
reading the field returns the clamped value. Field bits not listed read 0 and
ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x534C4B50
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00100100 (16 channels)
     - [7:0] minor 0, [15:8] major 1, [23:16] ``NUM_CHANNELS``
   * - 0x0008
     - ``CONTROL``
     - RW
     - 0
     - [0] ``RUN``
   * - 0x000C
     - ``ENABLE``
     - RW
     - 0
     - [N-1:0] channel enable
   * - 0x0010
     - ``APPLY``
     - W1S
     - 0
     - [N-1:0] write 1 to request; read gives the pending bits
   * - 0x0014
     - ``COMMAND``
     - WO
     - 0
     - [0] ``SNAPSHOT``, [1] ``SNAPSHOT_CLEAR``, [2] ``SWAP``,
       [3] ``SYNC_ARM``; reads 0
   * - 0x0018
     - ``STATUS``
     - RO, W1C
     - 0x20
     - [0] ``ACTIVE_BANK``, [1] ``BANK_VALID``, [2] ``SYNC_ARMED``,
       [3] ``SYNC_MISSED`` (W1C), [4] ``SYNC_LOADED`` (W1C), [5] ``IDLE``
   * - 0x001C
     - ``BIN_BASE``
     - RW
     - 8
     - [4:0], 0 to 22
   * - 0x0020
     - ``SYNC_VALUE_LO``
     - RW
     - 0
     - bits 31:0 of the sync load value
   * - 0x0024
     - ``SYNC_VALUE_HI``
     - RW
     - 0
     - [15:0] bits 47:32 of the sync load value
   * - 0x0028
     - ``SNAP_NOW_LO``
     - RO
     - 0
     - bits 31:0 of ``now`` at the last snapshot
   * - 0x002C
     - ``SNAP_NOW_HI``
     - RO
     - 0
     - bits 63:32 of ``now`` at the last snapshot
   * - 0x0100 + 4 *q*
     - ``FRACTION_TABLE[q]``
     - RW
     - *q*
     - [5:0] corrected fraction for raw fraction *q*, *q* = 0 to 63
   * - 0x0800 + 4 *i*
     - ``THRESHOLD[i]``
     - RW
     - unknown
     - inactive bank word *i* = 32 *c* + bin: [15:0] ``LOW``,
       [31:16] ``HIGH``

``STATUS`` bits 0 to 2 and 5 are read-only. A write to ``STATUS`` is never an
error, whatever ``pstrb`` is, and with ``pstrb[0]`` set it clears the W1C bits
written as 1. ``STATUS.IDLE`` is 1 in a clock in which nothing is in flight
and ``RUN`` was 0 in the clock before, so it reads 0 whenever ``RUN`` is 1,
even with no channel enabled.

A ``COMMAND`` write may set several bits, and each of them acts. ``SNAPSHOT``
together with ``SNAPSHOT_CLEAR`` acts as ``SNAPSHOT_CLEAR``.

The threshold window always reaches the inactive bank. After a ``SWAP``, it
reaches the bank that was active before. Software fills the inactive bank,
then swaps, and may then fill the other bank for the next swap.

Per-channel registers
~~~~~~~~~~~~~~~~~~~~~

Channel *c* has a window at 0x1000 + 0x100 *c*. Offsets 0x00 to 0x20 are the
shadow settings (RW). Offsets 0x40 to 0x60 hold the same fields of the active
set (RO).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Bits
     - Range
     - Reset
   * - 0x00
     - ``INPUT``
     - ``POLARITY``
     - 0
     - 0, 1
     - 0
   * - 0x04
     - ``TRIGGER``
     - ``THRESHOLD``
     - 13:0
     - 1 to 16383
     - 50
   * - 0x04
     - ``TRIGGER``
     - ``RISE``
     - 19:16
     - 1 to 15
     - 2
   * - 0x04
     - ``TRIGGER``
     - ``CFD_DELAY``
     - 23:20
     - 1 to 15
     - 2
   * - 0x04
     - ``TRIGGER``
     - ``CFD_FRACTION``
     - 31:24
     - 0 to 255 (Q0.8)
     - 77
   * - 0x08
     - ``TIMING``
     - ``MIN_WIDTH``
     - 3:0
     - 1 to 15
     - 2
   * - 0x08
     - ``TIMING``
     - ``HOLDOFF``
     - 25:16
     - 16 to 1023
     - 32
   * - 0x0C
     - ``GATE_A``
     - ``PRE``
     - 5:0
     - 0 to 32
     - 8
   * - 0x0C
     - ``GATE_A``
     - ``SHORT``
     - 24:16
     - 1 to 256
     - 20
   * - 0x10
     - ``GATE_B``
     - ``TAIL``
     - 7:0
     - 0 to 255
     - 20
   * - 0x10
     - ``GATE_B``
     - ``LONG``
     - 24:16
     - 1 to 256
     - 200
   * - 0x14
     - ``BASELINE``
     - ``BL_SHIFT``
     - 3:0
     - 0 to 15
     - 6
   * - 0x14
     - ``BASELINE``
     - ``BL_WINDOW``
     - 29:16
     - 0 to 16383
     - 32
   * - 0x18
     - ``EXCURSION``
     - ``EXC_TIME``
     - 15:0
     - 0 to 65535
     - 1024
   * - 0x1C
     - ``PILEUP``
     - ``PU_SMOOTH``
     - 3:0
     - 1 to 8
     - 2
   * - 0x1C
     - ``PILEUP``
     - ``PU_K``
     - 15:8
     - 0 to 255 (Q4.4)
     - 0x80
   * - 0x20
     - ``TAIL_WINDOW``
     - ``TAIL_WINDOW``
     - 11:0
     - 0 to 4095
     - 0

Status words of channel *c*, at the same window:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Shows sample *t* from clock
   * - 0x80
     - ``BASELINE_STATUS``
     - RO
     - [23:0] baseline *B*, Q14.10
     - *t* + 10, for an evaluated sample *t*
   * - 0x84
     - ``NOISE_STATUS``
     - RO
     - [23:0] noise estimate *N*, Q14.10
     - *t* + 10, for an evaluated sample *t*
   * - 0x88
     - ``STUCK``
     - W1C
     - [13:0] stuck-at-0 bits, [29:16] stuck-at-1 bits
     - *t* + 2, for the last sample *t* of a window and for an enable clock
       *t*
   * - 0x8C
     - ``CHANNEL_STATUS``
     - RO
     - [0] ``EXCURSION``, [1] ``WARMUP``, [2] ``SETTLED``, [3] ``IDLE``
       (nothing of this channel in flight; see `Time base and sync`_)
     - ``EXCURSION`` and ``SETTLED`` *t* + 10, for an evaluated sample *t*.
       ``WARMUP`` *t* + 2, for every sample *t*. ``IDLE`` the state of the
       clock read.

A read returns the effect of sample *t* when its second access-phase clock
is the clock in the last column or later. Fields with the same entry change
in the same clock. Fields with different entries can show the effects of one
sample in different clocks, for example ``WARMUP`` and ``SETTLED`` at the seed
sample of a warm-up.

Counters of channel *c*, each read from its snapshot (see `Counters`_):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0xA0
     - ``TRIGGERS``
     - RO
     - snapshot, 32 bits
   * - 0xA4
     - ``REJECTED``
     - RO
     - snapshot, 32 bits
   * - 0xA8
     - ``LOST``
     - RO
     - snapshot, 32 bits
   * - 0xAC
     - ``DROPPED``
     - RO
     - snapshot, 32 bits
   * - 0xB0
     - ``GAMMA``
     - RO
     - snapshot, 32 bits
   * - 0xB4
     - ``NEUTRON``
     - RO
     - snapshot, 32 bits
   * - 0xB8
     - ``AMBIGUOUS``
     - RO
     - snapshot, 32 bits
   * - 0xBC
     - ``INVALID``
     - RO
     - snapshot, 32 bits
   * - 0xC0
     - ``PILEUP_FLAGGED``
     - RO
     - snapshot, 32 bits
   * - 0xC4
     - ``OVER_RANGE``
     - RO
     - snapshot, 32 bits
   * - 0xC8
     - ``MISSING``
     - RO
     - snapshot, 32 bits
   * - 0xCC
     - ``LIVE_LO``
     - RO
     - snapshot, live time bits 31:0
   * - 0xD0
     - ``LIVE_HI``
     - RO
     - snapshot, [15:0] live time bits 47:32
   * - 0xD4
     - ``DEAD_LO``
     - RO
     - snapshot, dead time bits 31:0
   * - 0xD8
     - ``DEAD_HI``
     - RO
     - snapshot, [15:0] dead time bits 47:32

Counters
--------

Each counter counts one event per clock at most and wraps modulo its width
(2\ :sup:`32`, or 2\ :sup:`48` for the times). Software reads snapshot copies,
never the live counters.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
     - Counted in clock
   * - ``TRIGGERS``
     - triggers, lost ones included
     - *e* + 6
   * - ``REJECTED``
     - arms rejected by the width test or for lack of a crossing
     - *e* + 6
   * - ``LOST``
     - triggers lost to a full event queue
     - *e* + 14
   * - ``DROPPED``
     - records dropped by the merger
     - two clocks after the refused record arrived at the merger
   * - ``GAMMA`` to ``INVALID``
     - records sent on the output, by class
     - one clock after the handshake of the record's second beat
   * - ``PILEUP_FLAGGED``
     - records sent with any of flag bits 0 to 2
     - one clock after the handshake of the record's second beat
   * - ``OVER_RANGE``, ``MISSING``
     - bad samples while the channel is enabled
     - *t* + 2
   * - ``LIVE``, ``DEAD``
     - enabled clocks, split as below
     - *t* + 6

Here *e* is the decision sample of the trigger or rejected arm, and *t* the
sample counted. One snapshot can therefore split the counts of one trigger or
one sample. A lost trigger is in ``TRIGGERS`` eight clocks before it is in
``LOST``, and a bad sample is in ``OVER_RANGE`` or ``MISSING`` four clocks
before it is in ``LIVE`` or ``DEAD``.

A clock is *enabled* for a channel when ``RUN`` and the channel's ``ENABLE``
bit are both 1. An enabled clock is *dead* when a new pulse could not start a
trigger: the channel is in warm-up, an arm is in progress, the sample is in a
hold-off, the event queue is full, or an ``APPLY`` is pending. The first
sample of an arm is live, and its later samples are dead. Every other enabled
clock is *live*, so ``LIVE`` + ``DEAD`` equals the enabled time.

Conservation: every trigger ends as exactly one record on the output or one
count in ``LOST`` or ``DROPPED``. Summed over any sequence of snapshots and
clears, ``TRIGGERS`` = ``GAMMA`` + ``NEUTRON`` + ``AMBIGUOUS`` + ``INVALID`` +
``LOST`` + ``DROPPED`` once the block is idle.

Snapshot and clear
~~~~~~~~~~~~~~~~~~

``COMMAND.SNAPSHOT`` copies every counter of every channel, and ``now``, into
the readable snapshots at the end of the clock that completes the write.
A snapshot therefore holds every count made in an earlier clock, and none made
in that clock or later. ``COMMAND.SNAPSHOT_CLEAR`` makes the same copy and,
on the same clock edge, loads each counter with that clock's increment (0 or
1). The snapshot holds the count before the increment, so the snapshot plus
the new counter value always equals the old count plus the increment, and no
count is lost or counted twice.

Latency constants
-----------------

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``L_DEC``
     - 16 clocks
     - largest delay from the decision sample *e* to the event opening in
       the integrator
   * - ``L_LOOK``
     - 32 clocks
     - time an event stays open after its last gate sample
   * - ``L_REL``
     - 416 clocks
     - age at which a record may leave the merger

``L_REL`` exceeds the largest delay from a time-stamp sample to the merger:
``PRE`` (32) + ``LONG`` (256) + ``L_LOOK`` + the read and sum pipeline + the
round-robin wait (at most 16 clocks) + the processor pipeline, with at least
32 clocks to spare.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Shadow write completing in the clock of that channel's apply copy
     - The copy takes the shadow as it was before the write. The write lands
       in the shadow only and needs another ``APPLY``.
   * - ``APPLY`` while a channel stays busy
     - The channel stops arming, drains its held events and then applies.
       The pending bit shows the wait, and the blocked clocks are dead time.
   * - ``APPLY`` written while already pending
     - No change; one copy is made.
   * - ``SWAP`` in the clock of a processor table read
     - The read uses the old bank. Events read in later clocks use the new
       one. The record's ``BANK`` bit names the bank used.
   * - APB access to the threshold window around a ``SWAP``
     - APB transfers are serial, so an access before the ``SWAP`` write
       reaches the old inactive bank and an access after it reaches the new
       one.
   * - ``SNAPSHOT_CLEAR`` in the clock of a counter increment
     - The snapshot takes the old count and the counter restarts at the
       increment.
   * - Sync edge with records in flight or ``RUN`` high
     - No load; ``SYNC_MISSED`` is set and the arm is used up.
   * - ``STATUS`` write of 1 to ``SYNC_LOADED`` or ``SYNC_MISSED`` completing
       in the clock in which that bit first shows
     - The bit stays set, because the write was issued before you could read
       the new outcome.
   * - Two records with equal time stamp and fraction
     - Lower channel number first.
   * - Second pulse on a gate edge
     - Matched by onset; see `Event flags`_.
   * - Pulse during warm-up
     - No arm is made. The clocks are dead time, and nothing is counted.
   * - Pulse on a channel that is off
     - No arm is made, and nothing is counted. The clocks are not enabled
       clocks, so they are neither live nor dead.
   * - ``ENABLE`` cleared while a channel holds events
     - The channel finishes them with its samples still flowing and then holds
       still. See `Channel enable`_.
   * - ``ENABLE`` set again before the channel is idle
     - The held events are finished, and the enable clock restarts the
       channel as after reset.
   * - Fraction-correction table written during traffic
     - Each trigger uses the entry as it stands at its lookup. Which triggers
       see the new entry is not defined.
   * - All channels trigger in the same clock
     - Every event is kept. The processor takes one per clock in round-robin
       order, and no event waits more than 16 clocks.
   * - Output stalled
     - Queues fill, and each later record for a full queue is dropped and
       counted. Nothing else is lost.
