Salakot-PSD multiplicity analyzer interface specification
=========================================================

The multiplicity analyzer takes the discriminator's record stream, keeps the
selected neutron events in a delay line, and builds the three distributions
of a neutron multiplicity counter: the R+A and A multiplicity histograms of a
shift-register coincidence gate pair, and a Rossi-alpha histogram of time
differences. It has its own top level, ``slk_analyzer_top``, and needs no
discriminator instance, only a stream in the record layout of the
*Salakot-PSD interface specification* (section Record format).

This document describes what you see at the ports and registers of
``slk_analyzer_top``. It is the reference for the analyzer's testbench and
transaction-level model, and it decides any disagreement between them and the
RTL.

Clock, reset and time
---------------------

Everything runs on ``clk`` (500 MHz). ``rst_n`` is a synchronous, active-low
reset of the whole analyzer, including its APB slave. There is one reset
domain. Clock *t* is the *t*-th clock after reset, counted so that the first
clock in which ``rst_n`` is high is *t* = 0.

Event time is kept in units of 1/64 sample (31.25 ps). A record's event time
is

   *T* = 64 *S* + *F*

where *S* is the record's full 64-bit time stamp (``TS`` and ``TS_EXT``) and
*F* its 6-bit fraction. *T* is 70 bits wide. All comparisons of event times in
this document are of the full 70-bit values unless stated otherwise.

Ports
-----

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
   * - ``s_axis_tvalid``
     - in
     - 1
     - Record beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - High in every clock out of reset, low while ``rst_n`` is low
   * - ``s_axis_tdata``
     - in
     - 128
     - Record beat
   * - ``s_axis_tlast``
     - in
     - 1
     - High on the second beat of each record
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
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while a masked-in sticky status bit is set

A beat is transferred in every clock in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. The analyzer never stalls its source.

Connection beside a readout
~~~~~~~~~~~~~~~~~~~~~~~~~~~

To place the analyzer beside another sink of the discriminator's output (a
readout that applies back-pressure), join the two sinks as a broadcast:

* ``s_axis_tvalid`` = ``m_axis_tvalid`` AND readout ``tready``;
* ``s_axis_tdata`` and ``s_axis_tlast`` = the discriminator's ``m_axis_tdata``
  and ``m_axis_tlast``;
* the discriminator's ``m_axis_tready`` = readout ``tready``.

The analyzer then sees every beat exactly once, in the clock in which the
readout takes it. Driving ``s_axis_tvalid`` from ``m_axis_tvalid`` alone is
wrong: a beat held for several clocks by the readout would be taken several
times and would break the record framing.

Reset
~~~~~

While ``rst_n`` is low, ``s_axis_tready`` is low, ``pready`` and ``pslverr``
are low, ``irq`` is low and no beat or APB access is accepted. A reset clears
every register to its reset value in `Register map`_, clears every counter and
sticky status bit, empties the history, the engines and the Rossi window, and
puts the record framing into its first-beat state. The histogram RAMs are not
cleared: their contents are unknown until a ``CLEAR`` completes, and you must
issue ``CLEAR`` after reset before the first measurement cycle.

In clock 0 the analyzer is fully operational: a beat offered in clock 0 is
transferred, and an APB transfer whose setup phase is in clock 0 completes
normally. An APB transfer that was under way when reset was asserted is
abandoned.

Records
-------

Framing
~~~~~~~

A record is two beats, the second with ``s_axis_tlast`` high. The analyzer
frames records from the transferred beats with three states:

.. list-table::
   :header-rows: 1

   * - State
     - Beat with ``tlast`` = 0
     - Beat with ``tlast`` = 1
   * - first beat
     - held as the first beat; go to second beat
     - framing error, beat discarded; stay
   * - second beat
     - framing error, both beats discarded; go to resync
     - record complete; go to first beat
   * - resync
     - discarded; stay
     - discarded; go to first beat

