Salakot-PSD verification
========================

The whole block is verified at its ports by one SystemVerilog testbench,
``slk_tb_top``, and a Python model. For each test case the model writes the
ADC samples and a list of register commands. The testbench replays them into
``slk_top``, checks the bus protocols on every clock, and logs every record
and every register read. The Python checker then runs the same stimulus
through its fixed-point model of the specification and compares the logs
field by field. A run passes only when the testbench and the checker both
pass. The units also have their own testbenches, bound checker modules and
formal proofs. The merger's proofs are described beside them in
``dv/formal/merger``. The multiplicity analyzer is verified the same way, by
its own testbench and model, in the last part of this document, which also
covers its proofs.

Running the tests
-----------------

Run every command from the top of the repository. The Python side needs the
virtual environment in ``build/venv``.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make test``
     - every registered test, unit and top level, each with the model check
   * - ``make test-top``
     - only the top-level runs of ``make test``
   * - ``make test-top_<case>``
     - one case on its simulators and seeds, for example
       ``make test-top_sync``
   * - ``make test-top_<case>-<simulator>``
     - one case on one simulator (``team``, ``verilator`` or ``icarus``)
   * - ``make measure``
     - the long measurement runs, each followed by the figures of merit
   * - ``make test-top_registers_netlist-icarus``
     - the register case on Icarus through a written-out netlist
   * - ``make test-icarus``
     - every directed case of the block on Icarus through the same netlist

A run leaves its files in ``build/test/top_<case>/<simulator>/<seed>/``:
``run.log`` from the simulator, ``records.txt`` and ``apb.txt`` from the
testbench, ``check.log`` from the checker, links to the case files, and
``result`` with ``PASS`` or ``FAIL``. The case files themselves are written
once into ``build/top/cases/<case>/`` by ``python -m slk_model.cases``, and
they are written again when the model changes.

To repeat a single run, name it by test, simulator and seed. This writes the
case files if needed, runs the simulator and then the checker:

.. code-block:: sh

   make check-top_basic-team-1

Testbench
---------

The testbench is built from plain modules without classes or interface ports,
so the same files run in the team simulator, Verilator and Icarus. Every
model drives its outputs from the clock edge that starts a clock, so the
design sees a command in exactly the clock that ``cmds.txt`` names.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``slk_tb_top``
     - clock (2 ns), design instance, cycle limit, progress, drain and verdict
   * - ``slk_tb_sequencer``
     - reads ``cmds.txt``, owns ``rst_n`` and the clock count *t*, and starts
       each command in its clock
   * - ``slk_tb_adc_lanes``
     - replays ``stim.hex`` on all 16 lanes, line *t* in clock *t*
   * - ``slk_tb_apb_master``
     - APB transfers with the fixed timing below, checks ``pslverr`` and read
       data, writes ``apb.txt``
   * - ``slk_tb_axis_sink``
     - random ``m_axis_tready``, long stalls, stream checks, writes
       ``records.txt``
   * - ``slk_tb_sync_driver``
     - ``sync_in`` pulse of 8 clocks
   * - ``slk_tb_apb_monitor``, ``slk_tb_axis_monitor``
     - concurrent assertions and cover points on the ports, bound into
       ``slk_tb_top`` by ``slk_tb_bind.sv``
   * - ``slk_tb_netlist``
     - ``slk_top`` wrapper around the netlist that Yosys writes for Icarus

The monitors are listed in ``dv/tb/slk_tb_monitors.f`` and are compiled by
the team simulator and Verilator only, because Icarus has no concurrent
assertions. The checks that matter are also made procedurally in the
bus-functional models, so an Icarus run still catches them.

Icarus cannot read the interface ports between the units. For Icarus the
design is first elaborated by Yosys with the slang front end and written out
as one flat module, ``slk_top_netlist``, with the RAM macros left as black
boxes. The Icarus model files of the macros are then read as usual. One
Icarus image of this netlist and the testbench serves every case.

A netlist that keeps the units and their interfaces as module ports can be
written the same way (``--best-effort-hierarchy``), but it simulated no
faster: the register case took 99 seconds against 85 for the flat netlist,
50 to 60 clocks a second for both. So the flat netlist stays.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Written by
     - Contents
   * - ``stim.hex``
     - model
     - one line per clock from *t* = 0, 16 words of four hex digits, lane 0
       first, word = ``valid`` << 15 \| ``over_range`` << 14 \| data. After
       the last line the lanes keep the last data with ``valid`` set.
   * - ``cmds.txt``
     - model
     - ``<clock> <op> <args>``, ``#`` starts a comment
   * - ``records.txt``
     - testbench
     - ``<t> <beat 0> <beat 1>`` per record, *t* being the clock of the
       second beat's handshake
   * - ``apb.txt``
     - testbench
     - ``<t> <address> <data> <pslverr>`` per completed read

The clock count *t* restarts at 0 after every ``RESET``, and the lanes replay
``stim.hex`` from its first line. The testbench writes a ``# RESET`` line into
both logs, which the checker uses to split them.

A command starts at its clock or in the clock after the previous command has
finished, whichever is later. After a ``RESET`` the next command may start in
clock 0.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
     - Finished
   * - ``W <addr> <data> [<strb>]``
     - APB write, setup in clock *c*, access in *c* + 1 to *c* + 3, fails on
       ``pslverr``
     - *c* + 3
   * - ``WE <addr> <data> [<strb>]``
     - APB write that must end with ``pslverr``
     - *c* + 3
   * - ``R <addr> <expected> <mask>``
     - APB read, fails on ``pslverr`` or on a masked mismatch
     - *c* + 3
   * - ``RE <addr>``
     - APB read that must end with ``pslverr`` and read 0
     - *c* + 3
   * - ``RL <addr>``
     - APB read, logged only
     - *c* + 3
   * - ``SYNC``
     - ``sync_in`` high in *c* to *c* + 7
     - *c* + 7
   * - ``READY <percent>``
     - ``m_axis_tready`` high with this chance in each clock from *c* on;
       100 until the first ``READY``
     - *c*
   * - ``RESET <n>``
     - ``rst_n`` low in *c* to *c* + *n* - 1
     - last low clock
   * - ``END``
     - stop issuing, then run until the output has been idle for 2,000
       clocks
     -

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+case=<dir>``
     - ``.``
     - folder holding ``stim.hex`` and ``cmds.txt``
   * - ``+out=<dir>``
     - the case folder
     - folder for ``records.txt`` and ``apb.txt``
   * - ``+max_clocks=<n>``
     - 2,000,000
     - cycle limit, counted over resets as well; the run fails when it is
       reached
   * - ``+seed=<n>``
     - 1
     - seed of the ready pattern, the stalls and ``pprot``
   * - ``+stall_rate=<n>``
     - 64
     - chance in 65,536 per clock that a long stall of 16 to 256 clocks
       starts, while ``READY`` is between 1 and 99
   * - ``+reset_clocks=<n>``
     - 16
     - length of the reset before clock 0
   * - ``+progress=<n>``
     - 10,000
     - clocks between progress lines, 0 for none

