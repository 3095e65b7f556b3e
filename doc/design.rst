Salakot-PSD design
==================

This document describes how the block is built. What you see at the ports and
registers is specified in the interface specification, and this document does
not repeat those rules. It is meant for you if you maintain the RTL, time it,
or place it.

Everything runs on ``clk`` with the synchronous reset ``rst_n``. Shared types,
widths, the record layout and the latency constants are in ``slk_pkg``. Units
talk through SystemVerilog interfaces with modports (``slk_*_if``), and
``slk_top`` has flat ports and the parameter ``NUM_CHANNELS``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Count
     - Contents
   * - Input conditioner
     - ``slk_conditioner``, ``slk_baseline``, ``slk_stuck_monitor``
     - per channel
     - input register, polarity, bad samples, warm-up, baseline, noise and
       excursion on even samples, stuck bits
   * - Trigger and timing
     - ``slk_trigger``, ``slk_cfd``, ``slk_interpolator``
     - per channel
     - arming, CFD from the latched level, width test, hold-off, busy
       interval, six-stage crossing divider, fraction-correction lookup
   * - Pile-up detector
     - ``slk_pileup``
     - per channel
     - smoothed second difference, hysteresis from the delayed noise
       estimate, four-state lobe tracker
   * - Gate integrator
     - ``slk_integrator``, ``slk_gate_sums``, ``slk_mark_history``
     - per channel
     - prefix delay line, eight event slots, onset matching, close engine
       with one shared 9 x 24 multiplier
   * - Channel
     - ``slk_channel``
     - per channel
     - the four units above, two delay-line RAMs, apply handshake
   * - Event processor
     - ``slk_event_processor``, ``slk_arbiter``, ``slk_ratio``,
       ``slk_recip_rom``, ``slk_threshold_table``
     - shared
     - round-robin grant, ratio, bin, two threshold banks, class
   * - Event merger
     - ``slk_merger``, ``slk_merger_min``
     - shared
     - 16 record queues in RAM, two head keys per queue in flops, pipelined
       minimum, AXI4-Stream output
   * - Registers
     - ``slk_registers``, ``slk_channel_registers``, ``slk_counters``
     - shared
     - APB4 slave, shadow and active settings, tables, counters and
       snapshots
   * - Time base
     - ``slk_timebase``
     - shared
     - 64-bit ``now``, synchronized sync edge, load decision
   * - Wrappers
     - ``slk_ram_sp``, ``slk_ram_1r1w``, ``slk_sync``
     -
     - RAM macros and synchronizer

Bound checker modules in ``rtl/checkers`` carry the concurrent assertions of
each unit. They are compiled with every simulation on the team simulator and
Verilator and never go to synthesis.

Channel pipeline
----------------

A sample reaches the conditioner's output beat (``slk_sample_if``) two clocks
after the input port. Every later step in the channel refers to the sample's
tick, a 16-bit count of samples since reset, so units can be aligned by tick
instead of by clock. The channel carries no 64-bit time. A trigger and its
event hold the tick of the time-stamp sample, and the event processor turns it
into the 64-bit time stamp. The tick counter in the conditioner must therefore
run in every clock from reset.

The trigger sends an activity beat for each tick exactly ``L_BUSY`` (4) clocks
after its sample beat. The beat says whether the sample is busy, which the
baseline tracker needs before it updates. The baseline update of an even
sample takes two clocks: the first forms the difference to the baseline and
the two window compares, and the second adds the rounded step. Each sample
beat therefore carries the baseline as it stood after every sample up to
``L_BASE`` (8) ticks earlier. The trigger latches the event's baseline from the
beat of tick *n*\ :sub:`a` + 7, which holds the value after the last sample
before the onset because busy samples never update it.

The trigger arms three clocks after the sample beat. The crossing fraction
comes from six compare-and-subtract stages followed by the table lookup, and
the trigger reaches the integrator 12 clocks after the beat of its decision
sample, inside ``L_DEC``.