Each framing error counts once in ``FRAME_ERRORS``; the beats discarded in
resync are not counted again. Framing runs whether or not the analyzer is
enabled, so that enabling it in mid-stream finds the record boundaries, but
nothing is counted or stored while ``ENABLE`` is 0.

The clock of a record, *t*\ :sub:`r`, is the clock in which its second beat is
transferred. Every decision about a record is made with the control state
(``ENABLE``, the cycle state and the configuration) in force in its clock.

Fields used
~~~~~~~~~~~

The analyzer reads these fields of a record and ignores the rest:

.. list-table::
   :header-rows: 1

   * - Field
     - Record bits
     - Use
   * - ``TS``
     - [47:0]
     - time stamp, low 48 bits of *S*
   * - ``FRAC``
     - [53:48]
     - fraction *F*
   * - ``CHANNEL``
     - [59:56]
     - channel mask
   * - ``CLASS``
     - [86:85]
     - class mask
   * - ``FLAGS``
     - [103:88]
     - flag reject mask and ``AFTER_LOSS`` (flag bit 10, record bit 98)
   * - ``TS_EXT``
     - [127:112]
     - time stamp, high 16 bits of *S*

Selection
~~~~~~~~~

While ``ENABLE`` is 1, every framed record counts in ``RECORDS`` and is then
tested:

1. *Upstream loss.* If its channel bit is set in ``CHANNEL_MASK`` and it
   carries ``AFTER_LOSS``, it counts in ``UPSTREAM_LOSS``, sets the sticky
   ``LOST`` status bit and moves the anchor (see `Anchor and warm-up`_). This
   test comes before selection, so an after-loss flag on a record that the
   class or flag masks reject is still seen. Records of channels outside
   ``CHANNEL_MASK`` never count here.
2. *Selection.* The record is selected when its channel bit is set in
   ``CHANNEL_MASK``, its class bit is set in ``CLASS_MASK`` (bit *k* for class
   code *k*), and none of its flags is set in ``FLAG_REJECT_MASK``. Only
   selected records are events, and each counts in ``SELECTED``.
3. *Order.* A selected event whose *T* is smaller than that of the last stored
   event is an order error: it is dropped and counts in ``ORDER_ERRORS``.
   Equal times are allowed and keep their arrival order. The first selected
   event after ``ENABLE`` is set has no last stored event and is never an order
   error.
4. *Space.* An event that finds the history full is dropped, counts in
   ``HISTORY_DROPS``, sets ``LOST`` and moves the anchor.
5. *Store.* Otherwise the event is stored and counts in ``STORED``.

So every selected record is exactly one stored event, one history drop or one
order error.

Break
~~~~~

A stored event carries the break bit when its *T* minus the *T* of the
previous stored event is 2\ :sup:`22` units (65,536 samples) or more, and the
first event stored after ``ENABLE`` is set always carries it. A break is longer
than any look-back (see `Anchor and warm-up`_), so no event before a break lies
in a gate or Rossi window of a trigger at or after it.

The history keeps only the low 37 bits of *T*. The engines compare stored
times only between events with no break between them, and every difference
they form is far below 2\ :sup:`36` units, so the comparisons are exact however
long the run or the gaps.

Anchor and warm-up
~~~~~~~~~~~~~~~~~~

The look-back of the current configuration is

   *L* = max(64 (``LONG_DELAY`` + ``PREDELAY`` + ``GATE``), 512 x 2\ :sup:`ROSSI_SHIFT`)

in units. The *anchor* is the first event stored after ``ENABLE`` is set,
after a history drop, or after an upstream loss; a stored record that itself
carries the after-loss flag that moved the anchor becomes the new anchor.
A move of the anchor clears ``WARM``.

``WARM`` is set by the first stored event with *T* - *L* >= *T*\ :sub:`anchor`
and stays set until the anchor moves or ``ENABLE`` is cleared. A stored event
is *counted* when the measurement cycle is running in its clock (``RUNNING``
= 1 in clock *t*\ :sub:`r`) and ``WARM`` is set after the event itself has
been tested. So the event that sets ``WARM`` is counted when the cycle runs,
and the anchor is never counted.