Checks on every run
~~~~~~~~~~~~~~~~~~~

These checks do not depend on the model. The first failure of each kind is
printed as a line starting with ``ERROR``, and the run ends with ``PASS`` or
``FAIL`` and a nonzero exit code on failure.

.. list-table::
   :header-rows: 1

   * - Interface
     - Check
     - Where
   * - input files
     - every line of ``cmds.txt`` and ``stim.hex`` parses, and ``END`` is
       present
     - sequencer, lanes
   * - APB
     - ``pready`` low in the setup clock and the first two access clocks,
       high in the third
     - master, monitor
   * - APB
     - ``pready`` and ``pslverr`` low outside an access phase, ``pslverr``
       only with ``pready``
     - master, monitor
   * - APB
     - ``pready``, ``pslverr`` and ``prdata`` low in every clock with
       ``rst_n`` low
     - master, monitor
   * - APB
     - ``pslverr`` as the command expects, read data under the mask
     - master
   * - AXI4-Stream
     - ``tvalid`` low in every clock with ``rst_n`` low and in clock 0
     - sink, monitor
   * - AXI4-Stream
     - ``tvalid``, ``tdata`` and ``tlast`` held while ``tready`` is low
     - sink, monitor
   * - AXI4-Stream
     - ``tlast`` on every second beat and only there
     - sink, monitor
   * - AXI4-Stream
     - no unknown bits in ``tvalid`` after reset or in a valid beat
     - sink, monitor
   * - records
     - the 64-bit time stamp (``TIMESTAMP_EXT`` and ``TIMESTAMP``) never
       decreases from one record to the next, except across a ``RESET``
     - sink
   * - whole run
     - the cycle limit is not reached
     - top

The checker compares every record with the model (all fields, and the output
order by time stamp, fraction and channel), the earliest clock a record may
leave, every logged read including the counter snapshots, and the
conservation of triggers against classes, losses and drops.

Random back-pressure alone keeps the check exact, because the cases that use
it keep every queue well below its 8 records. A ``READY`` 0 stall lets
records be dropped, and the checker then accepts a missing record only when
8 earlier records of its channel were still waiting, and checks
``AFTER_LOSS`` against the drops. A ``READY`` 0 that is still in force at a
``RESET`` allows no drops. Records released within 200 clocks of its start
are optional, no second beat may complete after it, and a case can require
that records were waiting when the reset came. The lanes replay the same
stimulus after the reset, so a held record that came out again would leave
before its age reached ``L_REL`` or repeat a key, and both are reported.

Tests
-----

``make test`` runs the directed cases below. Seeds change the random start
state of the design and the ready pattern of the sink, and the case files
are the same for every seed. In the team simulator the design starts in a
random two-state condition, and in Verilator every register starts random.
Three cases run with random back-pressure: ``basic`` and
``tables_under_traffic`` with a ready chance between 1 and 99 % and the
sink's long stalls, and ``reset_mid_traffic`` with the output held off up to
the reset. The long runs that measure the figures of merit are kept in
``make measure``.

