Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had not taken part in it and who worked concrete cases through the plan step
by step. Later reviews of the plan and of changes to it added five cases, and the reviews of
the three companion blocks are listed at the end. Every fault they
could show is listed below with the fix that went into the design and the test
or run that covers it.

Test names refer to the test plan in the verification document. A test runs
with ``make test-<name>``, and a measurement with ``make measure-<case>``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 1,000 LSB pulse 40 samples after an 8,000 LSB pulse, on a tail
       600 LSB above the baseline. A CFD taken from the long-term baseline
       never crosses, so the pulse arms and vanishes without a record or a
       loss count. In a 300 LSB undershoot a small pulse is lost the same way
       and a larger one walks by 1.5 ns.
     - high
     - The CFD is taken from the level latched at arming. An arm that finds
       no crossing is counted as rejected and its clocks are dead time.
     - ``top_local_level`` (records and timing shift on a tail and in an undershoot, ``REJECTED`` for arms without a crossing), ``top_undershoot``
   * - R2
     - Sync armed while stopped, then ``RUN`` set. The edge arrives mid-run,
       ``now`` jumps back, queued records wait for milliseconds and output
       time stamps fall.
     - high
     - The stopped-and-empty test is made in the clock of the load. One load
       per arm. An edge that cannot load sets ``SYNC_MISSED``.
     - ``top_sync_mid_run`` (edge mid-run missed, load while stopped, time stamps against the truth), ``top_sync``
   * - R3
     - ``now`` wraps, at once after a load just below the wrap. A modular
       deadline sends a record early and out of order, or a wider deadline
       is never reached and the queue blocks.
     - high
     - Eligibility and order use serial-number arithmetic on the time stamp.
     - ``top_sync`` (load 15,000 clocks below the 48-bit wrap, traffic across it), ``merger`` (wrap phase)
   * - R4
     - A 1,000 LSB event with an 8,000 LSB pulse starting 2 samples before
       its gate end. The second trigger's CFD time lies after the gate, so
       nothing is flagged and the total grows by about 12,000 unflagged.
     - medium
     - Triggers and pile-up marks carry their onset and are matched to gates
       by onset.
     - ``top_gate_edges`` (onsets -1, 0 and +1 from both gate edges, flags checked by the rule)
   * - R5
     - A counter clear in the clock of a loss increment zeroes the count, so
       a trigger has neither record nor loss count. A snapshot followed by a
       separate clear loses everything between them.
     - medium
     - A clear loads that clock's increment. One snapshot-and-clear command
       acts on one edge.
     - ``top_snapshot_clear`` (three snapshot-and-clear commands on 16 busy channels, conservation)
   * - R6
     - The baseline rounded to Q14.2 before subtraction. The gate length
       times the rounding error reaches 32 LSB-samples on the total, and
       class disagreement with a double-precision model is 2.6 to 4.7 %.
     - high
     - The baseline is subtracted as Q14.10 and rounded once to the
       integral's two fraction bits.
     - ``make measure-class_agreement``
   * - R7
     - Linear CFD interpolation on fast pulses gives 229 ps rms at a 1.1 ns
       rise and 115 ps at 1.7 ns, whatever the CFD delay and fraction.
     - high
     - A 64-entry fraction-correction table shared by all channels. The
       timing figure is measured at a 2.0 ns rise.
     - ``make measure-timing`` (loaded and identity tables)
   * - R8
     - A single 2,000 LSB pulse. Its second difference has a positive tail
       lobe of about a third of the amplitude, far above any usable
       hysteresis, so a rule that flags any third lobe flags nearly every
       pulse.
     - high
     - The single-pulse pattern is positive, negative, then a positive tail
       of any height. Only a second negative lobe below the hysteresis marks
       pile-up.
     - ``top_pileup_shapes`` (lone 8,000 LSB unflagged, 8,000 + 800 LSB at 20 ns flagged), ``make measure-pileup_single``
   * - R9
     - After a stall the eight oldest records sit on one channel. Each pop
       waits for a RAM read of the next key and a 16-way minimum, about
       6 ns, so one record per two clocks cannot be met.
     - medium
     - The budget is one record per four clocks, and the first two keys of
       each queue are kept in flops.
     - ``merger`` (rate phase, one record per four clocks from full queues), ``make measure-rate``
   * - R10
     - Tail = total - 1 with total = 2\ :sup:`20` + 1023. The midpoint
       reciprocal is slightly too large, the product wraps to 0x001F and the
       event is classed gamma.
     - low
     - The ratio saturates at 0xFFFF, and tail >= total gives 0xFFFF
       directly.
     - ``processor`` (``tail_below_total`` case, totals at the top of every interval and 2\ :sup:`20` + 1023)
   * - R11
     - A 60 LSB pulse below the arming threshold, then 15 samples later a
       600 LSB pulse. The pile-up mark arrives before the second pulse's
       event opens and is thrown away.
     - medium
     - The channel keeps the onsets of recent marks and of the latest
       trigger and checks them when an event opens.
     - ``top_pileup_shapes`` (60 LSB 12 and 15 samples ahead of 600 LSB,
       ``PILEUP`` set). At 9 samples one case in four is not flagged, by the
       RTL and the model alike, and is listed as a known issue.
   * - R12
     - A polarity change applied while the channel runs gives a spurious
       event and a stale baseline. Warm-up after enable was counted as live
       time.
     - low
     - A polarity change re-seeds the baseline and restarts warm-up. Warm-up
       is dead time.
     - ``top_polarity_live`` (polarity flipped and restored under traffic, an enable under traffic, ``LIVE`` + ``DEAD`` against the enabled clocks)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - At 1 Mcps with a 16-sample hold-off and a 16 LSB window, the slow
       tail of each pulse falls back inside the window long before the gate
       ends and is averaged into the baseline. The bias of about 2.4 LSB
       removes about 580 from the next tail integral, so ratios shift with
       count rate.
     - high
     - Samples from an arm to the end of its trigger's gates (or hold-off,
       if later) are busy and never update the baseline or the noise
       estimate.
     - ``top_slow_tail_rate`` (1 Mcps, 5 % slow light of 150 ns, ``BASELINE_STATUS`` within 1.5 LSB of the lane level)
   * - S2
     - A DC step of 40 LSB on a channel running at 1 Mcps. Every quiet
       sample lies outside the window, and each trigger restarted the
       excursion timer, so the baseline would never be re-seeded.
     - high
     - A trigger does not restart the excursion timer. Busy samples pause
       it, and only a run of 16 samples inside the window clears it.
     - ``top_dc_step`` (40 LSB step at 1 Mcps, baseline within 1.5 LSB of the new level inside 8,000 clocks)
   * - S3
     - The output is stalled for more than 2\ :sup:`47` clocks (78 hours).
       Every queued head then looks younger than ``now`` and none is
       eligible, so the block hangs until reset.
     - medium
     - Time is kept as 64 bits inside the block and the merger compares
       64-bit time stamps, so the limit is 2\ :sup:`63` clocks (about 580
       years). Records carry the upper 16 bits as a time-stamp extension.
     - ``merger`` (long-stall and stall-wrap phases, jumps past 2\ :sup:`47` and 2\ :sup:`48` clocks)
   * - S4
     - ``APPLY`` written while an arm is in progress. The arm becomes a
       trigger, the next clock looks idle, and the event opens with the new
       ``PRE`` but a reference sample found with the old CFD delay.
     - medium
     - Idle also requires that no trigger is on its way to the integrator,
       and a pending ``APPLY`` blocks new arms until the copy is made.
     - ``top_apply_busy`` (old settings for an arm or trigger under way, copy waits), ``top_apply_edge``, ``trigger`` (``settings`` case)
   * - S5
     - Channels carry a 16-bit sample tick, and the event processor rebuilds
       the time stamp from ``now``, which is exact only if no sync load falls
       between a sample and its rebuild. In the clock in which ``RUN`` falls,
       a channel whose ``APPLY`` copy ended two clocks earlier can report idle
       while its input register still holds a sample that can arm, so a load
       in that clock would rebuild that event's stamp across the load.
     - medium
     - ``STATUS.IDLE`` stays low for one clock after ``RUN`` falls, so the
       stopped-and-empty test of a sync load cannot pass in that clock. The
       event processor's checker asserts that the age of every event at the
       rebuild stays below ``L_REL``.
     - ``processor`` (stamps rebuilt across the low-half carry and the 64-bit
       wrap), ``top_sync``, ``top_sync_mid_run``; no directed case reaches a
       sync edge in the clock in which ``RUN`` falls (listed as a known issue)