Changes of ``WARM`` caused by a record are seen in ``STATUS`` and by
``RUN_CLOCKS`` from clock *t*\ :sub:`r` + 4 on (``L_WARM`` = 4). Clearing
``ENABLE`` clears ``WARM`` from the clock after the write.

Coincidence gates
-----------------

Every stored event *j* is a trigger, in the order stored. With predelay *P*,
gate *G* and long delay *D* in samples (the registers ``PREDELAY``, ``GATE``
and ``LONG_DELAY``), the R+A gate of trigger *j* holds the earlier stored
events *i* with

   *T*\ :sub:`j` - 64(*P* + *G*) < *T*\ :sub:`i` <= *T*\ :sub:`j` - 64 *P*

and the A gate those with

   *T*\ :sub:`j` - 64(*D* + *P* + *G*) < *T*\ :sub:`i` <= *T*\ :sub:`j` - 64(*D* + *P*).

The R+A multiplicity *RA*\ :sub:`j` and the A multiplicity *A*\ :sub:`j` are the
numbers of events in these gates. Events before the latest break at or before
*j* are never in its gates, and dropped or order-error events are not stored,
so they are in no gate. Because *P* >= 1, the trigger itself and events with
equal time are never in its gates.

For a counted trigger the analyzer adds one to bin min(*RA*\ :sub:`j`, 255) of
the R+A histogram, one to bin min(*A*\ :sub:`j`, 255) of the A histogram, and
*RA*\ :sub:`j` and *A*\ :sub:`j` to the 64-bit sums ``SUM_RA`` and ``SUM_A``.
Uncounted triggers change no histogram or sum.

After a history drop or an upstream loss, once the triggers stored before it
are finished, the gate engine releases every event stored before the loss.
The gates of a counted trigger never reach back to the anchor, so no count
changes. Without the release, a history filled by the A gate of a single
trigger would stay full, because no further event could be stored to move
the gate edges on.

Rossi-alpha
-----------

For each trigger *j* the Rossi window holds the (up to) 32 events stored
immediately before *j* and after the latest break at or before *j*. With
shift *s* = ``ROSSI_SHIFT`` (0 to 6), every event *i* of the window with

   *T*\ :sub:`j` - *T*\ :sub:`i` < 512 x 2\ :sup:`s`

is a hit in bin floor((*T*\ :sub:`j` - *T*\ :sub:`i`) / 2\ :sup:`s`) of the
512-bin Rossi histogram. A difference of 0 lands in bin 0. The window is
*truncated* when it holds 32 events and the oldest of them is a hit: earlier
pairs were missed.

For a counted trigger the analyzer adds one to the bin of each hit, adds the
number of hits to ``ROSSI_PAIRS`` and, when the window is truncated, one to
``ROSSI_TRUNCATED``. The pairs of a truncated window are still added.

Histograms
----------

Each bin is *W* bits wide and saturates at 2\ :sup:`W` - 1, where *W* is the
parameter ``BIN_WIDTH`` of ``slk_analyzer_top``. *W* can be 2 to 32, and the
delivered build has 32. Any other value stops elaboration with an error. An
increment that finds a bin saturated leaves it there and sets the sticky
``SATURATED`` status bit. A bin never wraps.

You read bins through the histogram windows of the register map, one bin per
word, at any time. A read during a measurement cycle returns a live value: it
lies between the bin's value at the start of the access and its value at the
end. Every read of a histogram window completes with exactly four wait states
(``pready`` high in the fifth clock of the access phase), whatever the
traffic. The analyzer achieves this by giving a pending host read the next
read slot of the histogram RAM and holding the increment input for that clock.

``CLEAR`` zeroes every bin and every counter. The bins are cleared by a sweep
that lasts exactly 256 clocks, during which ``CLEARING`` is set. A read of a
histogram window while ``CLEARING`` is set returns 0.