.. list-table::
   :header-rows: 1
   :widths: 18 14 38 30

   * - Test
     - Runs
     - Covers
     - Requirement or finding
   * - ``top_registers``
     - team 1, 2; Verilator 1, 2
     - reset value of every register and counter after a random start, error
       responses (unmapped, misaligned, read-only, threshold strobes), field
       clamps, byte strobes, W1S and W1C bits, shadow and active copies,
       threshold banks and ``SWAP``, snapshot of ``now``
     - register map, reset
   * - ``top_apply_edge``
     - team 1
     - steps placed one sample before and at the first sample governed by an
       ``APPLY`` copy
     - configuration and apply, S4
   * - ``top_basic``
     - team 1, 2
     - isolated pulses on four channels, classes ``INVALID`` before the first
       swap and classified after it, with ``READY`` 50 and long stalls
     - record format, class, time order
   * - ``top_same_clock``
     - team 1
     - all 16 channels trigger in the same clock, eight times
     - round robin, equal time stamps in channel order
   * - ``top_reset_mid_traffic``
     - team 1, 2; Verilator 1, 2
     - ``RESET`` while records are queued behind ``READY`` 0 held for
       1,000 clocks, so that ``tvalid`` is high when ``rst_n`` falls, then
       an access in clock 0, with ``TAIL_WINDOW`` 300 so that ``RIDING`` is
       set. Channel 4 has pile-up pairs, each followed 100 samples later by
       a lone pulse whose gate starts after the pair's mark.
     - reset, clock 0, marks matched by onset
   * - ``top_sync``
     - team 1
     - sync load while stopped, a missed sync while running, a load just
       below the 48-bit wrap and a run across it
     - time base and sync, R2, R3
   * - ``top_apply_under_traffic``
     - team 1
     - ``APPLY`` of new gates and thresholds on busy channels
     - S4, idle rule
   * - ``top_snapshot_clear``
     - team 1
     - three snapshot-and-clear commands under traffic on all channels
     - R5, conservation
   * - ``top_tables_under_traffic``
     - team 1
     - threshold reloads and back-to-back ``SWAP`` under traffic, with
       ``READY`` 30 and then 70 and long stalls
     - ``BANK`` bit, swap timing
   * - ``top_gate_edges``
     - team 1
     - second pulses with onsets one sample inside and outside the gate, at
       both ends, with ``PRE`` 0 to 32
     - R4, gate edge rule
   * - ``top_undershoot``
     - team 1
     - small pulses on the undershoot of large ones, with ``TAIL_WINDOW``
     - R1, ``RIDING``
   * - ``top_overrange_stuck``
     - team 1
     - over-range and missing samples, stuck bits and their W1C clear
     - bad samples, ``CHANNEL_FAULT``, ``STUCK``
   * - ``top_stall``
     - team 1
     - output held off for 25,000 clocks at about 1 Mcps per channel
     - drops, ``AFTER_LOSS``, R9
   * - ``top_loss_burst``
     - team 1
     - ten pulses 20 samples apart fill the eight event slots, so triggers
       are lost and the next event carries ``AFTER_LOSS``
     - open events and losses, ``LOST``
   * - ``top_local_level``
     - team 1
     - 1,000 LSB pulses 40 samples into the tail of 8,000 LSB pulses and in
       their undershoot, the same pulses alone, and ramps whose CFD never
       crosses
     - R1
   * - ``top_sync_mid_run``
     - team 1
     - sync armed while stopped with the edge after ``RUN`` is set, then a
       load while stopped and drained
     - R2
   * - ``top_pileup_shapes``
     - team 1
     - lone 8,000 LSB pulses, 8,000 + 800 LSB pairs 20 ns apart, and 60 LSB
       pulses under a threshold of 150 that lead 600 LSB pulses by 9, 12 and
       15 samples
     - R8, R11
   * - ``top_polarity_live``
     - team 1
     - polarity inverted and restored by ``APPLY`` under traffic, a channel
       enabled under traffic
     - R12, live and dead time
   * - ``top_slow_tail_rate``
     - team 1
     - 1 Mcps per channel of pulses with 5 % slow light decaying in 150 ns,
       ``BASELINE_STATUS`` read every 1,500 clocks
     - S1
   * - ``top_dc_step``
     - team 1
     - a 40 LSB DC step on a channel at 1 Mcps with ``EXC_TIME`` 64,
       ``BASELINE_STATUS`` read every 300 clocks, a second channel without
       the step
     - S2
   * - ``top_apply_busy``
     - team 1
     - ``APPLY`` of new ``PRE``, ``CFD_DELAY`` and ``THRESHOLD`` completing
       1, 3 and 12 samples after an arm started, and on an idle channel
     - S4, configuration and apply
   * - ``top_short_gate_marks``
     - team 1
     - ``PRE`` 32 with a 16-sample total gate, so every gate ends before its
       trigger, and a 60 LSB pulse 9 to 20 samples ahead of each larger
       pulse; the larger pulse's own mark, seen before the event opens, lies
       past the gate end and must not set ``PILEUP``
     - event flags by onset, mark history
   * - ``top_disabled_channel``
     - team 1, 2; Verilator 1, 2
     - pulses on a channel that is off, which is then enabled under traffic
       in an odd clock with a missing sample; a channel switched off with an
       event held and an arm in progress, given new settings while off and
       enabled again; a channel off for 40 clocks with an event held and for
       4 clocks inside an arm; stuck bits found one window after an enable
       clock, kept while off and cleared by the next one; a channel never on
     - channel enable, quiet state of an off channel
   * - ``top_registers_netlist``
     - Icarus 1, run by ``make ci`` beside ``make test``
     - the register case on the netlist that Icarus reads
     - portability of the design and testbench
   * - ``top_<case>_netlist``
     - Icarus 1, run by ``make test-icarus``, outside ``make ci``
     - every directed case above on the netlist that Icarus reads
     - portability of the design and testbench

The mutant runs also use ``make test-top_overrange_stuck-verilator``, which
builds and runs this case on Verilator outside ``make test``.

``make test`` with ``-j2`` took 12 minutes 39 seconds of wall time and 18
minutes of processor time on a shared machine under heavy load, with a third
Verilator build for ``top_overrange_stuck``. Most of it is the Verilator
builds of the whole block and the model checks, while no single top-level
run takes more than about 20 seconds. Without that build, which was taken out
of ``make test`` for this reason, the 57 runs took 6 minutes of wall time and
17 minutes of processor time. The Verilator builds and the model checks use
more than two threads, so on a machine with only two cores expect more.

The Icarus runs are left out of ``make test`` because Icarus simulates the
netlist at 50 to 60 clocks a second: a case takes from 2 minutes (the 5,000
clocks of the register case) to about an hour. In the latest runs of
``make test-icarus``, made in three parts on a shared machine, all 23
directed cases passed with the model check.

Checks against the truth
~~~~~~~~~~~~~~~~~~~~~~~~

The design review cases also check their outcome against the stimulus truth
and the specification's rules, not only against the model. The checker runs
these checks (``slk_model.review``) when ``case.json`` names one, and prints
them as lines starting with ``review:``. A failed check counts as a mismatch.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Check
   * - ``top_local_level``
     - every 1,000 LSB pulse on a tail or in an undershoot has a record, and
       its time stamp lies within 0.25 sample (500 ps) of the mean offset of
       the same pulses alone. The ramps give no record, and ``REJECTED`` reads
       exactly two per ramp.
   * - ``top_sync_mid_run``
     - every record's time stamp fits its pulse on a time base with no load at
       the running edge and one load at the stopped edge. ``SYNC_MISSED``,
       ``SYNC_LOADED`` and both ``SNAP_NOW`` reads are exact.
   * - ``top_gate_edges``
     - the onsets of both triggers of each pair are printed with the gate, and
       ``SECOND_TRIGGER`` must follow the gate edge rule. Offsets -1, 0 and +1
       from both edges must all occur.
   * - ``top_pileup_shapes``
     - no lone 8,000 LSB pulse is pile-up flagged, every 8,000 + 800 LSB pair
       is, and every 600 LSB pulse with a 60 LSB pulse 12 or 15 samples ahead
       has ``PILEUP``. At 9 samples the flag depends on the noise and is only
       printed.
   * - ``top_polarity_live``
     - ``LIVE`` + ``DEAD`` equals the enabled clocks of each channel, ``DEAD``
       holds at least the warm-ups, and ``BASELINE_STATUS`` lies within 3 LSB
       of the lane level or its inverse.
   * - ``top_slow_tail_rate``, ``top_dc_step``
     - ``BASELINE_STATUS`` lies within 1.5 LSB of the lane level of the
       generator, and after the step the baseline reaches the new level within
       8,000 clocks.
   * - ``top_apply_busy``
     - the events whose arm started before the ``APPLY`` completed use the
       old ``PRE``, are compared field by field, and the copy of their channel
       comes after the trigger. ``APPLY`` reads are exact around the idle
       channel's copy.

Measurement runs
~~~~~~~~~~~~~~~~

