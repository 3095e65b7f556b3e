Salakot-PSD cross-talk and veto filter interface specification
==============================================================

The cross-talk and veto filter sits inline on the discriminator's record
stream and removes or marks two kinds of false coincidence. In an array of
organic scintillators one fast neutron can scatter in one detector and then
in its neighbor a few nanoseconds later, so the readout sees two neutrons
where there was one. In cargo screening a cosmic-ray muon that crosses a
veto paddle is followed by a burst of neutrons in many detectors. For every
record the filter decides whether it is cross-talk of an earlier record in a
neighboring detector, or falls in the window of a veto record, and then tags
it with a flag, removes it, or passes it, each rule by its own setting.

The filter has its own top level, ``slk_filter_top``, and needs only a
time-ordered stream in the record layout of the discriminator's interface
specification (section "Record format"). It sends the same layout on. This
document describes what you see at the ports and registers of
``slk_filter_top``. It is the reference for the filter's testbench and
transaction-level model, and it decides any disagreement between them and
the RTL.

Clock, reset and time
---------------------

Everything runs on ``clk`` (500 MHz). ``rst_n`` is a synchronous,
active-low reset of the whole filter, including its APB slave. There is one
reset domain. Clock *t* is the *t*-th clock after reset, counted so that the
first clock in which ``rst_n`` is high is *t* = 0.

The filter keeps no time base of its own. It compares the time stamps that
the records carry, and every latency in this document is a number of clocks.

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
     - Input beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - Input beat ready, from a register (see `Flow control`_)
   * - ``s_axis_tdata``
     - in
     - 128
     - Input beat
   * - ``s_axis_tlast``
     - in
     - 1
     - High on the second beat of each input record
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Output beat ready
   * - ``m_axis_tdata``
     - out
     - 128
     - Output beat
   * - ``m_axis_tlast``
     - out
     - 1
     - High on the second beat of each output record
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

``slk_filter_top`` has one parameter, ``CHANNEL_COUNT_W`` (default 32), the
width of the per-channel ``CROSSTALK`` and ``VETOED`` counts. The delivered
build uses the default. Tests may build it narrower to reach saturation.

Where the filter sits
~~~~~~~~~~~~~~~~~~~~~

The filter is placed between the discriminator's ``m_axis`` port and the
readout. Unlike the multiplicity analyzer and the gain engine it is not a
broadcast listener: it takes each beat on its own handshake and can stall
its source. The discriminator's merger then holds records in its queues and,
when they fill, drops and counts them as its own specification says. The
analyzer or the gain engine is joined to the filter's output by the
broadcast connection of their specifications, beside the readout:

* analyzer ``s_axis_tvalid`` = filter ``m_axis_tvalid`` AND readout
  ``tready``;
* analyzer ``s_axis_tdata`` and ``s_axis_tlast`` = filter ``m_axis_tdata``
  and ``m_axis_tlast``;
* filter ``m_axis_tready`` = readout ``tready``;

so the analyzer sees each output beat once, in the clock in which the
readout takes it.

Reset
~~~~~

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``,
``pslverr`` and ``irq`` are low, and no beat or APB access is accepted. A
reset discards every record inside the filter and any first beat held in
its input, returns every register to its reset value in `Register map`_,
clears every counter and sticky bit, closes every window, forgets the
previous record of the order check and puts the framing into its first-beat
state.

``s_axis_tready`` is taken from a register, so it is still low in clock 0
and rises in clock 1. ``m_axis_tvalid`` is low in clock 0. A beat offered in clock 0 is therefore transferred in
clock 1. An APB transfer whose setup phase is in clock 0 completes normally,
and an APB transfer that was under way when reset was asserted is abandoned.
The first record after a reset is judged as the first record after
``ENABLE`` is set (see `Enable`_).

Records
-------

Framing
~~~~~~~

A record is two beats, the second with ``s_axis_tlast`` high. The filter
frames records from the transferred beats with the three states of the
multiplicity analyzer:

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

Each framing error counts once in ``FRAME_ERRORS`` and sets the sticky
``FRAME_ERROR`` bit, whether or not the filter is enabled. Beats discarded
in resync count nothing. A first beat is held in the input until its second
beat arrives, so a discarded beat never reaches the output and half a
record is never sent on.