Multiplicity analyzer review
----------------------------

The plan of the multiplicity analyzer was reviewed in the same way before its
RTL was written. Analyzer tests run with ``make test-analyzer_<case>``, the
system test with ``make test-system_correlated``, and the analyzer's
measurements with ``make measure-analyzer_<case>``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Time kept in 38 bits, a serial range of 2\ :sup:`37` units (4.3 s).
       In a 600 s assay the anchor test calls an event at 5.0 s earlier than
       the anchor, so about half the triggers go uncounted with no status.
       After a 5 s pause upstream, new records read as order errors and taps
       stop on events from before the gap, pinning the history.
     - high
     - The order check and the anchor test compare the full 70-bit time.
       ``WARM`` stays set until the anchor moves. An event after a gap of
       2\ :sup:`22` units or more carries a break bit, engines never compare
       across a break, and taps step past events before a break without
       comparing.
     - ``analyzer_m1_time_range`` (traffic past 2\ :sup:`37` units, a gap of
       5 s worth of units, gaps just below and at 2\ :sup:`22` units, every
       counter and bin against the model)
   * - M2
     - Two triggers with equal or close times move no tap and finish in
       consecutive clocks, but a one-port histogram takes one increment per
       two clocks. Increments are lost and the histograms no longer sum to
       ``TRIGGERS``.
     - high
     - Every histogram sits on a one-read one-write register file with one
       increment per clock and forwarding. The gate engine hands its results
       over a valid/ready handshake and stalls.
     - ``analyzer_m2_equal_times`` (runs of 3 to 40 equal times and pairs
       half a sample apart), ``analyzer_histogram`` (increments every clock
       to one word), the conservation check of every analyzer case
   * - M3
     - ``TREADY`` always high beside a readout that is ready half the time. A
       beat held for two clocks is taken twice, the record becomes a framing
       error and about half of all records are lost.
     - high
     - The specification gives the broadcast connection, in which the
       analyzer's ``TVALID`` is the discriminator's ``TVALID`` AND the
       readout's ``TREADY``.
     - ``system_correlated`` (random readout back-pressure, analyzer counts
       against the model run on the records the readout received)
   * - M4
     - ``ROSSI_SHIFT`` = 8 at 16 Mcps gives 32 hits per trigger against 31
       clocks per event, so the Rossi backlog grows until the history drops.
       An APB read of a Rossi bin that waits for a free RAM slot holds
       ``PREADY`` low for milliseconds.
     - high
     - ``ROSSI_SHIFT`` is limited to 0 to 6 (a window of up to 512 samples).
       A pending host read takes the next read slot of the histogram RAM, so
       every histogram access completes with exactly four wait states.
     - ``analyzer_rate`` (16 Mcps with ``ROSSI_SHIFT`` = 6 and the 512-record
       burst, no drop), ``analyzer_m4_histogram_reads`` (reads of every
       histogram under full traffic, wait states counted)
   * - M5
     - The discriminator's after-loss flag rides on the channel's next
       record, which may be a gamma that the class mask rejects. A lost
       neutron goes unnoticed and counted triggers see a broken history.
     - medium
     - After-loss is tested on every framed record of a masked-in channel
       before selection. It counts in ``UPSTREAM_LOSS``, sets ``LOST`` and
       moves the anchor.
     - ``analyzer_m5_after_loss`` (after-loss on a selected, an unselected
       and a masked-out record, counted triggers waiting for the new
       look-back)
   * - M6
     - The history fills with the A gate of the last trigger. Every new event
       is then dropped, and with no new trigger the taps never move, so the
       history stays full until ``ENABLE`` is cleared.
     - high
     - After a history drop or an upstream loss the gate engine finishes the
       triggers stored before the loss and then lets its taps pass every
       entry stored before it. Counted triggers never reach back past the
       anchor, so no count changes.
     - ``analyzer_history_full`` (a stream that outruns the engines, then a
       sparse tail in which the history empties and warms up again),
       ``analyzer_release_after_loss`` (events stored before an upstream loss
       leave the history, so both halves fit without a drop)