``make measure`` runs these cases once each in the team simulator, checks
them against the model like any other run (``stall`` is the run of
``make test``), and then prints every figure of
merit with its target through ``python -m slk_model.measure``. A figure that
misses its target fails the run.

.. list-table::
   :header-rows: 1

   * - Case
     - Figures
     - Finding
   * - ``rate``
     - sustained rate at 1 Mcps per channel on all 16 channels with 50 %
       ready, loss and dead time
     - R9, S1
   * - ``stall``
     - records kept and dropped around a long output stall
     - R9
   * - ``pileup_pairs``
     - pile-up detection efficiency over amplitude ratio and separation
     - R1, R11
   * - ``pileup_single``
     - false pile-up flags on single pulses
     - R8
   * - ``timing``
     - time resolution with and without the fraction-correction table
     - R7
   * - ``class_agreement``
     - class agreement with the double-precision model
     - R6

Not covered at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The ratio corner of R10 (tail = total - 1 at the top of an interval) is left
  to the event processor's unit test.
* The 64-bit wrap of ``now`` (R3 beyond the 48-bit wrap) and a stall of
  2\ :sup:`47` clocks (S3) cannot be reached in simulation, because a sync
  load clears bits 63:48.

Bound checkers
--------------

Every unit with a handshake, a queue or an invariant has a checker module in
``rtl/checkers/`` that is bound into it, so every test that compiles the
checker list checks its assertions on the team simulator and on Verilator. No
assertion is placed in a generate loop, because a concurrent assertion there
was once seen not to fire in Verilator. A rule that holds for each channel is
evaluated in an ``always_comb`` loop into one bit per channel, and a single
concurrent assertion tests the whole vector. Its message prints the vector, so
that the failing channels can be read from it (for example ``merger: queues
0000000000010000 underflow``).

To show that an assertion can fail at all, ``dv/checkers/firing.tsv`` holds
deliberate test bugs: one-line faults in the RTL of the unit that the checker
watches, one for each assertion that such a fault can break. ``make
checker-firing`` applies every row to its own copy of the tree and runs the
row's test on Verilator and on the team simulator. A run counts as fired only
when it fails and its log holds that assertion's message, and the target fails
unless every row fires on both simulators. The target builds over a hundred
copies of the tree, so it is left out of ``make ci``. With three copies at a
time (``FIRING_JOBS``) the whole table took 97 minutes on the shared machine,
including two runs that were stopped at the 30-minute limit. Some faults make
the team simulator print an error in every clock, and the two merger rows
named below wrote over 10 GB of log each, so check the free space before you
start it.

Note that Verilator stops at the first failed assertion, while the team
simulator reports every failure and runs on. Where a fault also breaks a
stronger assertion in the same clock or an earlier one, only the team
simulator can show the weaker one.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 30

   * - Checker
     - Assertions
     - Fired on Verilator
     - Fired on the team simulator
     - Tests
   * - ``slk_baseline_checker``
     - 6
     - 6
     - 6
     - ``top_basic``
   * - ``slk_conditioner_checker``
     - 10
     - 8
     - 10
     - ``top_basic``, ``top_overrange_stuck``, ``top_registers``
   * - ``slk_counters_checker``
     - 6
     - 6
     - 6
     - ``top_basic``, ``top_registers``, ``top_snapshot_clear``
   * - ``slk_event_processor_checker``
     - 17
     - 16
     - 16
     - ``processor``
   * - ``slk_integrator_checker``
     - 14
     - 13
     - 14
     - ``top_basic``, ``top_loss_burst``, ``top_same_clock``
   * - ``slk_merger_checker``
     - 24
     - 17
     - 18
     - ``merger``
   * - ``slk_pileup_checker``
     - 6
     - 5
     - 6
     - ``top_basic``, ``top_pileup_shapes``, ``top_polarity_live``
   * - ``slk_ram_1r1w_checker``
     - 1
     - 0
     - 1
     - ``merger``
   * - ``slk_registers_checker``
     - 9
     - 8
     - 9
     - ``top_registers``
   * - ``slk_threshold_table_checker``
     - 10
     - 7
     - 7
     - ``processor``
   * - ``slk_timebase_checker``
     - 6
     - 6
     - 6
     - ``processor``
   * - ``slk_trigger_checker``
     - 16
     - 13
     - 15
     - ``trigger``
   * - all
     - 125
     - 105
     - 114
     -

The assertions below were not shown to fire on one simulator or on both.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Assertion
     - Not shown on
     - Reason
   * - ``conditioner: beat tick %0d follows %0d``
     - Verilator
     - The check of the beat tick against the clock count fails a clock
       earlier, on the first beat, and it implies this one.
   * - ``conditioner: activity tick %0d not aligned with beat tick %0d``
     - Verilator
     - The activity beat comes from the trigger, whose checker tests the same
       tick in the same clock and fails first.
   * - ``event processor: record with unknown fields``
     - both
     - Both simulators run the design in two states, so the unknown value
       became a wrong known value, which the ratio check caught.
   * - ``threshold table: unknown request, lookup or swap``
     - both
     - As above, the unknown lookup became a known one, and the testbench's
       class check failed first.
   * - ``threshold table: lookup with unknown address``
     - both
     - As above, the unknown bin became a wrong known bin, which the event
       processor's bin check caught.
   * - ``threshold table: host request with unknown write or address``
     - both, not in the table
     - The write bit and the address come from the host port, which no fault
       of the table can make unknown, and the design runs in two states.
   * - ``merger input: channel %0d out of range``, ``merger input: record age
       %0d not below the release latency``, ``merger input: channel %0d time
       stamps closer than %0d or out of order``
     - both, not in the table
     - These are guarantees of the merger's source, which no fault of the
       merger can break. The channel field cannot exceed 15 at 16 channels,
       and in the whole block the event processor's checker tests the same
       time stamps first.
   * - ``slk_integrator: %0d events held``
     - Verilator
     - More than eight held events need an accept into a full queue, and the
       queue_full check fails a clock earlier.
   * - ``merger: key %0d.%0d ch %0d sent after %0d.%0d ch %0d``
     - Verilator
     - The record sent out of order is also too young, and the age check in
       the same clock fails first.
   * - ``merger: record sent at age %0d``
     - team simulator
     - The message was printed in the first two seeds, but the run reached the
       30-minute limit, which does not count.
   * - ``merger: pick of channel %0d is not the smallest releasable head``
     - Verilator
     - The pick of an empty queue also pops it, and the underflow check in the
       same clock fails first.
   * - ``merger: queues %b pointers disagree with their counts``, ``merger:
       second beat pending with an empty output stage``
     - team simulator
     - The message was printed from the first failing clock on, but the run
       wrote over 10 GB of log in seven minutes and was stopped by hand.
   * - ``merger: queues %b overflow``
     - Verilator
     - A ninth record needs an accept into a full queue, whose check fails a
       clock earlier.
   * - ``merger: output stage overflow``
     - Verilator
     - A third record in the output stage needs a read into a full stage,
       whose check fails a clock earlier.
   * - ``pileup: sample tick %0d follows %0d``
     - Verilator
     - The detector's input comes from the conditioner, so no fault of the
       detector can break it, and the conditioner's own tick check fails
       first.
   * - ``slk_ram_1r1w: read and write of address %0d in the same clock``
     - Verilator
     - The fault sends a wrong record before a read and a write of one address
       meet, and the merger's age check fails first.
   * - ``registers: pready outside an access phase``
     - Verilator
     - The testbench's APB monitor tests the same rule and fails first.
   * - ``trigger: activity valid %0d, beat valid %0d``
     - Verilator
     - The activity tick check fails in the same clock first.
   * - ``trigger: decision at %0d with a trigger still in flight``
     - Verilator
     - Decisions are at least 17 clocks apart and delivery takes at most 16,
       so a trigger still in flight at the next decision has already failed
       the delivery check.
   * - ``trigger: no input beat to time the decision against``
     - both
     - The unit test never pauses the input stream while samples are in the
       trigger's front stages, so no one-line fault of the trigger makes a
       decision without an input beat. The check guards the input side.