The pile-up detector sends a mark four clocks after the beat of the sample
that completes it. Its hysteresis uses the noise on the beat of tick *t* - 8,
which is the value after the last evaluated sample at or before *t* - 16.

Each unit keeps its own copy of the settings it uses and loads it when the
beat marked ``applied`` reaches the step that uses it. After reset the channel
marks sample 0 as applied, so every copy starts from the reset values.

Delay line
~~~~~~~~~~

The integrator writes one 32-bit word per sample, the 23-bit prefix sum and
the 9-bit prefix count of bad samples, into two ``fakeram7_256x32`` macros:
even ticks in one, odd ticks in the other. Each macro is written every second
clock and is free for a read on the others, so one read per clock is
available. A closing event makes its four reads in a fixed eight-clock window.

Event slots and closing
~~~~~~~~~~~~~~~~~~~~~~~

Eight slots hold open and closed events. A trigger that finds all eight held
is lost in the clock it arrives. A slot keeps the gate start and the fraction
but not the time-stamp tick, which is the gate start plus ``PRE`` when the
event leaves. ``PRE`` can change only while the channel holds nothing. Marks
and triggers are compared by onset with every held slot as they arrive.
Earlier marks are kept in a 128-sample bitmap of recent onsets, because two
marks can be a few samples apart and the latest one is not always the one
inside a short gate. The previous trigger's onset is kept for
``SECOND_TRIGGER`` against earlier triggers and for ``RIDING``.

The close engine starts ``L_LOOK`` + 1 clocks after the last gate sample has
been written, in trigger order. It reads the four prefix words, forms the
three raw sums, multiplies each gate length by the latched baseline on one
pipelined 9 x 24 multiplier, rounds, saturates and sets the flags. The event
leaves on ``slk_event_if`` 47 clocks after the beat of its last gate sample
(49 after the input port) and waits there for a grant.

Apply handshake
~~~~~~~~~~~~~~~

While ``APPLY`` is pending, the conditioner clears ``arm_allowed`` on each new
sample. The channel counts the clocks of the pending request and reports idle
to the registers once seven clocks have passed, no arm or trigger is in the
trigger unit or its front stages, and the integrator holds nothing. The seven
clocks cover the conditioner and the trigger's front stages, so no sample that
arrived before the request can still start an arm after the copy.

Event processor
---------------

The arbiter grants one requesting channel per clock in round-robin order and
asserts that channel's ``ready`` in the grant clock. The record leaves seven
clocks later with no back-pressure.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - capture the granted event
   * - 2
     - leading one of the total, invalid and tail >= total checks
   * - 3
     - normalize tail and total, energy bin
   * - 4
     - reciprocal ROM read, threshold RAM read of the active bank
   * - 5
     - three partial products of the 24 x 18 multiply, age of the time-stamp
       tick
   * - 6
     - one three-input add of the partial products, low half of ``now`` less
       the age
   * - 7
     - saturate, classify, high half of the time stamp less the borrow, output
       register

The processor counts the tick from reset like the conditioners. The age is
taken against the tick of stage 6, and the stamp is the ``now`` of that clock
less the age. The interface specification gives the bound on the age and the
reason no sync load can fall inside it. ``slk_top`` keeps ``STATUS.IDLE`` low
in the clock after ``RUN`` falls, because the conditioner's input register
still holds a sample that may start an arm, and each channel stays busy for
the ``L_BUSY`` clocks that the trigger's activity beat trails its sample, so
``STATUS.IDLE`` rises in the sixth clock with ``RUN`` at 0 at the earliest.

The reciprocal ROM (``slk_recip_rom``) is generated by
``scripts/gen_recip_rom.py`` and is the only generated RTL file. The two
threshold banks are four ``fakeram7_256x32`` macros. The processor reads only
the active bank and the APB host port reaches only the other, so each macro
has exactly one user in any clock.

Event merger
------------