Measurement cycle
-----------------

The cycle states are idle, running, draining and done:

* ``START`` starts a cycle: ``RUNNING`` is 1 from the clock after the write and
  ``DONE`` is cleared.
* The cycle ends after ``PRESET`` clocks, so ``RUNNING`` is 1 in exactly
  ``PRESET`` clocks, or at ``STOP``, after the clock of the write. ``PRESET`` =
  0 means the cycle runs until ``STOP``.
* After the end the engines finish every counted trigger already stored or on
  its way into the history. ``DRAINING`` is set from the clock after the end
  until the last of these triggers has reached its histograms and sums, and
  then ``DONE`` is set. From then on the histograms and counters of the cycle
  are final. Events that arrive while the analyzer is draining or idle are
  stored as uncounted events.

``RUN_CLOCKS`` in clock *t* counts the clocks before *t* in which ``RUNNING``
and ``WARM`` were both set. ``TRIGGERS`` counts the counted triggers as they
are stored.

Commands and control changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command or control change is judged by the state in the clock in which its
write completes (the clock with ``pready``). A refused write ends with
``pslverr`` and changes nothing.

.. list-table::
   :header-rows: 1

   * - Request
     - Accepted when
     - Effect
   * - ``START``
     - ``ENABLE`` = 1, not running, not draining, not clearing
     - starts a cycle, clears ``DONE``
   * - ``STOP``
     - running
     - ends the cycle after this clock
   * - ``CLEAR``
     - not running, not draining
     - starts the clear sweep; every counter is 0 after this clock; during a
       sweep it starts the 256 clocks again
   * - change of ``ENABLE`` in ``CTRL``
     - not running, not draining
     - 0 to 1: history empty, next stored event is the anchor; 1 to 0: history
       emptied, engines idle, ``WARM`` cleared
   * - write of a configuration register
     - ``ENABLE`` = 0
     - new value

A ``COMMAND`` write with no command bit set is a legal no-op; one with more
than one command bit set is refused. A ``CTRL`` write that keeps ``ENABLE`` as
it is (changing only the interrupt mask) is always accepted. ``STOP`` in the
last running clock of a preset cycle is accepted and ends the cycle as the
preset does; ``STOP`` in the clock after it is refused.

A record whose clock is the clock of an ``ENABLE`` write is handled under the
old value: when ``ENABLE`` goes to 0 it is handled (counted, stored) before the
history is emptied.

Registers
---------

Access timing and errors
~~~~~~~~~~~~~~~~~~~~~~~~

Every register is 32 bits wide and word aligned. An access to a register
completes with exactly two wait states (``pready`` high in the third clock of
the access phase); an access to a histogram window completes with exactly
four. A write takes effect at the end of the clock with ``pready``. A register
read returns the contents as they stand in the clock before the one with
``pready``. ``pstrb`` selects the bytes written; a write with ``pstrb`` = 0 to
a writable register is a legal no-op, and command and write-one-to-clear bits
are taken only from enabled bytes. A write of a configuration register while
``ENABLE`` is 1 is refused whatever ``pstrb`` is.

``pslverr`` is asserted with ``pready`` when:

* the address is not mapped, or ``paddr[1:0]`` is not 0;
* a write targets a read-only register, a counter or a histogram window,
  whatever ``pstrb`` is;
* a write is refused by the rules of `Commands and control changes`_.

An access with an error changes nothing and reads 0. Values written to a
field outside its range are clamped when stored and read back clamped. Field
bits not listed read 0 and ignore writes.