Cover points
------------

The monitors carry these cover points as ``cover property`` statements, and
they also count them and print the counts at the end of every team simulator
and Verilator run (lines starting with ``[tb] cover``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``cover_read``, ``cover_write``
     - completed read and write without error
   * - ``cover_read_error``, ``cover_write_error``
     - read and write answered with ``pslverr``
   * - ``cover_partial_strobe``
     - write with ``pstrb`` other than 4'b1111
   * - ``cover_back_to_back``
     - APB setup in the clock after ``pready``
   * - ``cover_access_at_clock_zero``
     - APB setup phase in clock 0
   * - ``cover_record``
     - second beat handshake
   * - ``cover_stalled_beat``, ``cover_stalled_last``
     - first or second beat held by ``tready`` low
   * - ``cover_long_stall``
     - a beat held for 64 clocks
   * - ``cover_back_to_back`` (stream)
     - a record's first beat in the clock after the previous record's last
   * - ``cover_reset_while_valid``
     - ``rst_n`` falls while a beat is offered

Coverage
--------

``make coverage`` runs every unit test that runs on Verilator and every
directed case of ``make test`` with its seeds in Verilator with line and
cover point counting, and fails when a run fails, when line or branch
coverage of the design is below 90 %, or when a cover point above was never
reached. ``dv/coverage/README.rst`` describes what is counted and how
exclusions are written.

.. code-block:: sh

   make -j4 coverage

The run after the back-pressure changes gave these figures over 37 runs, all
of which passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - lines
     - 2,643 of 2,643 (100 %), 23 excluded
   * - branches
     - 1,536 of 1,545 (99.4 %)
   * - cover points
     - all 13 reached, the fewest being ``cover_reset_while_valid`` (2,
       one from each seed of ``reset_mid_traffic``) and
       ``cover_partial_strobe`` (25)

Multiplicity analyzer
---------------------

The analyzer is verified at the ports of ``slk_analyzer_top`` by its own
testbench, ``slk_tb_analyzer_top``, and the transaction-level model in
``slk_model.analyzer``. For each case the model writes the register commands
and the stream beats, each with its clock. The testbench replays them, checks
the bus protocols and the fixed wait states on every clock, and logs every
completed APB access, every beat the analyzer takes and every change of
``irq``. The checker then runs the model on what was logged (the beats that
were transferred and the writes that completed, in their clocks) and compares
every read, every ``pslverr`` and every ``irq`` change. A run passes only when
the simulator, the testbench and the checker all pass. The bound checkers of
``rtl/slk_analyzer_checkers.f`` are compiled into every team simulator and
Verilator run.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make test``
     - the analyzer cases and ``system_correlated`` with the other tests
   * - ``make test-analyzer_<case>``
     - one case on its simulators and seeds, for example
       ``make test-analyzer_gate_edges``
   * - ``make check-analyzer_<case>-<simulator>-<seed>``
     - one run and its check
   * - ``make test-system_correlated``
     - the system test
   * - ``make measure-analyzer``
     - the analyzer's measurement runs and their figures, also part of
       ``make measure``
   * - ``make test-analyzer-icarus``
     - every analyzer case on Icarus through a written-out netlist

The case files are written into ``build/analyzer/cases/<case>/`` by
``python -m slk_model.analyzer.cases``. A run leaves ``run.log``,
``analyzer_apb.txt``, ``beats_log.txt``, ``irq.txt``, the checker's log
``slk_model.analyzer.check.log``, links to the case files and ``result`` in
``build/test/analyzer_<case>/<simulator>/<seed>/``.

Testbench modules
~~~~~~~~~~~~~~~~~

The analyzer's testbench reuses the block's sequencer and APB monitor and
follows the same rules: plain modules, outputs driven from the edge that
starts a clock, and the same files for all three simulators.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``slk_tb_analyzer_top``
     - clock, ``slk_analyzer_top``, cycle limit, progress, end of run and
       verdict
   * - ``slk_tb_sequencer``
     - reads ``cmds.txt`` as for the block, owns ``rst_n`` and the clock
       count *t*, and gives an access to the histogram windows 6 clocks
   * - ``slk_tb_analyzer_apb_master``
     - APB transfers that wait for ``pready``, count the wait states, check
       ``pslverr`` and write ``analyzer_apb.txt``
   * - ``slk_tb_axis_source``
     - replays ``beats.txt`` on the AXI4-Stream input
   * - ``slk_tb_beat_logger``, ``slk_tb_irq_logger``
     - write ``beats_log.txt`` and ``irq.txt``
   * - ``slk_tb_apb_monitor``, ``slk_tb_analyzer_axis_monitor``
     - concurrent assertions and cover points on the ports, bound in by
       ``slk_tb_analyzer_bind.sv``
   * - ``slk_tb_analyzer_netlist``
     - ``slk_analyzer_top`` wrapper around the netlist that Yosys writes for
       Icarus

Files
~~~~~

The clock count *t* restarts at 0 after every ``RESET``, as in the block's
testbench, and every log gets a line ``RESET`` when a commanded reset starts.

.. list-table::
   :header-rows: 1

   * - File
     - Written by
     - Contents
   * - ``cmds.txt``
     - model
     - the block's command language with the analyzer's addresses; ``SYNC``
       and ``READY`` have no effect here
   * - ``beats.txt``
     - model
     - ``<t> <tlast> <tdata>`` per beat, ``tdata`` as 32 hex digits with bit
       127 first, and ``RESET`` where the next reset segment starts
   * - ``case.json``
     - model
     - seed, kind of case, which checks are exact, tolerances
   * - ``analyzer_apb.txt``
     - testbench
     - ``<setup t> <ready t> <W|R> 0x<addr> 0x<data> 0x<strb> <pslverr>`` per
       completed access, with the write data for ``W`` and ``prdata`` for
       ``R``
   * - ``beats_log.txt``
     - testbench
     - ``<t> <tlast> <tdata>`` per transferred beat
   * - ``irq.txt``
     - testbench
     - ``<t> <level>`` whenever ``irq`` in clock *t* differs from the clock
       before

The source raises ``s_axis_tvalid`` with a beat in its clock, or in the clock
after the previous beat was transferred if that is later, and holds it until
it is transferred. When a commanded reset starts, the rest of the segment is
discarded and the source moves to the next one. A register access occupies 4
clocks and a histogram-window access (0x1000 to 0x1FFF) 6, and the sequencer
starts the next command no earlier. The run ends after the clock of ``END``, once the
source is empty and the last access has completed.

Checks on every run
~~~~~~~~~~~~~~~~~~~

These checks do not depend on the model. Each is made procedurally in the
bus-functional models, so Icarus makes them too. The monitors repeat the
protocol checks as concurrent assertions and also hold the master's own
request signals and the source's beats stable until the handshake.

.. list-table::
   :header-rows: 1

   * - Interface
     - Check
   * - input files
     - every line of ``cmds.txt`` and ``beats.txt`` parses, ``END`` is
       present, and no beats are left in a segment the run never reached
   * - APB
     - ``pready`` after exactly 2 wait states for a register and 4 for a
       histogram window, counted over the run with the worst case printed
   * - APB
     - ``pready`` and ``pslverr`` only in an access phase, ``pslverr`` only
       with ``pready``
   * - APB
     - ``pready`` and ``pslverr`` low in every clock with ``rst_n`` low, and no
       transfer abandoned by a reset
   * - APB
     - ``pslverr`` as ``W``, ``WE`` or ``RE`` expects, and known read data
   * - AXI4-Stream
     - ``s_axis_tready`` high in every clock out of reset and low in every
       clock with ``rst_n`` low, and no beat transferred in reset
   * - ``irq``
     - low in every clock with ``rst_n`` low, never unknown
   * - whole run
     - the cycle limit (``+max_clocks``) is not reached, and every write to
       the three logs succeeded
       (the team simulator does not report a failed write)

The specification fixes the wait states of registers and histogram windows
only. An unmapped address outside the windows is held to two wait states, like
a register.

Cases
~~~~~

Every case below runs in ``make test`` on the team simulator and on Verilator
with seeds 1 and 2. The seeds change the random start state of the design and
``pprot``, and the case files are the same for every seed.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Covers
     - Plan or finding
   * - ``analyzer_registers``
     - reset values, clamps, byte strobes, every error response,
       configuration refused while enabled
     - register map
   * - ``analyzer_basic``
     - one preset cycle of 8 Mcps Poisson traffic with short gates, read out
       in full
     - gates, Rossi-alpha
   * - ``analyzer_commands``
     - every command in every state, including ``STOP`` in the last running
       clock of a preset cycle and ``START`` in it
     - commands and control changes
   * - ``analyzer_preset_drain``
     - a preset end while triggers are queued, reads around the end, events
       while draining
     - measurement cycle
   * - ``analyzer_clear_readback``
     - ``CLEAR`` and read-back, with records whose counts reach the counters
       just before, in and after the clock of each ``CLEAR``
     - ``CLEAR`` rule
   * - ``analyzer_config_between_cycles``
     - three cycles with other masks, gates and shifts, on records of every
       class and some rejected flags, histograms adding up across cycles
     - configuration, selection
   * - ``analyzer_sticky_irq``
     - sticky bits, write-one-to-clear by byte, masks and ``irq``
     - status and interrupt
   * - ``analyzer_enable_edges``
     - records and framing errors in the clocks of ``ENABLE`` changes and of
       a mask-only ``CTRL`` write, and the record that sets ``WARM`` in the
       clock of the disabling write
     - commands and control changes
   * - ``analyzer_reset_mid_traffic``
     - a register read and a beat in clock 0, a reset after half a record
     - reset
   * - ``analyzer_framing_order``
     - both framing errors enabled and disabled, order errors, equal times,
       a wrap of the time stamp
     - framing, order
   * - ``analyzer_gate_edges``
     - events placed exactly on and beside every gate edge and Rossi bin
       edge, for four settings up to the largest P, G and D
     - gates, Rossi-alpha
   * - ``analyzer_multiplicity_255``
     - R+A and A multiplicities of 255 and more, sums beyond bin 255
     - top multiplicity bin
   * - ``analyzer_rossi_truncation``
     - more than 32 events in a Rossi window, the oldest just outside and on
       the last bin
     - truncation
   * - ``analyzer_m1_time_range``
     - traffic across 2\ :sup:`37` units, a 5 s gap, gaps just below and at
       the break
     - M1
   * - ``analyzer_m2_equal_times``
     - runs of equal-time events and pairs half a sample apart
     - M2
   * - ``analyzer_m4_histogram_reads``
     - every bin of every histogram read while counted triggers arrive at
       16 Mcps
     - M4
   * - ``analyzer_m5_after_loss``
     - after-loss on selected, unselected and masked-out records
     - M5
   * - ``analyzer_history_full``
     - a stream that outruns the engines until the history fills
     - history and loss
   * - ``analyzer_long_stretch``
     - 2,348 events with no break and no drop, so the gate engine forgets
       the last break, and ``ENABLE`` written with the low byte strobe alone
     - history, byte strobes
   * - ``analyzer_release_after_loss``
     - 1,300 events, an upstream loss, an idle stretch and 900 more events,
       all within the long delay of every later trigger, with no drop
     - history and loss
   * - ``system_correlated``
     - the system test below
     - M3

Each case has its own Verilator build of about half a minute, which is most
of the time the analyzer adds to ``make test``. With ``-j3`` on a shared,
heavily loaded machine the 74 runs of the 18 cases and the system test all
passed and took 13 minutes of wall time and 10 minutes of processor time.
The system test's runs on Verilator, added after that run, need a build of
both blocks of about two and a half minutes.

Exact and bounded checks
~~~~~~~~~~~~~~~~~~~~~~~~

Every register read, every final histogram bin and counter, every ``pslverr``
and every ``irq`` change is compared exactly with the model, except where the
specification fixes a value only within bounds:

* A histogram bin or engine counter read during a cycle must lie between the
  value that is surely final and the value with every counted trigger that has
  arrived.
* The end of draining may lie anywhere between the engines' least time and
  the first read or ``irq`` change that shows ``DONE``.
* ``RUN_CLOCKS`` and ``LOST`` may follow their events by up to 24 clocks, with
  one latency for a whole reset segment.
* Bins read before the first ``CLEAR`` after a reset are not compared.
* In ``analyzer_history_full``, whether an event is dropped is left open, so
  the counters and bins that hang on drops are not compared. The checker
  requires the conservation rules, at least as many drops as the events that
  surely did not fit, and ``DONE``.

The checker prints how many reads it judged within bounds. It also checks the
conservation rules of the plan on the last values read of every segment.

System test
~~~~~~~~~~~

``slk_tb_system`` joins ``slk_top`` and ``slk_analyzer_top`` by the broadcast
connection of the interface specification: the analyzer's ``s_axis_tvalid``
is the discriminator's ``m_axis_tvalid`` AND the readout's ``tready``. The
discriminator side is the block's testbench (ADC lanes, sequencer, APB master,
``slk_tb_axis_sink`` with random back-pressure and long stalls). The analyzer
has its own sequencer reading ``analyzer_cmds.txt``, its own reset and its own
APB master and loggers. The case drives correlated pulses on all 16 lanes, and the test runs on
both simulators with seeds 1 and 2. The
run folder gets both sets of logs, and the run passes only when the block's
model check (``python -m slk_model.check``) and the analyzer check, on the
beats the analyzer actually took, both pass.