All 128 records live in four ``fakeregfile_128x64`` macros side by side,
addressed by channel and slot. Each queue keeps its head and second key in
flops with their eligibility, so a pop never waits for a RAM read before the
next choice. The minimum over the sixteen heads is found by a tree of
four-way serial compares, one compare deep per stage. A record is written in
the clock it arrives; a record arriving for a full queue is dropped, even if
that queue pops in the same clock, so that no RAM address is read and written
in one clock. The output stage sends two beats per record and sustains one
record every three clocks with ``m_axis_tready`` high. With no competition a
record's first beat leaves at age ``L_REL`` + 6.

Registers
---------

The APB slave decodes and registers the address and error in the first access
clock, muxes the read word in the second and drives ``pready`` with the
registered word in the third. Counters are 32 bits, and the 48-bit live and
dead times are split into two 24-bit halves with a carry flop. The snapshot
takes the upper half with the pending carry already added, so it equals what a
single 48-bit counter would show.

The merger's sent and drop reports are registered once before they reach the
counters, so a record is counted one clock after its handshake or drop. The
other counters take their strobes in the clock they arrive.

The time base's load and miss strobes set the sticky ``STATUS`` bits, which
hold them from the next clock. A read takes each sticky bit ORed with its
strobe, so the outcome shows in the clock in which ``SYNC_ARMED`` clears.

RAMs and macros
---------------

.. list-table::
   :header-rows: 1

   * - Use
     - Macro
     - Count at 16 channels
   * - Delay lines
     - ``fakeram7_256x32``
     - 32
   * - Threshold banks
     - ``fakeram7_256x32``
     - 4
   * - Record queues
     - ``fakeregfile_128x64``
     - 4

``slk_ram_sp`` and ``slk_ram_1r1w`` map every array over 4,096 bits to these
macros. The simulation models in ``rtl/models`` start with unknown contents.
The define ``SLK_BEHAVIORAL_RAM`` turns both wrappers into flop arrays, which
only the formal proofs use.

Multiplicity analyzer
---------------------

The analyzer has its own top level, ``slk_analyzer_top``, with flat ports,
and shares only the record layout of ``slk_pkg`` with the discriminator. Its
widths, register offsets and latency constants are in ``slk_analyzer_pkg``.
The units talk through one ``slk_analyzer_control_if``, one
``slk_analyzer_event_if``, six ``slk_analyzer_read_if`` (the gate trigger,
RA-enter, RA-leave, A-enter, A-leave and the Rossi trigger), three
``slk_analyzer_increment_if`` and three ``slk_analyzer_host_if``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Input
     - ``slk_analyzer_input``
     - framing, selection, order check, break bit, anchor and ``WARM``,
       history write, counter strobes
   * - History
     - ``slk_analyzer_history``
     - 2048-entry delay line in one RAM, write pointer, six readers with
       eight-entry prefetch buffers, round-robin read grant, full flag
   * - Coincidence gates
     - ``slk_analyzer_gates``
     - four taps stepped against per-trigger thresholds, R+A and A
       multiplicities
   * - Rossi-alpha
     - ``slk_analyzer_rossi``
     - last 32 event times in flops, 32 differences per trigger, one hit per
       clock
   * - Histograms
     - ``slk_analyzer_histogram``
     - one increment per clock with forwarding, saturation, host read slot,
       clear sweep (three instances)
   * - Registers
     - ``slk_analyzer_registers``, ``slk_analyzer_counters``
     - APB4 slave, configuration, commands, measurement cycle, status,
       interrupt, 13 counters

Input pipeline
~~~~~~~~~~~~~~

The input holds the fields of a first beat in flops. Every field the analyzer
uses lies in the first beat, so a record is complete, and sampled with
``ENABLE``, ``RUNNING`` and the configuration, in the clock of its second
beat (*t*\ :sub:`r`). Records can arrive back to back, one every two clocks,
and the pipeline never stalls.