The *arrival clock* *a* of a record is the clock in which its second beat is
transferred. Records therefore arrive at most one every two clocks. Every
decision about a record is made with ``ENABLE`` as it stands in its arrival
clock and with the settings, which cannot change while the record is judged
(see `Write rules`_).

Fields used
~~~~~~~~~~~

The filter reads these fields of a record and passes every bit on unchanged,
apart from the two flags it sets:

.. list-table::
   :header-rows: 1

   * - Field
     - Record bits
     - Use
   * - ``TIMESTAMP``
     - [47:0]
     - time key, middle part
   * - ``FRACTION``
     - [53:48]
     - time key, low part
   * - ``CHANNEL``
     - [59:56]
     - neighbor masks, veto channels, per-channel counts
   * - ``CLASS``
     - [86:85]
     - source and target class masks
   * - ``FLAGS``
     - [103:88]
     - source and veto flag masks; bit 11 ``CROSSTALK`` (record bit 99) and
       bit 12 ``VETOED`` (record bit 100) are set by the filter
   * - ``TIMESTAMP_EXT``
     - [127:112]
     - time key, high part

The *time key* of a record is the 70-bit number

   *T* = {``TIMESTAMP_EXT``, ``TIMESTAMP``, ``FRACTION``}

in units of 1/64 sample. Windows are 32-bit settings in the same unit. The
discriminator leaves ``CROSSTALK`` and ``VETOED`` at 0. The filter sets a
flag by a logical OR, so a flag that arrives set stays set.

Flow control
------------

Input
~~~~~

``s_axis_tready`` is high in clock *t* + 1 exactly when, with the state at
the end of clock *t*,

   *F* >= *P* + 1

where *F* is the number of free entries of the output FIFO and *P* is the
number of records accepted and not yet stored or dropped, counting a held
first beat as one record. So every accepted record, including one whose
first beat is taken in clock *t* + 1, has an entry waiting for it, and the
FIFO never overflows. ``s_axis_tready`` never depends on ``m_axis_tready``
in the same clock.

A record is stored in the FIFO at the end of clock *a* + ``L_JUDGE`` unless
it is dropped. Its entry is freed at the end of the clock in which its
second output beat is transferred. The FIFO holds ``FILTER_FIFO_DEPTH`` = 8
records. With ``m_axis_tready`` high and records arriving one every two
clocks, *P* is at most 3 and one or two entries are in use, so
``s_axis_tready`` never falls. With ``m_axis_tready`` low the FIFO fills and
``s_axis_tready`` falls. Because the spare entry is kept while a first beat
is held, a stalled output leaves ``FILTER_FIFO_DEPTH`` - 1 records stored and
one first beat held. ``s_axis_tready`` rises again once entries are freed. No record is lost, duplicated or
reordered inside the filter.

Output
~~~~~~

The output port obeys AXI4-Stream: once ``m_axis_tvalid`` is high,
``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast`` hold until the beat
is transferred. A record leaves as the two beats it came in, the first with
``m_axis_tlast`` = 0 and the second with ``m_axis_tlast`` = 1, and records
leave in the order they arrived, less the dropped ones.

With the FIFO empty and ``m_axis_tready`` high, the first beat of a record
that arrives in clock *a* is valid in clock *a* + ``L_FILTER`` (6) and its
second beat in *a* + ``L_FILTER`` + 1. Records that arrive two or more
clocks apart then leave with the same spacing and the same latency.

Rules
-----

Cross-talk
~~~~~~~~~~

Each channel *j* has a 16-bit ``NEIGHBORS`` mask. Bit *i* set means that a
record on channel *i* can make a record on channel *j* cross-talk. A channel
may list itself.

A record on channel *i* is a *source* when bit *i* of ``VETO_CHANNELS`` is
0, bit ``CLASS`` of ``XT_SOURCE_CLASS`` is 1, and ``FLAGS`` and
``SOURCE_FLAG_REJECT`` have no bit in common. A source sets the deadline of
channel *i*

   *D*\ :sub:`i` = *T* + ``XT_WINDOW``

formed on 71 bits, so it never wraps.

A record on channel *j* is *cross-talk* when bit *j* of ``VETO_CHANNELS`` is
0, bit ``CLASS`` of ``XT_TARGET_CLASS`` is 1, and *T* <= *D*\ :sub:`i` for
an open deadline *D*\ :sub:`i` of some channel *i* with bit *i* of
``NEIGHBORS``\ [*j*] set. The target's flags play no part. The stream is in
time order, so a target's *T* is never below its source's, and the window is

   *T*\ :sub:`source` <= *T* <= *T*\ :sub:`source` + ``XT_WINDOW``