Measurement runs
~~~~~~~~~~~~~~~~

``make measure-analyzer`` runs these cases once each on the team simulator,
checks them against the model like any other run, and prints each figure of
the analyzer's plan through ``python -m slk_model.analyzer.measure``. A figure
that misses its target fails the run.

.. list-table::
   :header-rows: 1

   * - Case
     - Figures
   * - ``rate``
     - history drops at 16 Mcps with P + G = 8190, D = 32767 and
       ``ROSSI_SHIFT`` 6 over at least 100,000 events, then behind a burst of
       512 records at one record per two clocks; conservation
   * - ``physics_uncorrelated``
     - R+A minus A doubles of a Poisson source; conservation
   * - ``physics_correlated``
     - doubles against the generator's count of correlated pairs, die-away
       from a fit to the Rossi histogram; conservation
   * - ``m4_histogram_reads``
     - wait states of the histogram reads under full traffic; conservation
   * - ``history_full``
     - conservation with drops

The latest ``make measure-analyzer`` gave these figures, all within their
targets.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - history drops at 16 Mcps (``rate``)
     - none over at least 100,000 events
     - none over 101,711 events at 16.06 Mcps
   * - history drops behind the 512-record burst (``rate``)
     - none
     - none
   * - conservation (every case)
     - selected = stored + dropped + order errors, R+A and A sums =
       ``TRIGGERS``, Rossi sum = ``ROSSI_PAIRS``
     - holds in all five, including 953 drops of 4,100 events in
       ``history_full``
   * - R+A minus A doubles, uncorrelated source
     - zero within 3 standard deviations
     - 153, standard deviation 239 (+0.64)
   * - doubles, correlated source
     - within 3 standard deviations of the generator's 32,746 pairs
     - 32,836, standard deviation 1,373 (+0.07)
   * - Rossi die-away, correlated source
     - within 5 % of the generator's 20.00 ns
     - 19.62 ns (-1.9 %)
   * - histogram read wait states under traffic
     - exactly 4
     - 4 on all 1,024 reads