.. list-table::
   :header-rows: 1

   * - Clock
     - Work
   * - *t*\ :sub:`r`
     - channel, class and flag masks, after-loss test, low 35 bits of
       *T* + *L* and *T* + 2\ :sup:`22`
   * - *t*\ :sub:`r` + 1
     - 35-bit halves of the three 70-bit compares (order, break, warm-up),
       high halves of the two sums
   * - *t*\ :sub:`r` + 2
     - compares finished, decision, history write, state update
   * - *t*\ :sub:`r` + 3
     - counter strobes and ``lost`` from flops (``L_COUNT``)
   * - *t*\ :sub:`r` + 4
     - ``WARM`` seen by the registers (``L_WARM``)

The full-width compares need no subtractor in the decision loop. When an
event is stored, the input keeps its time, its time plus 2\ :sup:`22` (the
break threshold) and, for a new anchor, its time plus *L* (the warm-up
threshold). Each sum was formed for every record in the two clocks before
its decision, on 71 bits so that it cannot wrap. A later record then compares
its own time with the three kept values. Because records are at least two
clocks apart, the decision of one record is in the state flops before the
first compare clock of the next, so the two-clock compare needs no
forwarding.

The look-back *L* is the larger of 64 (*D* + *P* + *G*) and
512 x 2\ :sup:`ROSSI_SHIFT`. At most it is 64 x 40,957 = 2,621,248 units,
below the break gap of 2\ :sup:`22` = 4,194,304 units, so a 22-bit value
holds it. It is formed from the configuration in two registered steps. The
configuration can only change while the analyzer is disabled, and the APB
write that enables it completes at least three clocks after the last
configuration write, so *L* has settled before the first enabled record.

The history reports ``full`` from its own flops in the clock of the write, and
the input turns it into a drop with one gate, so nothing of the decision
reaches the history's RAM address. The decision state (last stored time,
anchor, ``WARM``) is cleared in every clock in which ``ENABLE`` is 0. A record
whose clock is that of an ``ENABLE`` write still makes its decision and
strobes two clocks later, and its write is ignored by the emptied history.
``input_busy`` covers the two compare clocks of a record that was sampled
with ``RUNNING`` set.

History prefetch
~~~~~~~~~~~~~~~~

Each reader offers the head of its own buffer of ``PREFETCH_DEPTH`` (8)
entries in flops. A clock without a write grants the RAM, round robin, to a
reader that has an unread written entry and space for it, counting the read
in flight, and the entry is offered two clocks after the grant. A pop frees
space from the next clock on, so the readers' ``ready`` never reaches the RAM
address. At long gates a tap can take many steps for one trigger while the
other readers wait with full buffers. Eight entries let the readers fetch that
far ahead while the gate engine is busy. The RAM then stays busy through a
backlog, and an event costs the RAM's 7 clocks at every gate setting.

Registers and cycle
~~~~~~~~~~~~~~~~~~~

The APB slave decodes the address in the first access clock. A register
access reads its word, or judges its write, in the second clock and drives
``pready`` from a flop in the third. A histogram access raises
``read_request`` from a flop in the second clock, takes ``read_data`` in the
fourth and drives ``pready`` in the fifth. A write is judged against the
state that the cycle and sweep flops will hold in the ``pready`` clock, which
is their next state in the clock before, because no other write can take
effect in between. So ``pslverr`` also comes from a flop. The commands are
registered in the same way and act in the ``pready`` clock.

Each 64-bit counter is two 32-bit halves with a carry flop between them. A
read of the low word copies the high half and the pending carry into the
shared holding register, and a read of the high word returns their sum, so
the pair equals what one 64-bit counter would hold. The gate and Rossi reports are registered once before they are
counted, to keep the engines' output logic out of the counter adds. The input strobes
come from flops and are counted in the clock they arrive, which fixes
``L_COUNT``.