Register map
~~~~~~~~~~~~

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
     - 0x534C4B41
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00000100
     - [7:0] minor 0, [15:8] major 1
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``; [8] ``IRQ_DONE``, [9] ``IRQ_LOST``, [10]
       ``IRQ_SATURATED`` interrupt mask
   * - 0x000C
     - ``COMMAND``
     - WO, reads 0
     - 0
     - [0] ``START``, [1] ``STOP``, [2] ``CLEAR``
   * - 0x0010
     - ``STATUS``
     - RO, W1C
     - 0
     - [0] ``ENABLED``, [1] ``WARM``, [2] ``RUNNING``, [3] ``DRAINING``, [4]
       ``CLEARING``; sticky: [8] ``DONE``, [9] ``LOST``, [10] ``SATURATED``
   * - 0x0014
     - ``CHANNEL_MASK``
     - RW, config
     - 0xFFFF
     - [15:0] one bit per channel
   * - 0x0018
     - ``CLASS_MASK``
     - RW, config
     - 0x2
     - [3:0] one bit per class code (reset: neutron only)
   * - 0x001C
     - ``FLAG_REJECT_MASK``
     - RW, config
     - 0
     - [15:0] one bit per record flag
   * - 0x0020
     - ``PREDELAY``
     - RW, config
     - 16
     - [11:0] *P* in samples, 1 to 4095 (0 is stored as 1)
   * - 0x0024
     - ``GATE``
     - RW, config
     - 1024
     - [11:0] *G* in samples, 1 to 4095 (0 is stored as 1)
   * - 0x0028
     - ``LONG_DELAY``
     - RW, config
     - 16384
     - [14:0] *D* in samples, 0 to 32767
   * - 0x002C
     - ``ROSSI_SHIFT``
     - RW, config
     - 6
     - [2:0] *s*, 0 to 6 (7 is stored as 6)
   * - 0x0030
     - ``PRESET_LO``
     - RW, config
     - 0
     - [31:0] cycle length in clocks, low word
   * - 0x0034
     - ``PRESET_HI``
     - RW, config
     - 0
     - [15:0] cycle length in clocks, high bits

``STATUS`` bits [4:0] read the current state: ``ENABLED`` is ``ENABLE``,
``RUNNING`` and ``DRAINING`` the cycle states, ``CLEARING`` the sweep. The
sticky bits are set by their events and cleared by writing one to them;
``START`` also clears ``DONE``. An upstream loss or a history drop sets
``LOST`` in clock *t*\ :sub:`r` + ``L_COUNT`` of its record, the clock in
which that record's counts reach the counters, so ``LOST`` stands from clock
*t*\ :sub:`r` + ``L_COUNT`` + 1. A write of one to a sticky bit in the clock in
which its event sets it leaves it set. ``irq`` is high in every clock after
one in which a sticky bit and its mask bit are both set.

Counters
~~~~~~~~

Every counter is 64 bits, read as two words. Reading the low word returns
the low 32 bits and copies the high 32 bits of the same counter, in the same
clock, into a holding register that every counter shares; reading the high
word returns the holding register. So a low read followed by a high read of
the same counter gives one consistent value. A high read with no low read
before it returns whatever the holding register holds. Counters do not wrap
in practice (2\ :sup:`64` clocks is over a thousand years) and are cleared by
``CLEAR`` and reset. In the clock in which ``CLEAR`` takes effect a counter
loads that clock's increment, so no event is lost between the clear and the
next read. The counts of a record (``RECORDS`` to ``UPSTREAM_LOSS`` and
``TRIGGERS``) reach the counters in clock *t*\ :sub:`r` + ``L_COUNT``, and
those of a framing error ``L_COUNT`` clocks after its beat, so a ``CLEAR``
that takes effect in clock *c* keeps the counts of the records with
*t*\ :sub:`r` >= *c* - ``L_COUNT``.