Proofs
~~~~~~

``make formal`` also proves the analyzer's history, gate engine, Rossi engine
and histogram at a reduced size (a history of 4 entries, and 8 bins of 4 bits
in 4 words). The proofs are unbounded, by k-induction of depth 4, and show
that no reader passes the write position or its trigger, that no entry is
overwritten while a reader needs it, that each reader takes every stored
event once and in order, and that each counted trigger reaches its histograms
exactly once while the histogram loses no increment. Two cover tasks show
that a full history, a release, forwarding and saturation are reached within
24 clocks. The shapes, assumptions and deliberate test bugs are listed in
``dv/formal/analyzer/README.rst``. The same properties run at the
delivered size as assertions in the bound checkers.

Icarus
~~~~~~

``make test-analyzer-icarus`` runs every case of the two lists above once on
Icarus, through a flat netlist of ``slk_analyzer_top`` that Yosys writes with
the slang front end, with the RAM macros as black boxes and their Icarus
models read as usual. Icarus has no concurrent assertions, so these runs have
neither the monitors nor the bound checkers. The target is not part of
``make ci``, because the measurement cases are long on Icarus (about 25
minutes for ``rate``). In the latest run all 23 cases passed with the model
check.

Cover points
~~~~~~~~~~~~

``dv/analyzer/slk_tb_analyzer_cover.sv`` is bound into ``slk_analyzer_top``
in every team simulator and Verilator run of the analyzer's cases. It carries
these cover points as ``cover property`` statements and prints their counts at
the end of the run (lines starting with ``[tb] cover analyzer``). The APB and
stream cover points of the block that the analyzer's monitors share
(``cover_read``, ``cover_write``, ``cover_read_error``, ``cover_write_error``,
``cover_partial_strobe``, ``cover_back_to_back``,
``cover_access_at_clock_zero``, ``cover_reset_while_valid``) must be reached
in the analyzer's runs as well.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``cover_frame_early_last``
     - framing error by ``tlast`` on a first beat, while enabled
   * - ``cover_frame_missing_last``
     - framing error by a second beat without ``tlast``, while enabled
   * - ``cover_refused_start``, ``cover_refused_stop``,
       ``cover_refused_clear``
     - a single ``START``, ``STOP`` or ``CLEAR`` answered with ``pslverr``
   * - ``cover_refused_enable``
     - a ``CTRL`` write that would change ``ENABLE`` while running or
       draining, answered with ``pslverr``
   * - ``cover_break``
     - an event stored with its break bit after an earlier stored event
   * - ``cover_anchor_move``
     - the anchor moved to a stored event after an earlier stored event
       (after a drop or an upstream loss)
   * - ``cover_ra_bin_255``, ``cover_a_bin_255``
     - an increment of bin 255 of the R+A or A histogram taken
   * - ``cover_rossi_truncated``
     - a trigger counted in ``ROSSI_TRUNCATED``
   * - ``cover_history_full``
     - the history reports full to the input
   * - ``cover_ra_read_stalled``, ``cover_a_read_stalled``,
       ``cover_rossi_read_stalled``
     - a host read of that histogram in a clock with an increment offered