The preset is counted down in two 24-bit halves, and the cycle ends in the
clock in which the count is 1. The end of draining is found without 64-bit
compares. Two 14-bit counts of outstanding triggers (one for each engine)
go up with every trigger strobe and down with every ``gate_done`` or
``rossi_done``. Draining ends in a clock in which both counts are 0, no
trigger strobe is pending, ``input_busy`` is low and all three histograms
report ``idle``. The history holds at most 2048 unread triggers and each engine
works on one more, so 14 bits are ample.

Analyzer RAMs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Use
     - Macro
     - Count
   * - History
     - ``fakeram7_2048x39``
     - 1
   * - R+A and A histograms
     - ``fakeregfile_128x64``
     - 2
   * - Rossi histogram
     - ``fakeregfile_128x64``
     - 2

The RAMs are reached only through ``slk_ram_sp`` and ``slk_ram_1r1w``. The
histogram bins start with unknown contents and are zeroed by the clear
sweep, which the registers hold for ``CLEAR_CLOCKS`` (256) clocks.

Gain-stabilization engine
-------------------------

The gain engine has its own top level, ``slk_gain_top``, with flat ports and
no RAM macro. Its widths, register offsets and latency constants are in
``slk_gain_pkg``, and it shares only the record layout with the
discriminator. The units talk through ``slk_gain_config_if`` (the settings,
``tracking`` and host code writes from the registers), ``slk_gain_hit_if``
(one selected record and its side), ``slk_gain_update_if`` (one acting batch
and its imbalance), ``slk_gain_count_if`` (counter strobes and sticky events)
and ``slk_gain_status_if`` (the channel state, counts and accumulators that
the registers read). Each unit's port for the settings is named
``settings``, because ``config`` is a keyword of the language.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Input
     - ``slk_gain_input``
     - framing, selection, exact window compare, record counter strobes
   * - Tracker
     - ``slk_gain_tracker``, ``slk_gain_tracker_channel``
     - event alignment, shared tick, 16 channel instances with counts,
       batch end, deadband, run guard, settle and timer
   * - Loop
     - ``slk_gain_loop``
     - one update pipeline, accumulators, ``gain_code`` and ``gain_strobe``
   * - Registers
     - ``slk_gain_registers``, ``slk_gain_counters``
     - APB4 slave, settings and write rules, status and interrupt, ten
       64-bit counters

Gain input
~~~~~~~~~~

``slk_gain_input`` frames the beats with the analyzer's rules and holds the
channel, class and flags of each first beat. In the record's own clock
*t*\ :sub:`r` it selects the record with the settings of that clock and
reads the channel's ``PEAK`` and ``HALF_WIDTH``. The window compare then runs
in three stages and the hit leaves a register in *t*\ :sub:`r` + ``L_HIT``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Work
   * - *t*\ :sub:`r`
     - selection, 16-way read of *P* and *H*, low 17 bits of *P* - *H* and
       *P* + *H* with their borrow and carry
   * - *t*\ :sub:`r` + 1
     - high 17 bits of both bounds, so each bound is exact on 34 signed bits
   * - *t*\ :sub:`r` + 2
     - *E* compared with *P* - *H*, *P* and *P* + *H*, side chosen
   * - *t*\ :sub:`r` + 3
     - hit to the tracker

``s_axis_tready`` is ``rst_n`` itself, as in the analyzer, because it must be
high in clock 0 and a register behind the synchronous reset is still low
then. The counter strobes for ``RECORDS``, ``SELECTED`` and
``FRAME_ERRORS`` pass through a delay line to *t* + ``L_COUNT`` - 1.

Gain tracker
~~~~~~~~~~~~

``slk_gain_tracker`` delays the live ``tracking``, the host code write and
its own tick by ``L_HIT`` + 1 clocks and registers the hit once, so that all
events of record time *τ* reach the channels together in clock *τ* + 4. Each
of the 16 channels is an instance of ``slk_gain_tracker_channel`` with its own
decision logic, so no channel select lies in the recurrence. A channel
applies the events of one record time in one clock, in the order of the
specification: stop (a start needs no clear, because a channel that does not
track holds zero counts and ticks), the code write's settle, the record,
then the tick. Its counter strobes and the update leave registers in
*τ* + 5, and the update is gated there with the live ``tracking`` of the
channel, having already been checked against clocks *τ* + 1 to *τ* + 4. The
shown state passes through one more register per channel and reaches the
registers in *τ* + ``L_COUNT``. ``BATCHES`` is counted a clock after the batch
end from a registered flag, so it skips that register and keeps its 32-bit
increment out of the decision.

