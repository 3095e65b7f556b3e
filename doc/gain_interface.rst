Salakot-PSD gain-stabilization engine interface specification
==============================================================

The gain-stabilization engine holds the gain of each detector channel
constant. It watches a reference peak in each channel's spectrum of total
integrals, decides from batches of records on which side of its set position
the peak lies, and moves the channel's gain code to bring it back. The codes
drive the per-channel gain of the analog front end (a programmable-gain
stage or a photomultiplier high-voltage DAC outside the block), so the loop
closes through the detector and the discriminator. The engine never touches
the samples.

The engine has its own top level, ``slk_gain_top``, and needs no
discriminator instance, only a stream in the record layout of the
*Salakot-PSD interface specification* (section Record format). This document
describes what you see at the ports and registers of ``slk_gain_top``. It is
the reference for the engine's testbench and transaction-level model, and it
decides any disagreement between them and the RTL.

Clock, reset and time
---------------------

Everything runs on ``clk`` (500 MHz). ``rst_n`` is a synchronous, active-low
reset of the whole engine, including its APB slave. There is one reset
domain. Clock *t* is the *t*-th clock after reset, counted so that the first
clock in which ``rst_n`` is high is *t* = 0.

The engine has no time base. Every time in this document is a clock number,
and settling is measured in clocks of record arrival.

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
   * - ``gain_code``
     - out
     - 256
     - Gain code of channel *c* in bits [16 *c* + 15 : 16 *c*]
   * - ``gain_strobe``
     - out
     - 16
     - Bit *c* is high for one clock when channel *c*'s code is to be sent

A beat is transferred in every clock in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. The engine never stalls its source.

Connection beside a readout
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine is joined to the discriminator's output in the same way as the
multiplicity analyzer, as a broadcast beside the readout:

* ``s_axis_tvalid`` = ``m_axis_tvalid`` AND readout ``tready``;
* ``s_axis_tdata`` and ``s_axis_tlast`` = the discriminator's ``m_axis_tdata``
  and ``m_axis_tlast``;
* the discriminator's ``m_axis_tready`` = readout ``tready``.

The engine then sees every beat exactly once, in the clock in which the
readout takes it. The engine and the analyzer can both sit on one output
this way.

Gain codes
~~~~~~~~~~

``gain_code`` holds each channel's present code as a level. It changes only
in a clock in which the channel's ``gain_strobe`` bit is high, and the strobe
tells the DAC interface outside the block to send the new value. A strobe is
high in exactly these clocks:

* clock 0, for every channel, with every code at ``CODE_RESET`` (0x8000), so
  a DAC interface needs no reset handling of its own;
* the clock in which a loop update changes the channel's code (see `Loop`_);
* the clock after a host write of the channel's ``CODE``, even when the value
  is unchanged.

The engine knows nothing of the analog relation between code and gain. The
``POLARITY`` register says whether a larger code raises the gain (0) or
lowers it (1).

Reset
~~~~~

While ``rst_n`` is low, ``s_axis_tready``, ``pready``, ``pslverr``, ``irq``
and ``gain_strobe`` are low, every ``gain_code`` is ``CODE_RESET``, and no
beat or APB access is accepted. A reset returns every register to its reset
value in `Register map`_, clears every counter, sticky bit and channel state,
sets every accumulator to ``CODE_RESET`` with a zero fraction, and puts the
record framing into its first-beat state.

In clock 0 the engine is fully operational: a beat offered in clock 0 is
transferred, and an APB transfer whose setup phase is in clock 0 completes
normally. An APB transfer that was under way when reset was asserted is
abandoned.

Records
-------

Framing
~~~~~~~

A record is two beats, the second with ``s_axis_tlast`` high. The engine
frames records with the rules of the multiplicity analyzer:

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