.. list-table::
   :header-rows: 1

   * - Offset (low, high)
     - Name
     - Counts
   * - 0x0040, 0x0044
     - ``RECORDS``
     - framed records while enabled
   * - 0x0048, 0x004C
     - ``SELECTED``
     - selected records
   * - 0x0050, 0x0054
     - ``STORED``
     - stored events
   * - 0x0058, 0x005C
     - ``TRIGGERS``
     - counted triggers
   * - 0x0060, 0x0064
     - ``HISTORY_DROPS``
     - events dropped because the history was full
   * - 0x0068, 0x006C
     - ``ORDER_ERRORS``
     - selected events earlier than the last stored event
   * - 0x0070, 0x0074
     - ``FRAME_ERRORS``
     - framing errors while enabled
   * - 0x0078, 0x007C
     - ``UPSTREAM_LOSS``
     - after-loss flags on records of masked-in channels
   * - 0x0080, 0x0084
     - ``ROSSI_PAIRS``
     - Rossi hits of counted triggers
   * - 0x0088, 0x008C
     - ``ROSSI_TRUNCATED``
     - counted triggers with a truncated Rossi window
   * - 0x0090, 0x0094
     - ``RUN_CLOCKS``
     - clocks with ``RUNNING`` and ``WARM`` set
   * - 0x0098, 0x009C
     - ``SUM_RA``
     - sum of *RA* over counted triggers
   * - 0x00A0, 0x00A4
     - ``SUM_A``
     - sum of *A* over counted triggers

Histogram windows
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offsets
     - Histogram
     - Bins
   * - 0x1000 to 0x13FC
     - R+A multiplicity
     - 256, bin *k* at 0x1000 + 4 *k*
   * - 0x1400 to 0x17FC
     - A multiplicity
     - 256, bin *k* at 0x1400 + 4 *k*
   * - 0x1800 to 0x1FFC
     - Rossi-alpha
     - 512, bin *k* at 0x1800 + 4 *k*

A window word holds the bin in bits [*W*-1:0] and reads 0 above them. The
windows are read-only.

History and loss
----------------

The history is a delay line of 2048 stored events. It holds every event from
the oldest that an engine still needs up to the newest stored event. The gate
engine needs every event from the oldest event of the latest trigger's A gate
on (or, when the engine is behind, of the trigger it is working on), and the
Rossi engine needs its own unread triggers. An event that would make the
history hold more than 2048 events is dropped. The engines run independently,
so a backlog in one never holds the other, and the space held is the larger of
their two needs.

The gate engine takes one event in 7 clocks on average at every gate setting
(one write, two trigger reads and four gate-edge reads share one RAM port),
and the Rossi engine one trigger in max(1, hits) clocks. With 16 million
selected events a second and the longest gates the history holds about 1,300
events. Whether an event is dropped depends on how far the engines are
behind, which this specification does not fix to the clock; the counters say
how many were dropped.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Host read and an increment of the same bin
     - The host read takes the RAM read slot first and returns the value
       before or after the increment; either lies within the live-read rule
   * - Two increments of one bin in consecutive clocks
     - Both counted; the second sees the first by forwarding
   * - ``CLEAR`` and an increment in flight
     - Cannot meet: ``CLEAR`` is refused while running or draining, and only
       counted triggers, which exist only then, increment bins
   * - ``CLEAR`` and a counter increment in its clock
     - The counter loads that clock's increment
   * - ``STOP`` or ``START`` in the clock in which a preset ends the cycle
     - ``STOP`` is accepted and ends the cycle as the preset does;
       ``START`` is refused because the cycle is running in that clock
   * - Any command or configuration write in the clock in which draining ends
     - Judged by the state in that clock: still draining
   * - A write of one to ``LOST`` and a new loss in one clock
     - ``LOST`` stays set
   * - Record in the clock of an ``ENABLE`` change
     - Handled under the old value

Latency constants
-----------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``L_WARM``
     - 4 clocks
     - from a record's clock to the change of ``WARM`` it causes
   * - ``L_COUNT``
     - 3 clocks
     - from a record's clock to the clock in which its counts reach the
       counters
   * - register access
     - 2 wait states
     - APB access to any register
   * - histogram access
     - 4 wait states
     - APB access to a histogram window
   * - clear sweep
     - 256 clocks
     - ``CLEARING`` set from the clock after the ``CLEAR`` write