Records of one channel are at least two clocks apart, so the state written
at the end of clock *τ* + 4 is read by the channel's next record in *τ* + 6
at the earliest. Everything the decision needs is held ready in registers:
the count *L* + *R* compared with 2\ :sup:`B` - 1, the imbalance *e* compared
with four deadband bounds prepared from ``DEADBAND`` (one pair for a last
record on each side), and ``RUN`` compared with ``RUN_LIMIT`` - 1. The
settle is a down counter per channel that holds, for the next record time,
the clocks still to be skipped, with a registered flag that says whether it
is nonzero. A code write loads ``SETTLE`` - 1 at once. A batch end that sends
an update sets a pending bit, and the counter loads ``SETTLE`` - 2 one clock
later, which keeps the batch decision off the 32-bit counter. No record of
the channel can arrive in that clock, and ``SETTLING`` is formed from the
pending bit meanwhile. A record is skipped when the flag is set, so with
``SETTLE`` = 0, 1 or 2 a record two clocks after a batch end is counted and
with ``SETTLE`` = 3 it is skipped. The counter runs whether or not the
channel tracks, so a code write's settle started before ``TRACK`` is set
still applies.

Gain loop
~~~~~~~~~

One pipeline in ``slk_gain_loop`` serves all 16 channels. It takes an update
from the tracker in clock *t*\ :sub:`b` + ``L_TRACK`` and writes the new
accumulator at the end of clock *t*\ :sub:`b` + ``L_UPDATE`` - 1, so the
code, ``AT_LIMIT`` and the strobe show in *t*\ :sub:`b` + ``L_UPDATE``. An
update can enter in every clock and the pipeline never stalls, although
updates arrive at most one every two clocks.

.. list-table::
   :header-rows: 1

   * - Clock
     - Work
   * - *t*\ :sub:`b` + 5
     - magnitude and sign of *e*
   * - *t*\ :sub:`b` + 6
     - each byte of \|\ *e*\ \| times ``LOOP_GAIN``, two 8 by 8 products,
       from a copy of ``LOOP_GAIN`` kept beside the multiplier
   * - *t*\ :sub:`b` + 7
     - sum of the two products, shift right by ``LOOP_SHIFT``
   * - *t*\ :sub:`b` + 8
     - limit to ``MAX_STEP``, direction from the sign and ``POLARITY``,
       ``CODE_MIN`` or ``CODE_MAX`` of the channel in that direction, read
       of the channel's accumulator *A*
   * - *t*\ :sub:`b` + 9
     - *A* + *d* on 26 signed bits, the limit widened to hold *A*
   * - *t*\ :sub:`b` + 10
     - clamp to the widened limit
   * - *t*\ :sub:`b` + 11
     - last tracking check, integer part compared, write, ``UPDATES`` and
       ``LIMIT`` strobes

The step is formed on the magnitude and the sign is applied afterwards, so
the shift rounds toward zero for either sign. Because a step moves the code
in one direction only, the clamp needs one bound, ``CODE_MAX`` widened to
*A* for a step up and ``CODE_MIN`` widened to *A* for a step down.

The accumulator is read three clocks before the write with no bypass, in a
stage of its own because the 16-way select and the add together do not fit
one clock. This is safe because the batch ends of one channel are at least
32 clocks apart and a host write of ``CODE`` cancels the update of its
channel, and the loop's checker asserts both. The checker also asserts that the loop settings and
the channel's limits hold still while the channel's update is in the
pipeline, since they are read in different stages.