A framing error happens in the clock of the beat that causes it and counts
once in ``FRAME_ERRORS`` and sets the sticky ``FRAME_ERROR`` bit when
``ENABLE`` is 1 in that clock. Beats discarded in resync count nothing.
Framing runs whether or not the engine is enabled.

The clock of a record, *t*\ :sub:`r`, is the clock in which its second beat
is transferred. Every decision about a record is made with the settings and
control state in force in that clock.

Fields used
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Record bits
     - Use
   * - ``CHANNEL``
     - [59:56]
     - channel *c*
   * - ``CLASS``
     - [86:85]
     - class mask
   * - ``FLAGS``
     - [103:88]
     - flag reject mask
   * - ``TOTAL``
     - [223:192]
     - energy *E*, read as a 32-bit two's complement number

Selection
~~~~~~~~~

Channel *c* is *tracking* in clock *t* when ``ENABLE`` and bit *c* of
``TRACK`` are both 1 in clock *t*. While ``ENABLE`` is 1 every framed record
counts in ``RECORDS``. It is *selected* when its channel is tracking, bit
``CLASS`` of ``CLASS_MASK`` is set, and none of its flags is set in
``FLAG_REJECT_MASK``. Each selected record counts in ``SELECTED`` and then in
exactly one of:

1. ``SETTLE_SKIPS``, when its channel is settling (see `Settle`_);
2. ``OUT_OF_WINDOW``, when *E* lies in neither window;
3. ``WINDOWED``, when *E* lies in the left or the right window. The record
   is counted on that side of its channel's batch.

Windows
~~~~~~~

With the channel's ``PEAK`` *P* (signed) and ``HALF_WIDTH`` *H* (unsigned),
a record lies in the left window when

   *P* - *H* <= *E* < *P*

and in the right window when

   *P* <= *E* < *P* + *H*.

The bounds and compares are exact integers over the whole range of the
fields, whatever the settings; nothing wraps or saturates. *H* = 0 empties
both windows.

Batches
-------

Each channel counts its windowed records as *L* (left) and *R* (right).
When *L* + *R* reaches 2\ :sup:`B`, with *B* = ``BATCH_LOG2``, the batch ends
with that record. Its clock is the batch end *t*\ :sub:`b`. At a batch end:

* ``LAST`` takes *L* and *R*, the channel's ``BATCHES`` and the global
  ``BATCHES`` count one, and *L* and *R* restart from 0;
* the batch timer restarts and a timeout's ``NO_PEAK`` is cleared (see
  `Batch timer`_);
* the imbalance *e* = *R* - *L* is judged.

If the run guard holds the channel (``GUARD`` set), the batch ends here. If
\|\ *e*\ \| <= ``DEADBAND``, the channel is locked: ``LOCKED`` is set and the
run restarts from 0. Otherwise the batch *acts*: ``LOCKED`` is cleared, the
run guard counts it, and unless that fires, the batch's update goes to the
loop and the channel starts to settle at *t*\ :sub:`b`.

Run guard
~~~~~~~~~