Coverage
~~~~~~~~

``make coverage`` builds the analyzer's testbench once more with line and
user coverage and runs every case of the list above with its seeds, beside
the unit tests ``analyzer_history`` and ``analyzer_histogram`` (4 seeds each)
and ``analyzer_counters`` (2 seeds). The report gives the analyzer's files
(``rtl/slk_analyzer_*``) on their own and fails when their line or branch
coverage is below 90 %, as for the total. ``slk_analyzer_top`` has only
continuous assignments, so it has no points.

To check the analyzer alone, select its tests:

.. code-block:: sh

   make -j3 coverage T='analyzer_%'

This run checks only the analyzer's files, their exclusions and the cover
points of this chapter, as ``dv/coverage/README.rst`` describes. The full
``make coverage`` checks them as well.

The analyzer's run (``make -j3 coverage T='analyzer_%'``) of its 20 cases
and three unit tests, 50 runs in all, passed and gave these figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - analyzer lines
     - 791 of 793 (99.7 %), none excluded
   * - analyzer branches
     - 281 of 282 (99.6 %), one arm excluded
   * - cover points
     - all 23 reached (24 counts, because both monitors have
       ``cover_back_to_back``), the fewest being ``cover_frame_missing_last``
       and ``cover_reset_while_valid`` (2 each)

With the case files already written by ``make test``, the run took 1 minute
8 seconds of wall time and 2 minutes 31 seconds of processor time with
``-j3`` on the shared machine, its four Verilator builds included.

One branch and its two lines are not reached. They are the clamp of
``ROSSI_SHIFT`` in the Rossi engine (``rtl/slk_analyzer_rossi.sv``, the arm
for shifts above 6). The register block already clamps the value on every
write and resets it to 6, so only a random start state in a clock of reset
could take this arm. It is left uncovered rather than excluded, because an
exclusion that is executed fails the run.

The one exclusion in the analyzer's files is the ``else`` arm of the access
phase counter in ``rtl/slk_analyzer_registers.sv``, with its reason in
``dv/coverage/exclusions.txt``.

Mutants
~~~~~~~

Rows m035 to m064 of ``dv/mutants/mutants.tsv`` are deliberate test bugs in
the analyzer's units, drawn by ``python3 scripts/mutants.py draw 30 --only``
with the analyzer's unit files, 15 on control lines and 15 on data lines.
Each row names one test on Verilator. The history and the histogram run their
unit tests, and the other units were drawn with one directed case each:
``analyzer_framing_order`` for the input, ``analyzer_gate_edges`` for the
gate engine, ``analyzer_rossi_truncation`` for the Rossi engine,
``analyzer_clear_readback`` for the counters and ``analyzer_commands`` for
the registers. A row counts as killed only when its test fails, by the
testbench, an assertion, the cycle limit or the model check. You can run
some rows alone:

.. code-block:: sh

   python3 scripts/mutants.py run m035 m036 --jobs 3

Each copy is deleted as soon as its row is judged, and only the last 64 kB of
its log is kept in ``build/mutants/<row>.log``.

In the first run, 21 rows were killed by the tests they were drawn with. The
rows below survived it and now name the test that kills them. The new case
``analyzer_release_after_loss`` and the direct read of a counter bank past
its last counter in ``analyzer_counters`` were written for them.

.. list-table::
   :header-rows: 1
   :widths: 10 28 32 30

   * - Row
     - Fault
     - Survived
     - Result
   * - m035
     - the release of the events stored before a loss is cancelled without a
       loaded trigger
     - ``analyzer_gate_edges``
     - killed by ``analyzer_release_after_loss``
   * - m039
     - an index past the last counter reads all ones, which the register block
       never selects
     - ``analyzer_clear_readback``
     - killed by ``analyzer_counters``
   * - m048
     - a ``GATE`` of 0 is kept and all ones is taken as 1
     - ``analyzer_commands``
     - killed by ``analyzer_registers``
   * - m050
     - the held high word of a counter is 0
     - ``analyzer_commands``
     - killed by ``analyzer_counters``
   * - m051
     - the carry into the high half of a counter is lost
     - ``analyzer_clear_readback``
     - killed by ``analyzer_counters``
   * - m061
     - the high word is held on every read but a counter's low word
     - ``analyzer_commands``
     - killed by ``analyzer_counters``
   * - m062
     - the count of stored events sticks at all ones
     - ``analyzer_gate_edges``
     - killed by ``analyzer_release_after_loss``
   * - m063
     - no anchor is pending after reset or an enable
     - ``analyzer_framing_order``
     - killed by ``analyzer_config_between_cycles``

Row m060 (``grant_index = '1`` in the history's arbiter) survived
``analyzer_history`` and is waived as equivalent in
``dv/mutants/waivers.tsv``. The default of ``grant_index`` is used only
while ``grant`` is 0, and then ``last_grant_q`` is not loaded. The block and
the analyzer each allow two waivers, and m060 is the analyzer's only one.

With ``--jobs 3`` on the shared machine under heavy load, the run of the 30
rows took 14 minutes of wall time and 25 minutes of processor time, and the
run of the eight rows with their new tests took 4 minutes of wall time and
7 minutes of processor time. Every row ran on Verilator, with the baseline
of each test run first. Of the 30 rows, 29 are killed and m060 is waived.