Gain-stabilization engine review
--------------------------------

The plan of the gain-stabilization engine was reviewed in the same way before
its RTL was written. Its unit tests run with ``make test-gain_loop`` and
``make test-gain_tracker``, its directed cases with
``make test-gain_<case>``, and its measurements with
``make measure-gain_<case>``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A peak 15 % high (4.4 sigma above its set position) on a falling
       exponential background. The left window holds more background than the
       right holds background and peak tail, so a batch of 1,024 gives an
       imbalance of about -78, and the loop raises the gain until the code
       reaches ``CODE_MAX``. Background still fills every batch, so the
       timeout never fires. At 100 % background a start 10 % off does not
       converge either.
     - high
     - A run guard: ``RUN_LIMIT`` consecutive acting batches of one sign hold
       the code and set ``NO_PEAK``, ``GUARD`` and the sticky ``LOST``. The
       timeout is kept for a source that is gone. The closed-loop conditions
       state the background (decay length of a third of the peak position,
       20 % of the peak's height there) and a half width of 2 sigma.
     - ``gain_run_guard`` (a run one below and at ``RUN_LIMIT``),
       ``measure-gain_loop`` (starts 10 % off and just inside the capture
       range converge), ``measure-gain_lost`` (a start 20 % off ends in
       ``NO_PEAK`` and ``LOST`` with the code held, not at a limit),
       ``measure-gain_drift`` (``NO_PEAK`` never set while following a drift)
   * - G2
     - Settle measured on record time from the batch-end record. After a
       5 ms readout stall the update happens at the end of the stall, and a
       whole batch of records taken at the old gain or while the analog
       stage settles has record times past the settle, so the same
       correction is applied twice and the peak overshoots to -1.8 %. A host
       ``CODE`` write followed by setting ``TRACK`` had no settle at all.
     - high
     - Settle in clocks of record arrival, from the arrival of the batch-end
       record of every acting batch and from a host ``CODE`` write.
       ``SETTLE`` covers the loop latency, the discriminator's release of a
       record and the analog settling, and the specification bounds what a
       stall during a settle can still let through (8 records per channel).
     - ``gain_settle_edges`` (records ``SETTLE`` - 1 and ``SETTLE`` clocks
       after an acting batch end and after a ``CODE`` write),
       ``gain_readout_stall`` (a stall across a settle, the model run on the
       logged arrival clocks), ``gain_tracker``
   * - G3
     - Settle test in the input ahead of the tracker. Record *k* ends an
       acting batch at clock *c* + 3, and record *k* + 1 of the same channel,
       two clocks behind, takes its settle test at *c* + 4 before the settle
       state is written. It is counted and the next batch ends one record
       early, in about one batch end in sixteen of the rate test.
     - high
     - The settle decision is part of the tracker's per-channel update,
       after the batch-end and deadband decision of the channel's previous
       record. One channel's state closes within two clocks, and the wide
       compares are prepared outside that recurrence.
     - ``gain_same_channel_spacing`` (records of one channel two and four
       clocks apart across an acting batch end), ``gain_tracker``,
       ``measure-gain_rate`` (``BATCH_LOG2`` = 4, batch ends in consecutive
       records)
   * - G4
     - ``POLARITY`` in ``CTRL`` beside ``ENABLE``, under the rule that global
       settings are refused while ``ENABLE`` is 1. Either a write of
       ``CTRL`` = 0 is refused and only a reset can stop the engine (sending
       every code to ``CODE_RESET``), or ``POLARITY`` can flip while running
       and a channel runs to ``CODE_MAX`` in a few batches.
     - high
     - ``POLARITY`` has a word of its own and is refused while ``ENABLE`` is
       1. ``CTRL``, ``TRACK`` and ``STATUS`` can be written at any time.
     - ``gain_writes_while_running`` (``CTRL``, ``TRACK`` and ``STATUS``
       writes taken while running, a ``POLARITY`` write refused with
       ``pslverr`` and no change), ``gain_refused_writes``
   * - G5
     - Code 40,000 with ``TRACK`` off, ``CODE_MAX`` lowered to 36,000, then
       tracking starts and the first acting batch asks for +10 codes. The
       clamp to [``CODE_MIN``, ``CODE_MAX``] drops the code by 4,000 in one
       strobe, 400 times ``MAX_STEP`` and against the step.
     - high
     - The limits bound the move: the new accumulator is clamped to
       [min(``CODE_MIN``, old), max(``CODE_MAX``, old)]. A ``CODE`` write
       outside the limits and a limit write that would leave ``CODE_MIN``
       above ``CODE_MAX`` are refused.
     - ``gain_loop`` (a code outside the limits on either side, steps
       toward and away from them), ``gain_code_outside_limits`` (the case
       above at the top level), ``gain_refused_writes``

Cross-talk and veto filter review
---------------------------------

The plan of the cross-talk and veto filter was reviewed in the same way before
its RTL was written. Its judge unit test runs with ``make test-filter_judge``,
its directed cases with ``make test-filter_<case>``, and its measurements with
``make measure-filter_<case>``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - ``XT_ACTION`` = drop. A source on channel 4 arrives at clock *a* - 2
       and a neutron on its neighbor 5 at *a* with ``ENABLE`` at 1, and a
       ``CTRL`` write that clears ``ENABLE`` lands at *a* + 1, before the
       verdict. One reading judges the neutron against deadlines already
       cleared and passes it, another drops it but no longer counts it, and
       then ``RECORDS_IN`` = ``RECORDS_OUT`` + ``DROPPED`` + 1 when idle. The
       model and the RTL can each take a different reading.
     - high
     - ``ENABLE`` in a record's arrival clock decides every effect of the
       record (the state it is judged against, its own update, its action and
       every count), even if ``ENABLE`` changes while it is in the judge. A
       record that arrives while ``ENABLE`` is 0 passes, updates nothing and
       counts only in ``RECORDS_IN`` and ``RECORDS_OUT``.
     - ``filter_enable_offsets`` (``ENABLE`` cleared and set at every clock
       offset from a cross-talk record's arrival, with tag and with drop,
       checked against the model and by conservation), ``filter_judge``
   * - F2
     - A 10 MeV muon in the paddle clips the ADC (``BAD_SAMPLE``), saturates
       ``TOTAL`` or piles up with the paddle's background. With one flag mask
       for sources and veto records, the default ``SOURCE_FLAG_REJECT`` keeps
       the muon from opening the veto window, and the burst of neutrons after
       it passes as a triple.
     - high
     - The veto record has its own mask, ``VETO_FLAG_REJECT``, with channel
       fault only at reset. The veto stimulus includes clipped, saturated and
       piled-up muons that must still veto.
     - ``filter_veto_flags`` (a muon record with each flag),
       ``measure-filter_veto`` (flagged muons in the stream)
   * - F3
     - The cross-talk target fails for a correct design. Fission siblings
       that land in neighbors within 30 ns are rightly marked but counted as
       accidental marks (about 300 sibling pairs in 10\ :sup:`6` records,
       beyond 3 standard deviations of 10\ :sup:`4` accidentals), and a
       pile-up flagged source never opens a window, so its injected
       cross-talk is not marked (about 18 % of records carry pile-up at
       400 kcps).
     - high
     - A mark is expected only where the injected record's source
       qualifies. The accidental fraction is counted on independent neutrons
       and predicted from the coverage of their neighbors' source windows in
       the generated stream. Sibling marks are checked against the model
       only.
     - ``measure-filter_crosstalk`` (flags at the discriminator's rates)
   * - F4
     - A FIFO of *N* records with ``m_axis_tready`` low holds *N* - 1 records
       and one is in the judge, which leaves one free entry for one accepted
       record. A rule of room for every record already accepted keeps
       ``s_axis_tready`` high, and a further record is accepted with no entry
       left, so it is lost or overwrites the unsent head.
     - high
     - ``s_axis_tready`` is high only while the free entries cover every
       accepted and unstored record (a held first beat counts) plus one more,
       from registered state. The specification gives the depth that follows
       from ``L_FILTER``.
     - ``filter_output_hold`` (output held low for 100,000 clocks with
       records back to back), the filter's proof of no overflow and no loss at
       a small depth (``make formal``)
   * - F5
     - The system target asks that without the filter the doubles exceed
       those of a source without cross-talk by more than 5 standard
       deviations. The analyzer's default ``PREDELAY`` of 16 samples (32 ns)
       keeps cross-talk 3 to 20 ns late out of the R+A gate, so cross-talk
       adds no doubles and a correct filter fails the target.
     - high
     - The system measurement sets ``PREDELAY`` = 1 sample and ``GATE`` = 32
       samples with neutrons selected, so cross-talk falls in the R+A gate.
     - ``measure-filter_system``