The run counts the channel's consecutive acting batches with one sign of *e*
(``RUN`` and ``RUN_SIGN`` in the channel's ``STATE``). An acting batch that
finds the run at 0, or whose sign differs from ``RUN_SIGN``, sets the run to
1 and ``RUN_SIGN`` to its sign (1 for *e* > 0); one of the same sign adds 1,
up to 255. Wherever this document says that the run restarts from 0, only
``RUN`` is cleared and ``RUN_SIGN`` keeps its value. When the run
reaches ``RUN_LIMIT`` (1 to 255; 0 turns the guard off), that batch sends no
update and starts no settle, ``GUARD`` and ``NO_PEAK`` are set, the sticky
``LOST`` bit is set and ``LOST_PEAKS`` counts one. So with ``RUN_LIMIT`` = *N*
the first *N* - 1 batches of a run update the code and the *N*-th is held.

From then on the channel's code holds. Batches still end and update
``LAST`` and the batch counters, but none acts. ``GUARD`` and ``NO_PEAK`` are
cleared only when the channel starts tracking again, so you clear and set its
``TRACK`` bit to release it.

A peak that leaves both windows needs the guard, because background still
fills every batch and can make the window nearer the peak hold fewer counts
than the other, which would push the gain the wrong way until it reaches a
limit. ``RUN_LIMIT`` must exceed the number of batches that a capture from
the edge of the capture range takes, and must not be reached while the loop
follows a steady drift.

Settle
~~~~~~

A record counts only if it was taken at the channel's present, settled gain.
A channel *starts to settle* at the batch end of every batch that sends an
update to the loop (in clock *t*\ :sub:`b`) and at a host write of its
``CODE`` (in the clock of the write's ``pready``). With *t*\ :sub:`s` the
channel's latest settle start and ``SETTLE`` as it stood in clock
*t*\ :sub:`s`, a selected record of the channel is skipped when

   *t*\ :sub:`s` < *t*\ :sub:`r` < *t*\ :sub:`s` + ``SETTLE``.

So a record arriving ``SETTLE`` - 1 clocks after the settle start is skipped
and one arriving ``SETTLE`` clocks after it is counted. ``SETTLE`` = 0 or 1
skips nothing. A settle runs whether or not the channel is tracking, and
setting ``TRACK`` starts none.

``SETTLE`` must cover the time from a batch end until records taken at the
new gain arrive: the update latency ``L_UPDATE``, the settling time of the
analog stage, and the discriminator's release of a record ``L_REL`` = 416
clocks after its sample, plus the gate length. A value of 4,096 clocks
(8.2 us, the reset value) covers the discriminator and an analog stage that
settles within 3 us.

If the readout stalls while a channel settles, records taken at the old gain
can wait in the discriminator's output queue and arrive after the settle
has ended. They are then counted. The discriminator holds at most 8 records
per channel in its queue (``RECORD_DEPTH``), so at most 8 such records fall
into the next batch.

Batch timer
~~~~~~~~~~~

A shared tick marks the clocks *t* with *t* mod 65,536 = 65,535. Each
channel's timer (``TICKS`` in its ``STATE``) counts the ticks in which the
channel is tracking. It restarts from 0 at each of the channel's batch ends
(a tick in the clock of a batch end is not counted), and is 0 while the
channel does not track. With ``TIMEOUT`` at 0 it wraps at 2\ :sup:`16`.
When it reaches ``TIMEOUT`` (1 to 65,535; 0 turns it off), the channel times
out in that clock:

* *L* and *R* are discarded (set to 0), the run restarts from 0 and
  ``LOCKED`` is cleared;
* ``NO_PEAK`` is set and the code holds until the next batch end;
* the sticky ``TIMEOUT`` bit is set and ``TIMEOUTS`` counts one;
* the timer restarts from 0, so a silent channel times out again every
  ``TIMEOUT`` ticks.

``NO_PEAK`` set by a timeout is cleared by the channel's next batch end,
which is judged as usual. Several channels can time out in one clock. A
timeout does not cancel an update already on its way to the loop (this can
happen only with ``TIMEOUT`` = 1, when a tick follows an acting batch end
within ``L_UPDATE`` clocks).

Starting and stopping
~~~~~~~~~~~~~~~~~~~~~

A channel *starts tracking* in a clock in which it tracks and did not track
in the clock before. Its *L*, *R*, run, timer, ``LOCKED``, ``NO_PEAK`` and
``GUARD`` are then cleared, so it starts an empty batch with the next
record, without a settle. ``LAST``, ``AT_LIMIT`` and a settle under way are
kept.

A channel *stops tracking* in a clock in which it does not track and
tracked in the clock before, because its ``TRACK`` bit or ``ENABLE`` was
cleared. Its *L* and *R* are discarded, its timer is cleared and its code
holds. An update of the channel still on its way to the loop is cancelled
(see `Loop`_). ``LAST``, ``LOCKED``, ``NO_PEAK``, ``GUARD`` and the run are
kept for you to read.

Order of events
~~~~~~~~~~~~~~~

Within one clock *t* the events of one channel are applied in this order:

1. its start or stop of tracking;
2. a settle start by a host ``CODE`` write;
3. the record with *t*\ :sub:`r` = *t*, judged with the channel tracking or
   not as it is in clock *t*;
4. the tick, if *t* is a tick clock and the record did not end a batch.

Loop
----

Step
~~~~

An update carries the channel and its imbalance *e*. With *g* =
``LOOP_GAIN`` (0 to 255), *s* = ``LOOP_SHIFT`` (0 to 15) and *M* =
``MAX_STEP``, the step magnitude, in units of 1/256 of a code, is

   *m* = min(floor(\|\ *e*\ \| *g* / 2\ :sup:`s`), *M*)

so the step rounds toward zero for either sign of *e*. The step moves the
code against the peak's offset: a peak above ``PEAK`` (*e* > 0) lowers the
gain. The change of the accumulator is

   *d* = -sign(*e*) *m* when ``POLARITY`` is 0, and *d* = +sign(*e*) *m* when
   ``POLARITY`` is 1.

Accumulator and limits
~~~~~~~~~~~~~~~~~~~~~~

Each channel keeps an accumulator *A* of 16 integer and 8 fraction bits, in
units of 1/256 of a code. The code is its integer part, floor(*A* / 256). With
*A*\ :sub:`min` = 256 ``CODE_MIN`` and *A*\ :sub:`max` = 256 ``CODE_MAX``,
an update computes

   *A*' = min(max(*A* + *d*, min(*A*\ :sub:`min`, *A*)), max(*A*\ :sub:`max`, *A*)).

The limits bound the move, not only the position. A code inside the limits
stays inside them, and a code outside them (after a limit write) moves only
toward them and never by more than ``MAX_STEP``. When *A* + *d* lies outside
[min(*A*\ :sub:`min`, *A*), max(*A*\ :sub:`max`, *A*)], the update is
clamped: ``AT_LIMIT`` is set for the channel and the sticky ``LIMIT`` bit is
set. An update that is not clamped clears ``AT_LIMIT``.

Timing and cancellation
~~~~~~~~~~~~~~~~~~~~~~~

An update whose batch ended in clock *t*\ :sub:`b` writes *A*' in clock
*t*\ :sub:`b` + ``L_UPDATE``: from that clock ``CODE`` reads the new value,
``AT_LIMIT`` and ``LIMIT`` show the clamp, and, when the code (the integer
part) changed, ``gain_code`` shows it with ``gain_strobe`` high and
``UPDATES`` counts one. An update that changes only the fraction pulses no
strobe and counts nothing.

The update is cancelled, and changes nothing, when its channel does not
track in some clock *t* with *t*\ :sub:`b` < *t* < *t*\ :sub:`b` +
``L_UPDATE``. So a ``TRACK`` or ``ENABLE`` clear whose ``pready`` is in
clock *t*\ :sub:`b` + ``L_UPDATE`` - 2 or earlier (from *t*\ :sub:`b` on)
cancels it, and a ``CODE`` write after the clear is never overwritten. One
loop serves all channels. A channel's batches end at least 32 clocks apart,
so no two updates of one channel are in the loop together.

Host code writes
~~~~~~~~~~~~~~~~

A write of a channel's ``CODE`` (allowed only while its ``TRACK`` bit is 0)
loads *A* with the code it stores and a zero fraction, also when the
enabled bytes leave the code as it was. In the next clock
``gain_code`` shows it with ``gain_strobe`` high, ``AT_LIMIT`` is cleared,
and the channel starts to settle in the clock of the write. ``UPDATES`` does
not count host writes.

Registers
---------

Access timing and errors
~~~~~~~~~~~~~~~~~~~~~~~~

Every register is 32 bits wide and word aligned. Every access completes with
exactly two wait states (``pready`` high in the third clock of the access
phase), whatever the traffic. A write takes effect at the end of the clock
with ``pready``. A read returns the contents as they stand in the clock
before the one with ``pready``. ``pstrb`` selects the bytes written, and the
rules below judge the value that the write would store (the enabled bytes
merged into the present value). A write with ``pstrb`` = 0 changes nothing,
loads no code and starts no settle, but is refused where the rules refuse
the same write with every byte enabled.

``pslverr`` is asserted with ``pready`` when:

* the address is not mapped, or ``paddr[1:0]`` is not 0;
* a write targets a read-only register or a counter;
* a write of a global setting (``POLARITY`` to ``TIMEOUT``) finds ``ENABLE``
  at 1;
* a write of a channel setting (``PEAK``, ``HALF_WIDTH``, ``CODE_MIN``,
  ``CODE_MAX``) or of ``CODE`` finds the channel's ``TRACK`` bit at 1;
* a ``CODE`` write would store a code outside [``CODE_MIN``, ``CODE_MAX``];
* a ``CODE_MIN`` or ``CODE_MAX`` write would leave ``CODE_MIN`` above
  ``CODE_MAX``.

A write that leaves the present code outside the new limits is allowed; the
loop then moves the code toward them. ``CTRL``, ``TRACK`` and ``STATUS`` can
be written at any time. An access with an error changes nothing and reads 0.
Values written to a field outside its range are clamped when stored and read
back clamped. Field bits not listed read 0 and ignore writes.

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
     - 0x534C4B47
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
     - [0] ``ENABLE``; interrupt mask [8] ``IRQ_LIMIT``, [9] ``IRQ_LOST``,
       [10] ``IRQ_TIMEOUT``, [11] ``IRQ_FRAME_ERROR``
   * - 0x000C
     - ``STATUS``
     - RO, W1C
     - 0
     - [0] ``ENABLED``; sticky: [8] ``LIMIT``, [9] ``LOST``, [10]
       ``TIMEOUT``, [11] ``FRAME_ERROR``
   * - 0x0010
     - ``TRACK``
     - RW
     - 0
     - [15:0] one bit per channel
   * - 0x0014
     - ``POLARITY``
     - RW, global
     - 0
     - [0] 0: a larger code raises the gain; 1: it lowers the gain
   * - 0x0018
     - ``CLASS_MASK``
     - RW, global
     - 0x7
     - [3:0] one bit per class code
   * - 0x001C
     - ``FLAG_REJECT_MASK``
     - RW, global
     - 0x02F9
     - [15:0] one bit per record flag (reset: pile-up, bad sample, unsettled
       baseline, the three saturations, channel fault)
   * - 0x0020
     - ``BATCH_LOG2``
     - RW, global
     - 10
     - [3:0] *B*, 4 to 15 (0 to 3 are stored as 4)
   * - 0x0024
     - ``DEADBAND``
     - RW, global
     - 0
     - [15:0] largest \|\ *e*\ \| of a locked batch
   * - 0x0028
     - ``LOOP_GAIN``
     - RW, global
     - 64
     - [7:0] *g*
   * - 0x002C
     - ``LOOP_SHIFT``
     - RW, global
     - 8
     - [3:0] *s*
   * - 0x0030
     - ``MAX_STEP``
     - RW, global
     - 0x800
     - [23:0] *M*, in 1/256 of a code
   * - 0x0034
     - ``SETTLE``
     - RW, global
     - 4096
     - [31:0] settle in clocks
   * - 0x0038
     - ``RUN_LIMIT``
     - RW, global
     - 16
     - [7:0] acting batches of one sign that set ``NO_PEAK``; 0: off
   * - 0x003C
     - ``TIMEOUT``
     - RW, global
     - 0
     - [15:0] ticks of 65,536 clocks without a batch end; 0: off
   * - 0x0080 to 0x00CC
     - counters
     - RO
     - 0
     - see `Counters`_
   * - 0x0400 + 0x40 *c*
     - channel *c*
     - 
     - 
     - see `Channel registers`_

``STATUS.ENABLED`` reads ``ENABLE``. The sticky bits are set by their events
and cleared by writing one to them. A write of one to a sticky bit in the
clock in which its event sets it leaves it set. ``irq`` is high in every
clock after one in which a sticky bit and its mask bit are both set.

Channel registers
~~~~~~~~~~~~~~~~~

Channel *c* (0 to 15) has a block of words at 0x0400 + 0x40 *c*. Offsets 0x24
to 0x3C of each block are not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``PEAK``
     - RW, channel
     - 0
     - [31:0] *P*, signed, in the units of ``TOTAL``
   * - 0x04
     - ``HALF_WIDTH``
     - RW, channel
     - 0
     - [31:0] *H*, unsigned
   * - 0x08
     - ``CODE_MIN``
     - RW, channel
     - 0
     - [15:0] lowest code the loop moves to
   * - 0x0C
     - ``CODE_MAX``
     - RW, channel
     - 0xFFFF
     - [15:0] highest code the loop moves to
   * - 0x10
     - ``CODE``
     - RW, channel
     - 0x8000
     - [15:0] code; [23:16] fraction of the accumulator, read only
   * - 0x14
     - ``LAST``
     - RO
     - 0
     - [15:0] ``LAST_LEFT``, [31:16] ``LAST_RIGHT`` of the latest finished
       batch
   * - 0x18
     - ``COUNT``
     - RO
     - 0
     - [15:0] *L*, [31:16] *R* of the batch under way
   * - 0x1C
     - ``STATE``
     - RO
     - 0
     - [0] ``TRACKING``, [1] ``SETTLING``, [2] ``LOCKED``, [3] ``AT_LIMIT``,
       [4] ``NO_PEAK``, [5] ``GUARD``, [6] ``RUN_SIGN``, [15:8] ``RUN``,
       [31:16] ``TICKS``
   * - 0x20
     - ``BATCHES``
     - RO
     - 0
     - [31:0] finished batches of the channel, wraps at 2\ :sup:`32`

``CODE`` reads the live accumulator. ``TRACKING`` is the channel's tracking
state and ``SETTLING`` is 1 at clock *t* when *t*\ :sub:`s` <= *t* <
*t*\ :sub:`s` + ``SETTLE`` for its latest settle start. ``NO_PEAK`` is 1
while ``GUARD`` is set or a timeout has happened since the latest batch end.

Counters
~~~~~~~~

Every counter is 64 bits, read as two words. Reading the low word returns
the low 32 bits and copies the high 32 bits of the same counter, in the same
clock, into a holding register that every counter shares; reading the high
word returns the holding register. So a low read followed by a high read of
the same counter gives one consistent value. A high read with no low read
before it returns whatever the holding register holds. Counters are cleared
only by reset.

.. list-table::
   :header-rows: 1

   * - Offset (low, high)
     - Name
     - Counts
   * - 0x0080, 0x0084
     - ``RECORDS``
     - framed records while enabled
   * - 0x0088, 0x008C
     - ``SELECTED``
     - selected records
   * - 0x0090, 0x0094
     - ``SETTLE_SKIPS``
     - selected records skipped while their channel settled
   * - 0x0098, 0x009C
     - ``OUT_OF_WINDOW``
     - selected records in neither window
   * - 0x00A0, 0x00A4
     - ``WINDOWED``
     - selected records counted on a side
   * - 0x00A8, 0x00AC
     - ``BATCHES``
     - finished batches of every channel
   * - 0x00B0, 0x00B4
     - ``UPDATES``
     - code changes by the loop
   * - 0x00B8, 0x00BC
     - ``LOST_PEAKS``
     - firings of the run guard
   * - 0x00C0, 0x00C4
     - ``TIMEOUTS``
     - timeouts of every channel
   * - 0x00C8, 0x00CC
     - ``FRAME_ERRORS``
     - framing errors while enabled

Every selected record is counted exactly once after ``SELECTED``, so
``SELECTED`` = ``SETTLE_SKIPS`` + ``OUT_OF_WINDOW`` + ``WINDOWED``. While
``BATCH_LOG2`` is unchanged, ``WINDOWED`` equals 2\ :sup:`B` ``BATCHES`` plus
the counts discarded by stops and timeouts plus the counts of the batches
under way.

When the effects show
~~~~~~~~~~~~~~~~~~~~~

The effects of the records, ticks and tracking changes of clock *t* show in
the registers from clock *t* + ``L_COUNT``: the counters ``RECORDS`` to
``WINDOWED``, ``BATCHES``, ``LOST_PEAKS``, ``TIMEOUTS`` and
``FRAME_ERRORS``, the sticky bits ``LOST``, ``TIMEOUT`` and ``FRAME_ERROR``,
and each channel's ``LAST``, ``COUNT``, ``BATCHES`` and ``STATE`` apart from
``AT_LIMIT``. In clock *t* these registers read the state after every event
of the clocks up to *t* - ``L_COUNT``, including ``TRACKING`` and
``SETTLING``, which read the tracking and settle state of clock *t* -
``L_COUNT``. A settle start by a ``CODE`` write in clock *t*\ :sub:`w` shows
in ``SETTLING`` from *t*\ :sub:`w` + ``L_COUNT`` as well.

The loop's effects (``CODE``, ``AT_LIMIT``, ``UPDATES``, ``LIMIT``,
``gain_code`` and ``gain_strobe``) show in clock *t*\ :sub:`b` + ``L_UPDATE``,
and those of a ``CODE`` write in the clock after its ``pready``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``TRACK`` clear in the clock of the channel's batch end
     - The record is handled with the channel tracking, so the batch ends and
       ``LAST`` and the batch counters take it. The channel stops in the next
       clock, and the batch's update is cancelled. The settle it started
       runs on.
   * - ``TRACK`` set or cleared in the clock of a record of that channel
     - The record is judged as the channel stood in that clock (not tracking
       when set, tracking when cleared); the change applies from the next
       clock.
   * - Host ``CODE`` write and a loop update of one channel
     - Cannot meet: ``CODE`` is refused while ``TRACK`` is 1, and clearing
       ``TRACK`` cancels the update before the write can complete.
   * - Batch ends of different channels in consecutive records (two clocks
       apart)
     - Both updates go through the loop, each in its own clock.
   * - Two records of one channel two clocks apart across an acting batch
       end
     - The second record is skipped when ``SETTLE`` >= 3, because the settle
       started with the first.
   * - Timeout tick in the clock of the channel's batch end
     - The batch end wins: the timer restarts and no timeout happens.
   * - Timeout tick in the clock of a record that does not end the batch
     - The record is counted on its side and then discarded with the rest of
       the batch.
   * - ``ENABLE`` change in the clock of a record
     - The record is handled under the old value.
   * - A write of one to a sticky bit and a new event of that bit in one
       clock
     - The bit stays set.
   * - A limit write that leaves the present code outside the limits
     - Allowed; the loop moves the code toward the limits by at most
       ``MAX_STEP`` per update and never away.

Latency constants
-----------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``L_COUNT``
     - 6 clocks
     - from a record, tick or tracking change to the registers that show it
   * - ``L_UPDATE``
     - 12 clocks
     - from a batch end to the code change of its update
   * - register access
     - 2 wait states
     - APB access to any register
   * - tick
     - 65,536 clocks
     - unit of ``TIMEOUT`` and ``TICKS``