with both ends included. With ``XT_WINDOW`` = 0 only a record with the
source's own time key can be its cross-talk.

Veto
~~~~

``VETO_CHANNELS`` marks the channels read from veto paddles. A record on a
veto channel whose ``FLAGS`` have no bit in common with
``VETO_FLAG_REJECT`` sets the veto deadline

   *D*\ :sub:`v` = *T* + ``VETO_WINDOW``

on 71 bits. ``VETO_FLAG_REJECT`` is a mask of its own, because a muon often
clips the ADC, saturates the integrals or piles up, and such a record must
still open the window. A record on any other channel is *vetoed* when
*D*\ :sub:`v` is open and *T* <= *D*\ :sub:`v`.

Records of veto channels are never judged by either rule and pass unchanged.
The veto looks forward only: a detector record whose time stamp lies before
the paddle's record has already been judged when the paddle's record
arrives, and it is not vetoed.

State, order and chains
~~~~~~~~~~~~~~~~~~~~~~~

The state of the rules is the 16 channel deadlines, the veto deadline, each
open or closed, and the time key of the previous enabled record, on any
channel, a veto channel included. Every
enabled record is judged against the state that every earlier record left,
never against its own update, and then applies its own update:

#. If the record is the first after ``ENABLE`` was set, or its *T* is below
   the previous enabled record's *T* (an *order error*), every deadline is
   closed before the record is judged. An order error counts once in
   ``ORDER_ERRORS`` and sets the sticky ``ORDER_ERROR`` bit. A record whose
   *T* equals the previous one is in order.
#. The record is judged by both rules against the deadlines.
#. A source sets and opens its channel's deadline, and a veto record that
   passes its flag mask sets and opens the veto deadline, replacing the
   value before. The record's *T* becomes the previous *T*.

A record updates its deadline whatever its own verdict and whatever the
actions, so a neutron that scatters through three detectors marks the third
as well as the second. A record with an order error is neither cross-talk
nor vetoed, and its own update applies. Two records with equal *T* leave the
discriminator lower channel first, so only the later one can be cross-talk
of the other.

Actions and counts
~~~~~~~~~~~~~~~~~~

``XT_ACTION`` and ``VETO_ACTION`` are each 0 (off), 1 (tag) or 2 (drop). A
rule *holds* for a record when the record is cross-talk (or vetoed) and the
rule's action is not off. Then:

* a record for which a rule set to drop holds is removed, counts once in
  ``DROPPED`` and never reaches the output;
* any other record leaves with ``CROSSTALK`` set if the cross-talk rule
  holds and ``VETOED`` set if the veto rule holds;
* ``CROSSTALK`` and the channel's ``CROSSTALK`` count add one when the
  cross-talk rule holds, and ``VETOED`` and the channel's ``VETOED`` count
  add one when the veto rule holds, whether the record was tagged or
  dropped.

A rule that is off neither tags, drops nor counts. Both rules can hold for
one record. The table gives the outcome for every pair of actions when both
hold:

.. list-table::
   :header-rows: 1

   * - ``XT_ACTION``
     - ``VETO_ACTION``
     - Record
     - Counts
   * - off
     - off
     - passes unchanged
     - none
   * - off
     - tag
     - ``VETOED`` set
     - ``VETOED``
   * - off
     - drop
     - removed
     - ``VETOED``, ``DROPPED``
   * - tag
     - off
     - ``CROSSTALK`` set
     - ``CROSSTALK``
   * - tag
     - tag
     - both flags set
     - ``CROSSTALK``, ``VETOED``
   * - tag
     - drop
     - removed
     - ``CROSSTALK``, ``VETOED``, ``DROPPED``
   * - drop
     - off
     - removed
     - ``CROSSTALK``, ``DROPPED``
   * - drop
     - tag
     - removed
     - ``CROSSTALK``, ``VETOED``, ``DROPPED``
   * - drop
     - drop
     - removed
     - ``CROSSTALK``, ``VETOED``, ``DROPPED``

``DROPPED`` counts a removed record once, however many rules removed it.

Enable
~~~~~~

``ENABLE`` as it stands in a record's arrival clock decides every effect of
that record: the state it is judged against, its own update, its action and
every count, even if ``ENABLE`` changes while the record is in the judge.