Every stage carries a valid bit that is cleared when the channel's
``tracking`` is 0 in that clock, and the write is enabled only if the
channel still tracks in the write clock. The tracker checks the clocks from
*t*\ :sub:`b` + 1 to *t*\ :sub:`b` + ``L_TRACK``, so together they cover
every clock of the cancellation window. A cancelled update leaves the
accumulator, ``AT_LIMIT`` and the counters untouched. A host write of
``CODE`` loads the accumulator with a zero fraction in the clock after its
``pready``, clears ``AT_LIMIT`` and pulses the strobe.

Reset sets every accumulator to ``CODE_RESET`` and the strobe register to
all ones, so every strobe is high in clock 0. A register holds its reset
value in every reset clock as well as in clock 0, so the strobe output is
the register ANDed with ``rst_n`` to keep it low while reset is asserted.
The code outputs are likewise forced to ``CODE_RESET`` while ``rst_n`` is
low, because in the first reset clock the accumulators still hold their
old values.

Registers and counters
~~~~~~~~~~~~~~~~~~~~~~

The APB slave (``slk_gain_registers``) decodes the address in the first
access clock into a target (global page, counter or channel block), a word
slot, a channel and a counter index, all held in flops together with the
access error. In the same clock it takes the addressed channel's ``TRACK``
bit, ``CODE_MIN``, ``CODE_MAX`` and present code into flops. These values
cannot change before the access completes, because settings and ``TRACK``
change only by writes, and a channel's code stands still while its ``TRACK``
bit is 0 (clearing the bit cancels any update before the next access can
start). In the second clock the read word is selected from the global words,
the counter bank or the 16 channel blocks by the registered slot and channel,
and goes into the ``prdata`` flop. No address decode remains on this path.

A write is judged in the second clock as well. The enabled bytes of
``pwdata`` (every byte when ``pstrb`` is 0) are merged into the code or limit
taken in the first clock and compared with the limits, and the global
settings are refused while ``ENABLE`` is 1. ``pslverr`` and the commit strobe
come from flops, so the write lands at the end of the ``pready`` clock. The
stored words take the enabled bytes directly, each channel block merging into
its own flops, and ``BATCH_LOG2`` is clamped to 4 on the way in. An accepted
``CODE`` write with at least one byte enabled raises ``code_write`` in the
``pready`` clock with the merged code from a flop. ``tracking`` is its own
flop, loaded with ``TRACK`` and ``ENABLE`` as they will stand after the write.
The sticky bits take their events in the clock the strobes arrive, an event
winning over a write of one, and ``irq`` is a flop of the masked sticky bits.

The ten 64-bit counters of ``slk_gain_counters`` are each two 32-bit halves
with a carry flop between them, because a 64-bit add does not fit the clock.
Every increment is added at the end of the clock of its strobe, up to 16 for
``TIMEOUTS``. A read of a low word copies the high half and the pending carry
into the shared holding register, and the carry is added to the holding
register in the next clock. A high read, which comes at least three clocks
later, then returns the holding register with no adder in the read path.

Cross-talk and veto filter
--------------------------