A record that arrives while ``ENABLE`` is 0 passes unchanged, updates no
state and counts only in ``RECORDS_IN`` and ``RECORDS_OUT``. An enabled
record is the *first after* ``ENABLE`` *was set* when no enabled record has
arrived since reset or since the latest clock in which ``ENABLE`` was 0. It
finds every deadline closed and has no previous record for the order check,
so it is never an order error. Clearing and setting ``ENABLE`` with no
record in between therefore also closes every window.

Judge schedule
~~~~~~~~~~~~~~

Records arrive two clocks apart at the closest, so the state that one
record leaves must be complete for a record two clocks behind it. The wide
adds and compares are split into a low part of 35 bits and a high part over
clocks outside that recurrence. In the clock of a record's arrival *a*:

.. list-table::
   :header-rows: 1

   * - Clock
     - Work
   * - *a*
     - second beat transferred, ``ENABLE`` taken, first-after-enable decided
   * - *a* + 1
     - low halves of *T* + ``XT_WINDOW`` and *T* + ``VETO_WINDOW`` with
       their carries; compare of both halves of *T* with the previous *T*;
       source, target and veto tests and the channel's ``NEIGHBORS`` mask;
       the previous *T* replaced at the end of the clock
   * - *a* + 2
     - order error from the halves; high halves of both deadlines; compare
       of both halves of *T* with each of the 17 deadlines
   * - *a* + 3
     - every compare completed, verdict, deadlines closed and updated at
       the end of the clock
   * - *a* + 4
     - verdict registered, record stored in the FIFO, count strobes

A record arriving at *a* + 2 reads the previous *T* in *a* + 3, written at
the end of *a* + 1, and the deadlines in *a* + 4, written at the end of
*a* + 3. Each recurrence therefore closes in one clock.

Registers
---------

Access timing and errors
~~~~~~~~~~~~~~~~~~~~~~~~

Every register is 32 bits wide and word aligned. Every access completes with
exactly two wait states (``pready`` high in the third clock of the access
phase), whatever the traffic. A write takes effect at the end of the clock
with ``pready``. A read returns the contents as they stand in the clock
before the one with ``pready``. ``pstrb`` selects the bytes written, and the
rules judge the value that the write would store (the enabled bytes merged
into the present value). A write with ``pstrb`` = 0 changes nothing, but it
is refused where the same write with every byte enabled would be.

``pslverr`` is asserted with ``pready`` when:

* the address is not mapped, or ``paddr[1:0]`` is not 0;
* a write targets a read-only register, a counter or a per-channel count;
* a write of a setting (``XT_ACTION`` to ``VETO_CHANNELS`` and every
  ``NEIGHBORS`` word) finds the judge locked;
* an ``XT_ACTION`` or ``VETO_ACTION`` write would store 3.

An access with an error changes nothing and reads 0. Field bits not listed
read 0 and ignore writes.

Write rules
~~~~~~~~~~~

``CTRL`` and ``STATUS`` can be written at any time. The judge is *locked* in
clock *t* when ``ENABLE`` is 1 in *t*, or when a record that arrived with
``ENABLE`` at 1 in a clock *a* has *a* < *t* <= *a* + ``L_JUDGE``. A
settings write whose ``pready`` is in clock *p* is refused when the judge is
locked in clock *p* - 1. Every setting that decides a record is therefore
stable from its arrival until its verdict.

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
     - 0x534C4B46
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
     - [0] ``ENABLE``; interrupt mask [8] ``IRQ_ORDER_ERROR``, [9]
       ``IRQ_FRAME_ERROR``
   * - 0x000C
     - ``STATUS``
     - RO, W1C
     - 0x1
     - [0] ``IDLE``; sticky: [8] ``ORDER_ERROR``, [9] ``FRAME_ERROR``
   * - 0x0010
     - ``XT_ACTION``
     - RW, setting
     - 1
     - [1:0] 0 off, 1 tag, 2 drop
   * - 0x0014
     - ``VETO_ACTION``
     - RW, setting
     - 1
     - [1:0] 0 off, 1 tag, 2 drop
   * - 0x0018
     - ``XT_WINDOW``
     - RW, setting
     - 960
     - [31:0] cross-talk window in 1/64 sample (960 is 30 ns)
   * - 0x001C
     - ``VETO_WINDOW``
     - RW, setting
     - 38400
     - [31:0] veto window in 1/64 sample (38,400 is 1.2 us)
   * - 0x0020
     - ``XT_SOURCE_CLASS``
     - RW, setting
     - 0x2
     - [3:0] one bit per class code (reset: neutron)
   * - 0x0024
     - ``XT_TARGET_CLASS``
     - RW, setting
     - 0x2
     - [3:0] one bit per class code (reset: neutron)
   * - 0x0028
     - ``SOURCE_FLAG_REJECT``
     - RW, setting
     - 0x02E9
     - [15:0] one bit per record flag (reset: pile-up, bad sample, the
       three saturations, channel fault)
   * - 0x002C
     - ``VETO_FLAG_REJECT``
     - RW, setting
     - 0x0200
     - [15:0] one bit per record flag (reset: channel fault)
   * - 0x0030
     - ``VETO_CHANNELS``
     - RW, setting
     - 0
     - [15:0] one bit per channel
   * - 0x0080 to 0x00B4
     - counters
     - RO
     - 0
     - see `Counters`_
   * - 0x0100 + 4 *c*
     - ``NEIGHBORS``\ [*c*]
     - RW, setting
     - 0
     - [15:0] channels whose sources can make channel *c*'s records
       cross-talk
   * - 0x0200 + 4 *c*
     - channel ``CROSSTALK``\ [*c*]
     - RO
     - 0
     - [31:0] cross-talk records of channel *c*, saturating
   * - 0x0280 + 4 *c*
     - channel ``VETOED``\ [*c*]
     - RO
     - 0
     - [31:0] vetoed records of channel *c*, saturating

Every other address is unmapped. The sticky bits are set by their events and
cleared by writing one to them, in a byte that ``pstrb`` enables. A write of one to a sticky bit in the clock
in which its event sets it leaves it set. ``irq`` is high in every clock
after one in which a sticky bit and its mask bit are both set.

``IDLE`` is 1 when no record is inside the filter. A record is inside from
the clock after its first beat is transferred up to and including the clock
of its second output beat's transfer, or, when it is dropped, up to and
including its arrival clock + ``L_JUDGE``. A first beat discarded by framing
is inside from the clock after its transfer up to and including the clock of
the beat that discards it. ``IDLE`` in
clock *t* shows the filter as it stood in clock *t* - 1, so a read with
``pready`` in clock *p* shows clock *p* - 2.

Counters
~~~~~~~~

Every global counter is 64 bits, read as two words. Reading the low word
returns the low 32 bits and copies the high 32 bits of the same counter, in
the same clock, into a holding register that every counter shares. Reading
the high word returns the holding register, which reset clears. So a low read followed by a high
read of the same counter gives one consistent value. Counters are cleared
only by reset and wrap at 2\ :sup:`64`.

.. list-table::
   :header-rows: 1

   * - Offset (low, high)
     - Name
     - Counts
   * - 0x0080, 0x0084
     - ``RECORDS_IN``
     - framed records, enabled or not
   * - 0x0088, 0x008C
     - ``RECORDS_OUT``
     - records whose second beat left on the output
   * - 0x0090, 0x0094
     - ``DROPPED``
     - removed records
   * - 0x0098, 0x009C
     - ``CROSSTALK``
     - records for which the cross-talk rule held
   * - 0x00A0, 0x00A4
     - ``VETOED``
     - records for which the veto rule held
   * - 0x00A8, 0x00AC
     - ``ORDER_ERRORS``
     - enabled records with an order error
   * - 0x00B0, 0x00B4
     - ``FRAME_ERRORS``
     - framing errors, enabled or not

At every clock,

   ``RECORDS_IN`` = ``RECORDS_OUT`` + ``DROPPED`` + records inside the
   filter that have arrived

once the counts of the latest ``L_COUNT`` clocks have shown, and with
``IDLE`` at 1 and no traffic for ``L_COUNT`` clocks, ``RECORDS_IN`` =
``RECORDS_OUT`` + ``DROPPED`` exactly. The per-channel counts are
``CHANNEL_COUNT_W`` bits wide, stop at their largest value and are cleared
only by reset.

When the effects show
~~~~~~~~~~~~~~~~~~~~~