The filter has its own top level, ``slk_filter_top``, with flat ports and no
RAM macro. Its widths, register offsets and latency constants are in
``slk_filter_pkg``, and it takes the record field positions from ``slk_pkg``.
The units talk through ``slk_filter_config_if`` (``ENABLE``, the stored
settings as ``rules`` and the ``NEIGHBORS`` masks), ``slk_filter_record_if``
(one framed record with the ``ENABLE`` of its arrival clock and the
first-after-enable bit), ``slk_filter_verdict_if`` (the record with its drop
and tag bits), ``slk_filter_credit_if`` (held beats and the registered
``s_axis_tready``), ``slk_filter_count_if`` (counter strobes) and
``slk_filter_status_if`` (occupancy for the write rule and ``IDLE``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Input
     - ``slk_filter_input``
     - framing, held first beat, first-after-enable bit, record register
   * - Judge
     - ``slk_filter_judge``
     - order check, 17 deadlines, verdict, counter strobes
   * - Output
     - ``slk_filter_output``
     - eight-record FIFO in flops, flag insertion, master port, credit
   * - Registers
     - ``slk_filter_registers``, ``slk_filter_counters``
     - APB4 slave, settings and write rule, status and interrupt, seven
       64-bit counters and 32 per-channel counts

Filter input
~~~~~~~~~~~~

``slk_filter_input`` frames the transferred beats with the analyzer's three
states and keeps the first beat in a 128-bit register. The whole record, the
``ENABLE`` of its arrival clock and the first-after-enable bit are
registered in the arrival clock, so the judge sees them in *a* + 1. The
first-after-enable flop is set in reset and in every clock in which
``ENABLE`` is 0, and cleared by an enabled record, so toggling ``ENABLE``
with no record in between also closes the windows. The input drives
``credit.hold`` in the clock of a held first beat and ``credit.release_held``
in the clock of the beat that discards it, both from the port signals, so the
credit computed in that clock already counts them.

Filter judge
~~~~~~~~~~~~

``slk_filter_judge`` is a fixed pipeline of four stages, one per clock from
*a* + 1 to *a* + 4, that never stalls. Each deadline is held as a 35-bit low
half, a 36-bit high half and an open bit. In *a* + 1 the record's low half
is added to both windows (the 36th bit is the carry) and both halves of its
key are compared with the previous key. The source, target and veto tests
and the channel's ``NEIGHBORS`` mask are taken in the same clock. In
*a* + 2 the order error is completed, the high halves are incremented by the
carries, and both key halves are compared with all 17 deadlines. In *a* + 3
the halves are combined with the open bits into the hits, the verdict is
formed, and the deadlines are closed and updated at the end of the clock.
The verdict and the strobes leave from flops in *a* + 4.

The previous key is replaced at the end of *a* + 1 and the deadlines at the
end of *a* + 3, so a record two clocks behind reads both after the update of
every earlier record, with no forwarding. The deadline values and the
previous key have no reset. They are read only after an enabled record has
written them, because the first enabled record after a reset is always a
first-after-enable record, which closes every deadline and skips the order
check. Synthesis of the judge alone put the widest register-to-register
stage, the 17 compares of *a* + 2, about 490 ps inside the 2 ns clock at the
slow corner.

``status.busy`` is the OR of the enabled-record bits of the four stages and
of the record register, which is what the write rule locks on. Settings are
read in *a* + 1 and *a* + 3 and cannot change in between.

Filter output
~~~~~~~~~~~~~

``slk_filter_output`` keeps the kept records, with their flags ORed in, in
eight 256-bit entries of flops. The head entry stays in the FIFO until its
second beat is transferred, so the FIFO count is the count *C* of the
credit rule, and the master port's data, valid and last come from
registers loaded from the head. The unit also keeps *P*, the records
accepted and not yet stored or dropped, and loads the ``s_axis_tready``
register with *C* + *P* + 1 <= 8 computed on their next values. The
registers of ``s_axis_tready`` and ``m_axis_tvalid`` still hold their old
values in the first clock of a reset, so both ports are ANDed with
``rst_n``.

Filter registers
~~~~~~~~~~~~~~~~

``slk_filter_registers`` judges an access in the clock before ``pready``
and drives ``pready``, ``pslverr`` and ``prdata`` from flops. A settings
write is refused when ``ENABLE`` or ``status.busy`` is 1 in that clock. Count
strobes reach the counters through short delay lines, so that every count
shows ``L_COUNT`` clocks after its event: the input and output strobes come
a clock after their event, the judge strobes in *a* + 4. The seven 64-bit
counters of ``slk_filter_counters`` are split into 32-bit halves with a
carry flop, and because each only adds one, the carry is the low half all
ones and counting. The 32 per-channel counts share one saturating
incrementer of each kind. The addressed channel's count is read in the
clock of the strobe and written back in the next, which is safe because
verdicts come at least two clocks apart.