The count and sticky-bit effects of an event in clock *t* show in the
registers from clock *t* + ``L_COUNT`` (6): in clock *t* + ``L_COUNT`` - 1
a register still reads the state before the event. The clock of an event is
the arrival clock for ``RECORDS_IN``, ``DROPPED``, ``CROSSTALK``,
``VETOED``, ``ORDER_ERRORS``, the per-channel counts and ``ORDER_ERROR``;
the clock of the faulty beat for ``FRAME_ERRORS`` and ``FRAME_ERROR``; and
the clock of the second beat's transfer for ``RECORDS_OUT``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``ENABLE`` cleared or set in the arrival clock of a record (the
       ``CTRL`` write's ``pready`` in clock *a*)
     - The record is handled under the old value; the new value applies
       from clock *a* + 1.
   * - ``ENABLE`` cleared while an enabled record is in the judge (clocks
       *a* + 1 to *a* + ``L_JUDGE``)
     - The record is judged, updates the state, is acted on and counts as
       an enabled record. Records that arrive while ``ENABLE`` is 0 pass
       unchanged.
   * - ``ENABLE`` set while a disabled record is in the judge
     - The record passes unchanged. The next record that arrives with
       ``ENABLE`` at 1 finds every deadline closed and no previous record.
   * - ``ENABLE`` cleared and set again with no record in between
     - The next enabled record finds every deadline closed.
   * - Settings write while an enabled record is in the judge, or while
       ``ENABLE`` is 1
     - Refused with ``pslverr``; nothing changes (see `Write rules`_).
   * - Settings write while ``ENABLE`` is 0 and only disabled records are
       in the judge
     - Accepted. The disabled records pass unchanged and do not read the
       settings.
   * - Order error on a source record or a veto record
     - Every deadline is closed, the record is neither cross-talk nor
       vetoed, the error counts, and then its own update opens its
       deadline.
   * - Order error on a record that is not a source
     - Every deadline is closed and stays closed until the next source.
   * - Both rules hold for one record
     - Both count, and the record is tagged or removed as in `Actions and
       counts`_.
   * - A record on a channel that lists itself in its ``NEIGHBORS`` mask
     - It is judged against the deadline that earlier sources of its channel
       left, never its own, and then updates it.
   * - Two records with equal *T*
     - In order. The later one is judged against the earlier one's update.
   * - A counter read in the clock in which its increment shows
     - The read returns the contents of the clock before ``pready``, so an
       event of clock *e* is in a read with ``pready`` in clock *p* exactly
       when *e* + ``L_COUNT`` <= *p* - 1.
   * - A low read of one counter and an increment of another between the
       low and high reads
     - The high word comes from the holding register, so it belongs to the
       counter whose low word was read.
   * - Write of one to a sticky bit and a new event of that bit showing in
       the same clock
     - The bit stays set.
   * - A first beat held when ``m_axis_tready`` stays low
     - The record completes and is judged. It waits in the FIFO, which the
       credit rule keeps from overflowing.
   * - Reset with records inside the filter
     - Every record and held beat is discarded without a count; the
       counters return to 0.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
   * - Beat with ``tlast`` = 1 where a first beat is expected
     - Discarded alone; ``FRAME_ERRORS`` and ``FRAME_ERROR``
   * - Second beat without ``tlast``
     - Both beats discarded, input resynchronizes after the next beat with
       ``tlast``; ``FRAME_ERRORS`` and ``FRAME_ERROR`` once
   * - Record with *T* below the previous enabled record's
     - Order error: deadlines closed, ``ORDER_ERRORS`` and ``ORDER_ERROR``
   * - APB access to an unmapped or unaligned address
     - ``pslverr``, reads 0, changes nothing
   * - Write to ``ID``, ``VERSION``, a counter or a per-channel count
     - ``pslverr``, changes nothing
   * - Settings write while the judge is locked
     - ``pslverr``, changes nothing
   * - ``XT_ACTION`` or ``VETO_ACTION`` write of 3
     - ``pslverr``, changes nothing

Latency constants
-----------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``L_JUDGE``
     - 4 clocks
     - from a record's arrival clock to its verdict and FIFO store
   * - ``L_FILTER``
     - 6 clocks
     - from a record's arrival clock to its first output beat, FIFO empty
       and ``m_axis_tready`` high
   * - ``L_COUNT``
     - 6 clocks
     - from an event to the registers that show it
   * - ``FILTER_FIFO_DEPTH``
     - 8 records
     - entries of the output FIFO
   * - register access
     - 2 wait states
     - APB access to any register
