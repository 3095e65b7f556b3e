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

A failing run ends by itself after 100 errors. The testbench stops with
``FAIL slk_tb_top: 100 errors, error limit reached`` once its own checks
have counted 100, as the analyzer's, the gain engine's and both system
testbenches do under their own names, and both simulators end a run at their 100th error, failed
assertions included (``ERROR_LIMIT`` in the ``Makefile``, passed to the team
simulator in ``tools/tools.mk`` and to Verilator as
``+verilator+error+limit+100``). When the team simulator ends a run at its
limit, the testbench still prints ``FAIL slk_tb_top: ended by the simulator
before the verdict``. Verilator aborts at its limit without that line, and
the ``FAIL`` line of the make target gives the verdict. Below its limit
Verilator runs on past a failed assertion and exits with 0, so a run also
fails when its log holds an error line of either simulator. The analyzer's
testbench and the merger's unit testbench stop the same way.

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
clock 0. ``ABORT`` is the exception. It starts in its own clock whatever is
under way, so a case can reset the block in a chosen phase of an APB access.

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
   * - ``ABORT <n>``
     - ``rst_n`` low in *c* to *c* + *n* - 1, where *c* is the command's own
       clock even while an APB access is under way. It may share its clock
       with the access before it, which puts the reset in that access's setup
       clock. An earlier command that is still running in clock *c* is an
       error.
     - last low clock
   * - ``END``
     - stop issuing, then run until the output has been idle for 2,000
       clocks
     -
   * - ``POWERUP <low> [<high>]``
     - sets the length of the power-up reset to *low* clocks, or to *low* +
       (seed - 1) mod (*high* - *low* + 1) clocks, so that seeds 1, 2 and on
       give *low*, *low* + 1 and on. It must be the first command, in clock
       0, and it overrides ``+reset_clocks``.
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
     - length of the reset before clock 0, unless ``cmds.txt`` begins with
       ``POWERUP``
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
       decreases from one record to the next, except across a ``RESET`` or
       a ``sync_in`` edge, which may load a lower ``now``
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
   * - ``top_switch_off_sweep``
     - team 1, 2; Verilator 1, 2
     - each of the 16 channels switched off alone for 4 clocks, from 3
       samples before its pulse to 12 samples after, one sample later on each
       channel, so that one switch-off falls between a trigger decision's
       sample and the decision
     - channel enable, quiet state of an off channel
   * - ``top_sync_run_fall``
     - team 1, 2; Verilator 1, 2
     - ten rounds that arm the sync input and stop a run, each with a
       ``SYNC n`` placed so the decision falls in a chosen clock around the
       fall of ``RUN``: with quiet samples in the last clock with ``RUN`` at 1
       and the first, second, fifth and sixth clocks with ``RUN`` at 0 (only
       the sixth loads); with an arm started on the last sample with ``RUN``
       at 1 in the last, first, second and sixth (all missed); and with a
       channel's ``ENABLE`` cleared 4 clocks before ``RUN``, in the sixth
       (loads). Every record's time stamp is compared across the ten
       decisions, and the builder checks on the lanes that only the pulse
       rounds arm, exactly on the last sample with ``RUN`` at 1
     - time base and sync, the five clocks in flight after ``RUN`` falls
   * - ``top_short_reset``
     - team 1 to 6; Verilator 1 to 6
     - a power-up reset of 1 to 6 clocks from the random start (``POWERUP
       1 6``, one length per seed), reads of the reset values from clock 0
       on, then isolated pulses on four channels. Every bound checker must
       stay silent from clock 0 on.
     - reset with no minimum length, clock 0
   * - ``top_sync_back``
     - team 1, 2; Verilator 1, 2
     - two sync loads that set ``now`` back, each made with ``RUN`` at 0 and
       the block drained. A pulse on channel 0, a load of 100 and a second
       pulse on channel 0 50 clocks after ``RUN`` is set again. Then pulses
       on channels 0 to 7, a load of 0 and pulses on channels 8 to 15 only.
       The records after each load must follow the new time base and leave
       in its order, with the merger's checker silent.
     - time base and sync, time order within a run
   * - ``top_sync_status``
     - team 1, 2; Verilator 1, 2
     - ``STATUS`` read as it stood in clock *t*\ :sub:`0` + 2, + 3 and + 4
       of a sync edge, for a load with ``RUN`` at 0 and for a miss with
       ``RUN`` at 1. The arm must show in + 2 with no outcome, and from + 3 on
       the arm must be used up and ``SYNC_LOADED`` or ``SYNC_MISSED`` set. A
       snapshot of ``now`` after each edge shows whether it loaded.
     - time base and sync, ``STATUS``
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
``make test-icarus``, made in three parts on a shared machine, the 23
directed cases of that time passed with the model check. The two added
since, ``sync_run_fall`` and ``switch_off_sweep``, passed when run alone.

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
assertion of the discriminator's or the analyzer's checkers is placed in a
generate loop, because a concurrent assertion there was once seen not to fire
in Verilator. The gain engine's tracker and engine-wide checkers do place
some there, and those were shown to fire on Verilator as well. A rule that holds for each channel is
evaluated in an ``always_comb`` loop into one bit per channel, and a single
concurrent assertion tests the whole vector. Its message prints the vector, so
that the failing channels can be read from it (for example ``merger: queues
0000000000010000 underflow``).

Reset is synchronous, and a reset of one clock is legal. The simulators do not
agree on when ``disable iff (!rst_n)`` looks at ``rst_n``. Verilator uses the
value sampled at the clock edge. The team simulator uses the value after the
edge, so an attempt that starts in the last clock of a reset is not disabled,
because the testbench has already raised ``rst_n`` at that edge. With a reset
of one clock, that attempt compares the state from before the reset with the
outputs that ``rst_n`` forces, and a ``|=>`` or ``##N`` that it starts reads
the state after the reset. Every assertion and cover point with a reset disable
therefore also takes ``rst_n`` in its antecedent, where the sampled value is
used, so no attempt starts in a reset clock on either simulator. The disable
condition stays in place, and ends an attempt that a reset interrupts. An
attempt that looks back with ``$past``, ``$stable``, ``$changed``, ``$rose`` or
``$fell``, or through a delay register of the checker, also needs the clocks
that it reads to be out of reset, by ``$past(rst_n)``, a register that is
cleared in reset (such as ``past_valid_q``) or a count of the clocks since
reset. Where the look back is in the consequent and the event that it looks for
is cleared in reset, the condition is placed in the consequent instead, so an
output that appears too soon after a reset still fails. Two assertions compare
clock 0 with its reset value rather than with the clock before it: the
tracker's count of batches starts from 0, and the analyzer's Rossi pair strobe
is low in clock 0. Assertions without a reset disable, such as those on the
outputs in reset and in clock 0, are unchanged. The gain case
``reset_mid_access`` resets for one clock in the setup and access clocks of APB
transfers and runs on both simulators.

To show that an assertion can fail at all, ``dv/checkers/firing.tsv`` holds
deliberate test bugs: one-line faults, in the RTL of the unit that the
checker watches or, where no design fault can break an assertion, in the
testbench. Rows f001 to f121 are for the discriminator's checkers, f122 to
f239 for the analyzer's checkers and the monitors of its testbench, f240 to
f357 for the gain engine's, f358 to f362 are second rows for assertions of
the discriminator and the analyzer whose first row cannot break them, and
f363 to f369 are for unknown-value assertions of the analyzer, its monitors
and the threshold table's host port that had no row before. Row f532 is a
later row for the discriminator's integrator checker, and rows f535 to f541
are for the baseline checker's noise clear and the sync outcome assertions of
the register and time base checkers. ``make
checker-firing`` applies every row to its own copy of the tree and runs the
row's test on Verilator and on the team simulator. A run counts as fired only
when it fails and its log holds that assertion's message, and the target fails
unless every row fires on both simulators. Each copy is deleted as soon as its
row is judged, only the last 64 kB of each log is kept in ``build/firing/``,
and the table is written after every row, so a run that is stopped keeps the
results it has. The target builds over two hundred copies, so it is left out
of ``make ci``. You can run some rows alone:

.. code-block:: sh

   python3 scripts/mutants.py --table dv/checkers/firing.tsv run --message --jobs 2 f122 f123

The runs have the error limit of every test, so each simulator ends a run at
its 100th error. Verilator therefore runs on past the first failed assertion,
and each row is judged by whether its own message appears, also where a
stronger check fails in the same clock or a clock earlier. A fault that fails
a check in every clock now ends at the limit within seconds. Before the limit
was set, the full run of the discriminator's rows took 97 minutes with three
copies at a time, two merger runs on the team simulator wrote over 10 GB of
log each and one reached the 30-minute limit of a run. Those three runs now
end at the error limit of 100.

The latest run took the 19 rows of the discriminator that had not fired on
both simulators before the limit, then the analyzer's rows, with two copies at
a time (``--jobs 2``) on the shared machine under a load average of 20 to 25
on 8 cores. The unmutated runs of its 21 tests on both simulators took 33
minutes, and the run was stopped after 90 minutes of wall time (144 minutes of
processor time), when 62 rows had been judged. The 75 rows from f165 on were
then run on their own with five copies at a time under a load average of 15
to 27, which took 23 minutes for their 20 baselines and 27 minutes for the
rows. A full run of the table in one call has not been timed. The 102 rows of the discriminator that had fired on both
simulators were not run again. On Verilator a higher limit only lets such a
run go on past the message that ended it, so they fire there still. On the
team simulator a run that now ends at its 100th error could end before a
message that it used to print later, as the old fault of the trigger's
in-flight row did, so their team results are those of the run before the
limit. Of the 16 rows that had
not fired on Verilator, 11 fire now, and the two merger rows that wrote over
10 GB and the one that reached the time limit now end at the error limit, in
about two minutes for both simulators, and fire.

Every checker took the sampled ``rst_n`` into its antecedents after most rows
had been run. The rows run since then have the same results as before: all
118 rows of the gain engine (f240 to f357, in one call with four copies at a
time, 33 minutes), the ten four-state rows below, and the discriminator's and
the analyzer's rows f010, f076, f077 and f216. The other rows of the
discriminator and the analyzer, including f358 to f362, were not run again
with the changed checkers, so their results are those of the checkers before
the change. The change leaves every assertion's check
of a clock that follows a clock out of reset as it was.

The unknown-value checks of the discriminator and the analyzer need a run in
four states, because every test otherwise starts its design from random
two-state values. Their rows run a unit test or the ``registers`` case with
``<test>_DUT=`` after the test's name in the table, which runs it on the team
simulator without the two-state start. Each fault lets the unknown start value
of a register reach the check: a flop left without its reset (the event
processor's valid pipeline, the history's buffer counts, the histogram's
``saturated``, the analyzer's interrupt mask), a register without reset that
is never loaded or loaded a clock late (the record register, the ratio's bin,
the histogram's read data), or an output that takes a term from such a
register (``s_axis_tready`` gated by a record field, ``pslverr`` without
``pready``). Verilator runs in two states, so these ten rows cannot fire
there, and a different check fails or the test passes instead.

No single fault of the register block can make the threshold table's host
write bit or address unknown while its request is known. A read request is
decoded from the bus address in the first access clock and then carries that
address, and a write request comes only after the access has loaded the
address register. The row of that check (f369) therefore puts the fault into
the processor's testbench, which drives the host port in the unit test, and
sends an unknown address with each host access.

The discriminator's checkers have 136 assertions. 126 were shown to fire on
Verilator and 130 on the team simulator.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 30

   * - Checker
     - Assertions
     - Fired on Verilator
     - Fired on the team simulator
     - Tests
   * - ``slk_baseline_checker``
     - 7
     - 7
     - 7
     - ``top_basic``, ``top_sync_status``
   * - ``slk_channel_checker``
     - 2
     - 0
     - 0
     -
   * - ``slk_conditioner_checker``
     - 11
     - 10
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
     - 17
     - ``processor``
   * - ``slk_integrator_checker``
     - 15
     - 15
     - 15
     - ``top_basic``, ``top_loss_burst``, ``top_same_clock``
   * - ``slk_merger_checker``
     - 24
     - 21
     - 21
     - ``merger``
   * - ``slk_pileup_checker``
     - 6
     - 6
     - 6
     - ``top_basic``, ``top_pileup_shapes``, ``top_polarity_live``
   * - ``slk_ram_1r1w_checker``
     - 1
     - 1
     - 1
     - ``merger``
   * - ``slk_registers_checker``
     - 14
     - 14
     - 14
     - ``top_registers``, ``top_sync_status``
   * - ``slk_threshold_table_checker``
     - 10
     - 7
     - 10
     - ``processor``
   * - ``slk_timebase_checker``
     - 7
     - 7
     - 7
     - ``processor``, ``top_sync_status``
   * - ``slk_trigger_checker``
     - 16
     - 16
     - 16
     - ``trigger``, ``top_switch_off_sweep``
   * - all
     - 136
     - 126
     - 130
     -

The assertions below of the discriminator were not shown to fire on one
simulator or on both.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Assertion
     - Not shown on
     - Reason
   * - ``event processor: record with unknown fields``, ``threshold table:
       unknown request, lookup or swap``, ``threshold table: lookup with
       unknown address``, ``threshold table: host request with unknown write
       or address``
     - Verilator
     - Verilator runs in two states, so the register or port that the fault
       leaves unset starts at a random known value, and the testbench's own
       checks fail instead (f030, f091, f092, f369).
   * - ``merger input: channel %0d out of range``, ``merger input: record age
       %0d not below the release latency``, ``merger input: channel %0d time
       stamps closer than %0d or out of order``
     - both, not in the table
     - These are guarantees of the merger's source, which no fault of the
       merger can break. The channel field cannot exceed 15 at 16 channels, and
       in the whole block the event processor's checker tests the same time
       stamps first.
   * - ``channel: off and idle for %0d clocks, yet mark %0d, trigger %0d, RAM
       enables %b, strobes %b``, ``channel: still busy %0d clocks after it was
       switched off``, ``conditioner: beat without an input sample``
     - both, not in the table
     - These assertions have no row yet.

The analyzer's checkers have 117 assertions, and the monitors of its testbench
have 15 (6 in ``slk_tb_analyzer_axis_monitor`` and 9 in
``slk_tb_apb_monitor``, which the block's testbench shares). 126 of these 132
assertions have a row, and every row was run. All 126 were shown to fire on
the team simulator and 120 on Verilator. Rows f533 and f534 are for the
history checker's slot and idle-RAM assertions.

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 12 12 8 24

   * - Checker
     - Assertions
     - Rows
     - Fired on Verilator
     - Fired on the team simulator
     - Not run
     - Tests
   * - ``slk_analyzer_top_checker``
     - 9
     - 9
     - 9
     - 9
     - 0
     - ``analyzer_basic``, ``analyzer_drain_long_walk``,
       ``analyzer_preset_drain``, ``analyzer_registers``
   * - ``slk_analyzer_input_checker``
     - 20
     - 20
     - 20
     - 20
     - 0
     - ``analyzer_basic``, ``analyzer_framing_order``,
       ``analyzer_history_full``, ``analyzer_m2_equal_times``,
       ``analyzer_m5_after_loss``, ``analyzer_registers``
   * - ``slk_analyzer_registers_checker``
     - 20
     - 20
     - 20
     - 20
     - 0
     - ``analyzer_basic``, ``analyzer_clear_readback``, ``analyzer_commands``,
       ``analyzer_registers``
   * - ``slk_analyzer_history_checker``
     - 19
     - 19
     - 18
     - 19
     - 0
     - ``analyzer_history``, ``analyzer_history_full``
   * - ``slk_analyzer_gates_checker``
     - 19
     - 19
     - 19
     - 19
     - 0
     - ``analyzer_basic``, ``analyzer_gate_reads_backlog``,
       ``analyzer_m4_histogram_reads``, ``analyzer_m5_after_loss``,
       ``analyzer_multiplicity_255``
   * - ``slk_analyzer_rossi_checker``
     - 15
     - 14
     - 14
     - 14
     - 0
     - ``analyzer_basic``, ``analyzer_m1_time_range``,
       ``analyzer_m4_histogram_reads``, ``analyzer_rossi_truncation``
   * - ``slk_analyzer_histogram_checker``
     - 15
     - 15
     - 13
     - 15
     - 0
     - ``analyzer_basic``, ``analyzer_commands``, ``analyzer_histogram``,
       ``analyzer_m4_histogram_reads``, ``analyzer_multiplicity_255``
   * - ``slk_tb_analyzer_axis_monitor``
     - 6
     - 3
     - 2
     - 3
     - 0
     - ``analyzer_basic``, ``analyzer_registers``
   * - ``slk_tb_apb_monitor``
     - 9
     - 7
     - 5
     - 7
     - 0
     - ``analyzer_basic``, ``analyzer_registers``
   * - all
     - 130
     - 124
     - 118
     - 124
     - 0
     -

The assertions below of the analyzer were not shown to fire on one simulator
or on both.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Assertion
     - Not shown on
     - Reason
   * - ``history: unknown full, valid, grant or write``, ``histogram: unknown
       read data``, ``histogram: unknown control output``, ``axis: tready
       unknown``, ``apb: pready or pslverr unknown``, ``apb: read data
       unknown``
     - Verilator
     - Verilator runs in two states, so the register that the fault leaves
       unset starts at a random known value. Five rows fail other checks
       there (f363 to f365, f367, f368). The tready row (f366) passes,
       because the record field started at a value other than all ones in
       both seeds, so ``s_axis_tready`` stayed high.
   * - ``rossi: bin %0d out of range``
     - both, not in the table
     - The bin has 9 bits and the Rossi histogram 512 bins, so no value is out
       of range. The check guards a change of either width.
   * - ``axis: beat transferred while rst_n is low``, ``axis: beat changed or
       withdrawn before the handshake``, ``axis: beat unknown``, ``apb: request
       changed before pready``, ``apb: setup phase not followed by the access
       phase``
     - both, not in the table
     - These check the testbench's own stream source and APB master, which no
       fault of the design can break.

Thirty-two assertions of the analyzer's gate, Rossi and input checkers are
also disabled while the engine is off, by ``disable iff (!rst_n ||
!enable)``. ``enable`` is the ``CTRL`` register's output and changes at a
clock edge like ``rst_n``, so the team simulator, which reads the disable
condition after the edge, would start an attempt in the last clock before
``ENABLE`` is set, on state that the engines clear while they are off. Each
of these assertions therefore takes the sampled ``enable`` into its
antecedent beside ``rst_n`` (``rst_n && enable && ... |-> ...``), so no
attempt starts in a disabled clock on either simulator, and the disable
condition still ends an attempt that a cleared ``ENABLE`` interrupts. The
Rossi pair check reads the clock before, where the engine forces the strobe
low while it is off, so its consequent takes ``$past(enable)`` beside
``$past(rst_n)``. The other look-backs (``$stable`` after a ``|=>``, and the
gate result against ``$past`` of the result registers) read a clock in which
the engine was off only when the engine produces output in its first enabled
clock, which is a fault, so they are left to fail then. Note that the last
clock before ``ENABLE`` is cleared is still checked on Verilator, which
samples the disable condition, and not on the team simulator.

All 23 directed cases of the analyzer in ``make test`` (the 22 of the
32-bit build and ``saturation`` on the narrow build) passed with the changed
checkers on both simulators with seeds 1 and 2, 92 runs with the model check,
and none of the analyzer's checkers or monitors reported a failure. Of
these, ``registers``, ``commands``, ``config_between_cycles``,
``enable_edges`` and ``gate_edges`` set and clear ``ENABLE`` by writes, and
``reset_mid_traffic`` clears it by a reset. No case was added that clears
``ENABLE`` at every clock offset against traffic.

Every row of the discriminator (f001 to f121, f358 and f369) was run again
on the current checkers, which take the sampled ``rst_n`` into their
antecedents and end each run at the error limit. The rows ran in three calls
of ``scripts/mutants.py run --message`` with two and then three copies at a
time on the shared machine, under a load average of 2 to 51 on 8 cores. The
unmutated runs of the 13 tests took 22 to 340 seconds on each simulator, and a row took
36 to 439 seconds for both simulators. The 123 rows took 141 minutes of wall
time in all. The analyzer's rows (f122 to f239 and f359 to f368) and the gain
engine's rows (f240 to f357) were not run in this pass. The gain engine's
rows were last run after the reset gating and the error limit. The
analyzer's rows were last run before the ``ENABLE`` gating above, and all
but f216 and the four-state rows f363 to f368 also before the reset gating,
so their results are those of the older checkers. Row f532 was run later
on its own and fires on both simulators in ``top_basic``, which took 7
minutes with the two unmutated runs.

Rows f535 to f541 were run later in one call with two copies at a time, and
every one fires on both simulators in ``top_sync_status``. The call took
under three minutes with the two unmutated runs. The other rows of the discriminator
were not run again after the merger checker began to forget its order history
at a sync load.

.. list-table::
   :header-rows: 1
   :widths: 8 36 56

   * - Row
     - Assertion
     - Fault
   * - f535
     - ``baseline: noise clear outside a seed``
     - The warm-up seed is dropped from ``two_seed_q``, so the noise clear of
       an enable reaches an evaluated sample that is not a seed.
   * - f536
     - ``registers: SYNC_ARMED cleared without a sync result``
     - The time base holds the arm for a single clock.
   * - f537
     - ``registers: sync result while the used arm still shows``
     - The time base never uses the arm up.
   * - f538
     - ``registers: sync result not in STATUS in its strobe clock``
     - STATUS shows ``SYNC_LOADED`` from the sticky bit alone.
   * - f539
     - ``registers: sync result not held after its strobe clock``
     - The miss strobe sets the sticky ``SYNC_LOADED`` bit.
   * - f540
     - ``registers: sync result in STATUS without a strobe``
     - STATUS takes the load strobe into ``SYNC_MISSED``.
   * - f541
     - ``time base: arm used up without a sync result``
     - The miss strobe is also gated by ``idle``, which is low while RUN is 1.

The register checker's first two sync rules watch the same nets as the time
base checker's two arm rules, so a fault that fails one of them also fails
the matching time base rule in the same clock. A fault of the register file
cannot fail them, because the time base follows the arm strobe correctly.
f536, f537 and f541 therefore fault the time base, and each fires both
checkers. A fault that keeps a result out of STATUS in its strobe clock also
fails the hold rule or the no-strobe rule a clock later. f538, f539 and f540
each fire their own assertion first, and another rule of the group at a later
clock or strobe.

The committed RTL has changed under eight rows of the discriminator since
they were written, and the table records ``line gone`` for them on both
simulators. Followed through the history, the lines of f011, f012 and f108
are changed, and the lines of f002, f003, f004, f006 and f044 have moved to
lines that hold the same text as other lines of their file. These five have
not been run on their moved lines. Twenty-nine other rows were run on moved
lines, and the table gives the new line number.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Row
     - Assertion
     - Line in the committed RTL
   * - f002
     - ``baseline: baseline changed without an evaluated quiet sample``
     - ``settled_q <= two_settled_keep_q;`` is on lines 222 and 235 of
       ``rtl/slk_baseline.sv``
   * - f003
     - ``baseline: noise changed without an evaluated quiet sample``
     - ``run_q <= '0;`` is on lines 207, 219 and 233
   * - f004
     - ``baseline: timers moved on a busy or odd sample``
     - as f002
   * - f006
     - ``baseline: seed left state behind``
     - ``settle_q <= '0;`` is on lines 205 and 217
   * - f011
     - ``conditioner: evaluated sample without an activity beat``
     - the ``evaluate`` line of ``rtl/slk_conditioner.sv`` now also tests
       ``in_enable_q``
   * - f012
     - ``conditioner: warm-up seed on odd tick %0d``
     - the ``warmup_seed`` line now also tests ``in_enable_q``
   * - f044
     - ``slk_integrator: event sent with nothing held``
     - ``out_valid_q <= 1'b0;`` is on lines 474 and 478 of
       ``rtl/slk_integrator.sv``
   * - f108
     - ``trigger: armed or hold-off sample %0d not busy``
     - the ``activity.busy`` line of ``rtl/slk_trigger.sv`` now also tests
       ``stale_arm_q``

Two rows that used to fire on both simulators no longer fire:

* f007 (``conditioner: beat stream stopped while the channel is on or
  busy``) fails ``top_overrange_stuck`` on both simulators through the model
  check, without the message. The checker is bound to ``in_valid_q``, the
  register that the fault changes, and the assertion now allows the beat
  stream to stop after a clock in which ``in_valid_q`` is low. The fault
  stops the stream only after such clocks, so it cannot break the
  assertion.
* f016 (``conditioner: top bit reported stuck``) survives
  ``top_overrange_stuck`` on both simulators. Its cause has not been
  analyzed.

Every other row gives the result it had before. f030, f091, f092 and f369
are four-state rows and fire on the team simulator only, and f116, whose
fault cannot break its assertion, survives on both while its second row
f358 fires on both.

.. list-table::
   :header-rows: 1
   :widths: 30 12 8 14 14 12

   * - Checker
     - Assertions with a row
     - Rows
     - Fired on Verilator
     - Fired on the team simulator
     - Line gone
   * - ``slk_baseline_checker``
     - 7
     - 7
     - 3
     - 3
     - 4
   * - ``slk_conditioner_checker``
     - 10
     - 10
     - 6
     - 6
     - 2
   * - ``slk_counters_checker``
     - 6
     - 6
     - 6
     - 6
     - 0
   * - ``slk_event_processor_checker``
     - 17
     - 17
     - 16
     - 17
     - 0
   * - ``slk_integrator_checker``
     - 15
     - 15
     - 14
     - 14
     - 1
   * - ``slk_merger_checker``
     - 21
     - 21
     - 21
     - 21
     - 0
   * - ``slk_pileup_checker``
     - 6
     - 6
     - 6
     - 6
     - 0
   * - ``slk_ram_1r1w_checker``
     - 1
     - 1
     - 1
     - 1
     - 0
   * - ``slk_registers_checker``
     - 14
     - 14
     - 14
     - 14
     - 0
   * - ``slk_threshold_table_checker``
     - 10
     - 10
     - 7
     - 10
     - 0
   * - ``slk_timebase_checker``
     - 7
     - 7
     - 7
     - 7
     - 0
   * - ``slk_trigger_checker``
     - 16
     - 17
     - 15
     - 15
     - 1
   * - all
     - 130
     - 131
     - 116
     - 120
     - 8

The fired columns count assertions. Of the 130 assertions of the
discriminator that have a row, 116 were shown to fire on Verilator and 120 on
the team simulator in their latest runs, where 126 and 130 had fired
before. The ten that no longer fire are the eight rows without a line and
f007 and f016. The six assertions without a row are listed with the earlier
results above.

The analyzer's and the gain engine's rows keep their earlier results in the
table. Row counts, by the table as it stands:

.. list-table::
   :header-rows: 1
   :widths: 22 10 16 16 36

   * - Block
     - Rows
     - Fired on Verilator
     - Fired on the team simulator
     - Run on the current checkers
   * - discriminator
     - 131
     - 116
     - 120
     - f535 to f541 (the others before the merger checker's change for a
       sync load and the sync outcome assertions)
   * - analyzer
     - 130
     - 120
     - 126
     - f533 and f534 (the others give results of the checkers before the
       ``ENABLE`` gating, and for all but f216 and f363 to f368 before the
       reset gating)
   * - gain engine
     - 118
     - 112
     - 118
     - all 118 after the reset gating and the error limit, at an earlier
       commit

Rows whose fault cannot fail their assertion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five rows have a fault that changes nothing their assertion can see, so they
survive in every test. They are kept with the reason below, and each of these
assertions has a second row with a fault that does break it, which fires on
both simulators. ``make checker-firing`` reports the five rows as not fired.

.. list-table::
   :header-rows: 1
   :widths: 8 30 46 16

   * - Row
     - Assertion
     - Why the fault cannot fail it
     - Row that fires
   * - f116
     - ``trigger: no input beat to time the decision against``
     - The fault marks the first front stage valid also in clocks without an
       input beat, which happen only after reset and while an off channel is
       quiet. An arm starts only on a step that had a beat with arming
       allowed, which the fault leaves as it is, and a quiet channel has no
       arm open, so none of these steps can be a decision. The unit test
       sends a beat in every clock, so the row survives there. In the whole
       block the activity checks of the trigger and the conditioner fail on
       the fault at once, before the first channel is enabled.
     - f358
   * - f145
     - ``input: stored time bits do not match the record``
     - The fault stores the time of stage 1 instead of stage 2. A record
       reaches stage 2 two clocks after its second beat, and stage 1 then holds
       the first-beat time loaded up to the clock of that second beat. A first
       beat cannot be taken in that clock, so both stages hold the same time
       whenever a record is stored.
     - f359
   * - f191, f192
     - ``gates: tap stepped at or past its trigger (taps %b)``, ``gates: tap
       beyond trigger %0d (taps %b)``
     - The fault drops the guard that stops a tap at its own trigger, but the
       compare stops it there as well. ``PREDELAY`` is at least 1, so every
       tap's threshold lies at least 64 units before the trigger's time, and
       the latest break is never after the current trigger, so a tap at the
       trigger is neither past its edge nor before a break.
     - f360, f361
   * - f202
     - ``gates: result changed before it was taken``
     - The fault captures a result whenever every tap has stopped, instead of
       only once the previous result is finished. A histogram refuses an
       increment only in the clock of a host read request, a request lasts
       one clock, and window reads are six clocks or more apart, so a result
       is finished at most two clocks after its capture. The taps of the next
       trigger are all stopped at the earliest two clocks after its load,
       which is never before that capture, so both conditions hold in the same
       clocks. For the same reason a counted result with neither increment
       taken in a clock never occurs in the correct design.
     - f362

To confirm these reasons, the five faults were also run with the tests that
come closest to their conditions: f145 with ``analyzer_m2_equal_times``, f191
with ``analyzer_m5_after_loss``, and f192 and f202 with
``analyzer_gate_reads_backlog``, where A reads fall beside increments. All of
these passed, the model check included. f116 with ``top_switch_off_sweep``
failed on the activity checks only. The rows keep their own tests.

The new rows use these faults. f358 stops the beats of a channel as soon as
it is switched off, without waiting for it to drain, and
``top_switch_off_sweep`` switches one channel off between its decision's
sample and the decision. f359 takes the time of the next record's first beat,
which differs in ``analyzer_m2_equal_times``, where records half a sample
apart arrive back to back. f360 and f361 let the release after a loss also
move the taps while the last trigger stored before the loss is current, which
in ``analyzer_m5_after_loss`` is the trigger of the record that carries the
loss, so its taps step past it. f362 keeps a finished result valid with both
increments marked taken, so the next capture overwrites it.

Four rows were given another fault or test because a stronger check always
failed first. The old fault of f115 sent no trigger, so the delivery check
failed in every clock and the run reached the error limit before a second
decision. Its new fault keeps the arm open after a decision, so the next step
decides again one clock later while the first trigger is still in flight. The
history unit test writes only when its own model of the history has room, so
no fault of the history alone makes it write over an entry there. f176 and
f177 now run ``analyzer_history_full``, in which the input unit writes
whenever ``full`` is low. The old fault of f193 stepped a tap by two, which
takes it from the entry before its trigger to the next trigger and never past
it. A step of three passes the next trigger at the first step from the entry
before a trigger. Two more rows run new cases, f129 with
``analyzer_drain_long_walk`` and f204 with ``analyzer_gate_reads_backlog``,
because no earlier case ended a cycle with a counted trigger still in the gate
engine while the histograms were idle, or read a histogram in the clock after
a capture in which the next trigger's taps step.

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

Every Verilator build of ``make test`` counts lines, branches and cover
points, and the directed cases of one testbench share one build. ``make
coverage`` takes the data of every unit test and directed case that ``make
test`` runs on Verilator from that run, and runs again only when the binary
or the case files are newer than the data. A directed case that ``make test``
runs on the team simulator alone is run once here on Verilator, from the same
binary. The target merges the data and fails when a run fails, when line or
branch coverage of the design is below 90 %, or when a cover point above was
never reached. ``dv/coverage/README.rst`` describes what is counted and how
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

Mutants
-------

``dv/mutants/mutants.tsv`` holds the deliberate test bugs of all four blocks.
Each row is a one-line fault, and ``make mutants`` applies every row to its
own copy of the tree and runs the test that the row names. Rows are added by
``python3 scripts/mutants.py draw``, which takes half of each draw from control
lines. A row leaves the table only through ``python3 scripts/mutants.py
prune``, which drops rows recorded as ``build error`` and rows recorded as
``line gone`` whose line is still gone at HEAD.

.. list-table::
   :header-rows: 1

   * - Block
     - Rows
     - On control lines
   * - discriminator
     - 32 (m001 to m034)
     - 15
   * - analyzer
     - 30 (m035 to m064)
     - 15
   * - gain engine
     - 30 (m065 to m094)
     - 15
   * - filter
     - 30 (m095 to m124)
     - 15

Each row gives its line number together with the commit at which that number
is valid. Before a run, the script follows the line from that commit to HEAD
through ``git diff -U0`` hunk by hunk, ignoring changes in the amount of white
space. The copies are made from HEAD, so uncommitted edits take no part. A row
whose line the diff removes or changes is recorded as ``line gone``. A row
that cannot be followed, because its commit is unknown, its file is missing at
either end or its line lands on other text, is recorded as ``not placed`` and
fails the run. After the run, each row that ran is given its line at HEAD
together with HEAD. You can see where every row lands without a run:

.. code-block:: sh

   python3 scripts/mutants.py place

The firing table of the bound checkers is followed in the same way. The
discriminator has no rows m010 and m023. The line of m010 was removed from the
baseline unit, and the line of m023 is the reset test of the pile-up unit that
m031 faults.

Of the discriminator's 32 rows, 30 are killed and m004 and m034 are waived as
equivalent in ``dv/mutants/waivers.tsv``, which uses both of the block's
waivers. Row m020 (``step_q <= '1`` after a take in the gate-sum engine) holds
the engine busy for one more clock after each event, which delays a waiting
event's close by a clock and changes no record field. It passes
``top_reset_mid_traffic``, ``top_loss_burst``, ``top_stall`` and
``top_pileup_shapes`` at the ports, and is killed in ``top_reset_mid_traffic``
by the integrator checker, which requires the engine to be idle in the clock
after each take (``slk_integrator: gate-sum engine still busy in the clock
after a take``).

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
   * - ``slk_tb_companion_bench``
     - the sequencer, APB master, stream source and loggers that the
       analyzer's and the engine's testbenches share, with the log name,
       seed mask and histogram window as parameters
   * - ``slk_tb_companion_apb_master``
     - APB transfers that wait for ``pready``, count the wait states, check
       ``pslverr``, randomize ``pprot`` and write ``analyzer_apb.txt``. The
       analyzer's testbench allows no transfer abandoned by a reset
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
     - the cycle limit (``+max_clocks``) is not reached, fewer than 100
       errors were counted, and every write to the three logs succeeded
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
   * - ``analyzer_drain_long_walk``
     - a preset end just after the only counted trigger, whose leave taps
       cross a burst of 170 uncounted events while the input and the
       histograms are idle
     - measurement cycle
   * - ``analyzer_gate_reads_backlog``
     - 60 clusters of 8 events 2 samples apart, with A bins read six and
       seven clocks apart in turn, so that reads fall in the clock after a
       capture in which the next trigger's enter taps step
     - gates, host reads
   * - ``analyzer_saturation``
     - a build with 4-bit bins (``BIN_WIDTH`` set from the define
       ``SLK_TB_BIN_WIDTH``, the model from the case's ``bin_width``): neutron
       events 3 samples apart saturate R+A bin 1, A bin 2 and Rossi bins 192
       and 384 in one cycle while other bins stay below the maximum;
       ``SATURATED`` read clear before and set after, ``irq`` following
       ``IRQ_SATURATED`` on, off and on, a write of one with the wrong byte
       strobe leaving the bit set and one with byte 1 clearing it; a second
       cycle sets it again during the cycle. The model gives each increment
       into a saturated bin a window up to the cycle's ``DONE`` plus 24
       clocks for the sticky bit, and the sums become bounds for a histogram
       with a saturated bin. It is left out of the coverage runs and the
       Icarus runs, which keep 32-bit bins
     - saturation and the interrupt at the top level
   * - ``system_correlated``
     - the system test below
     - M3

The directed cases share one Verilator build of the analyzer's testbench,
and the saturation case and the system test have builds of their own. With
``-j3`` on a shared, heavily loaded machine, and a build for every case as
they had then, the 74 runs of the 18 cases and the system test all passed
and took 13 minutes of wall time and 10 minutes of processor time.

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
   * - ``gate_rate``
     - the gate engine's clocks per event at the longest gates (P = G =
       4095, D = 32767, ``ROSSI_SHIFT`` 0) and, for reference, the shortest
       (P = G = 1, D = 0), on stream seeds 1 to 4; every burst record counted, no
       drop; conservation in each of the 16 reset segments
   * - ``physics_uncorrelated``
     - R+A minus A doubles of a Poisson source; conservation
   * - ``physics_correlated``
     - doubles against the generator's count of correlated pairs, die-away
       from a fit to the Rossi histogram; conservation
   * - ``m4_histogram_reads``
     - wait states of the histogram reads under full traffic; conservation
   * - ``history_full``
     - conservation with drops

In ``gate_rate`` each reset segment enables the analyzer with the neutron
class selected, warms it with Poisson records about 8,000 units apart (sent 16
clocks apart, which the gate engine follows without a backlog), starts a cycle
and sends a burst of 400 or 1,600 records at one record per two clocks whose
time stamps continue the same Poisson stream. ``STOP`` follows the last
record, and the end of draining is the clock of ``DONE``, one clock before
``irq`` rises with only ``IRQ_DONE`` masked in. The case builder draws the
stream of each of the stream seeds 1 to 4 once, so the short burst is the
start of the long one and both segments are identical up to the end of the
short burst. The run itself has simulator seed 1, like the other measurements.
The clocks per event are the difference of the two ends of draining over the
1,200 extra records. The figure is judged at two decimals, so 7.004 meets the
specification's 7 clocks per event and 7.005 misses it. Run it alone with
``make measure-analyzer_gate_rate``. It takes about 16 seconds of processor
time, the case files included.

The latest runs of the measurements gave these figures. All are within
their targets.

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
   * - gate engine clocks per event, longest gates (``gate_rate``)
     - 7.00 or less on every stream
     - 6.957 to 6.985 on stream seeds 1 to 4
   * - gate engine clocks per event, shortest gates (``gate_rate``)
     - 7.00 or less on every stream
     - 7.000 on stream seeds 1 to 4
   * - bursts of ``gate_rate``
     - every record counted, no drop
     - all 16 bursts counted in full, no drop
   * - conservation (every case)
     - selected = stored + dropped + order errors, R+A and A sums =
       ``TRIGGERS``, Rossi sum = ``ROSSI_PAIRS``
     - holds in all six, including 953 drops of 4,100 events in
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
minutes for ``rate``). In the latest run of the target all 23 cases of that
time passed with the model check. The two added since, ``drain_long_walk``
and ``gate_reads_backlog``, passed when run alone with the testbench's shared
APB master, which the 23 did not yet use.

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

``make coverage`` takes the counts of every case of the list above from its
Verilator runs in ``make test``, with its seeds, beside those of the unit
tests ``analyzer_history`` and ``analyzer_histogram`` (4 seeds each)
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

Gain-stabilization engine
-------------------------

The engine is verified at the ports of ``slk_gain_top`` by its own testbench,
``slk_tb_gain_top``, and the transaction-level model in ``slk_model.gain``.
For each case the case builder writes the register commands and the stream
beats, each with its clock, and runs the model on them to judge every access,
so a refused write is given as ``WE``, a refused read as ``RE`` and the others
as ``W`` and ``RL``. A case also says which of its writes it means to be
refused, and the builder writes no command file when the model judges one of
them otherwise. The testbench
replays both, checks the bus protocols and the fixed wait states in every
clock, and logs every completed APB access, every beat the engine takes, every
change of ``irq`` and every clock with a ``gain_strobe`` bit high. The checker
then runs the model on what was logged and compares every read, every
``pslverr``, every ``irq`` change and every strobe with its codes. A run
passes only when the simulator, the testbench and the checker all pass. The
bound checkers of ``rtl/slk_gain_checkers.f`` are compiled into every team
simulator and Verilator run.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make test``
     - the engine's cases with the other tests
   * - ``make test-gain``
     - every engine case on both simulators and both seeds, with its check
   * - ``make test-gain_<case>``
     - one case on its simulators and seeds, for example
       ``make test-gain_settle_edges``
   * - ``make check-gain_<case>-<simulator>-<seed>``
     - one run and its check
   * - ``make test-gain-icarus``
     - every engine case at seed 1 on Icarus through a written-out netlist

The case files are written into ``build/gain/cases/<case>/`` by
``python -m slk_model.gain.cases <case> <folder>``, and
``python -m slk_model.gain.cases list`` names the cases. A run leaves
``run.log``, ``gain_apb.txt``, ``beats_log.txt``, ``irq.txt``,
``codes_log.txt``, the checker's log ``slk_model.gain.check.log``, links to
the case files and ``result`` in
``build/test/gain_<case>/<simulator>/<seed>/``.

Testbench modules
~~~~~~~~~~~~~~~~~

The engine's testbench shares ``slk_tb_companion_bench`` with the analyzer's.
It holds the block's sequencer, the APB master of both companion blocks, and
the analyzer's stream source and loggers. The engine's own parts are the log
name ``gain_apb.txt``, a register map without a slow window, and a logger for
the gain codes. The same files run on all three simulators.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``slk_tb_gain_top``
     - clock, ``slk_gain_top``, cycle limit, progress, end of run and verdict
   * - ``slk_tb_sequencer``
     - reads ``cmds.txt``, owns ``rst_n`` and the clock count *t*, and gives
       every access 4 clocks
   * - ``slk_tb_companion_bench``
     - the sequencer, APB master, stream source and loggers, shared with the
       analyzer's testbench
   * - ``slk_tb_companion_apb_master``
     - APB transfers that wait for ``pready``, check exactly 2 wait states
       and ``pslverr``, randomize ``pprot`` and write ``gain_apb.txt``. When
       reset falls in a transfer's setup or access phase, ``psel`` and
       ``penable`` fall with ``rst_n`` and the transfer is logged as
       abandoned
   * - ``slk_tb_axis_source``
     - replays ``beats.txt`` on the AXI4-Stream input, up to 2\ :sup:`20`
       beats, or as many as the macro ``SLK_TB_AXIS_BEATS`` gives
       (2\ :sup:`22` in the closed-loop cases)
   * - ``slk_tb_beat_logger``, ``slk_tb_irq_logger``
     - write ``beats_log.txt`` and ``irq.txt``
   * - ``slk_tb_gain_code_logger``
     - writes ``codes_log.txt`` and flags a code that changes without its
       strobe
   * - ``slk_tb_apb_monitor``, ``slk_tb_analyzer_axis_monitor``,
       ``slk_tb_gain_port_monitor``
     - concurrent assertions and cover points on the ports, bound in by
       ``slk_tb_gain_bind.sv``
   * - ``slk_tb_gain_netlist``
     - ``slk_gain_top`` wrapper around the netlist that Yosys writes for
       Icarus

Files
~~~~~

The clock count *t* is the specification's clock number. It restarts at 0
after every ``RESET``, and every log gets a line ``RESET`` when a commanded
reset starts.

.. list-table::
   :header-rows: 1

   * - File
     - Written by
     - Contents
   * - ``cmds.txt``
     - case builder
     - the block's command language with the engine's addresses
   * - ``beats.txt``
     - case builder
     - ``<t> <tlast> <tdata>`` per beat, ``tdata`` as 32 hex digits with bit
       127 first, and ``RESET`` where the next reset segment starts
   * - ``case.json``
     - case builder
     - name, seed, what the case covers and the clocks it marks
   * - ``gain_apb.txt``
     - testbench
     - ``<setup t> <ready t> <W|R> 0x<addr> 0x<data> 0x<strb> <pslverr>`` per
       completed access, and ``<setup t> <reset t> <W|R> 0x<addr> 0x<data>
       0x<strb> abandoned`` for an access that a reset cut off, with the
       clock in which ``rst_n`` fell and a read's data as 0
   * - ``beats_log.txt``
     - testbench
     - ``<t> <tlast> <tdata>`` per transferred beat
   * - ``irq.txt``
     - testbench
     - ``<t> <level>`` whenever ``irq`` in clock *t* differs from the clock
       before
   * - ``codes_log.txt``
     - testbench
     - ``<t> <mask> <codes>`` for every clock with a ``gain_strobe`` bit high,
       the mask as 4 hex digits and ``gain_code`` as 64 hex digits, channel 15
       first

A record's clock *t*\ :sub:`r` is the clock of its second beat. The source
raises ``s_axis_tvalid`` in a beat's clock, so a record placed at
*t*\ :sub:`r` arrives exactly then. A case places a write's ``pready`` in a
chosen clock by starting the write 3 clocks before it.

Checks on every run
~~~~~~~~~~~~~~~~~~~

These checks do not depend on the model. They are made procedurally in the
bus-functional models and the code logger, so Icarus makes them too. The
monitors repeat them as concurrent assertions on the team simulator and
Verilator.

.. list-table::
   :header-rows: 1

   * - Interface
     - Check
   * - input files
     - every line of ``cmds.txt`` and ``beats.txt`` parses, ``END`` is
       present, and no beats are left in a segment the run never reached
   * - APB
     - ``pready`` after exactly 2 wait states for every address, mapped or
       not, with the worst case printed
   * - APB
     - ``pready`` and ``pslverr`` only in an access phase and low in reset,
       ``pslverr`` only with ``pready``, ``pslverr`` as ``W``, ``WE`` or
       ``RE`` expects, and known read data
   * - AXI4-Stream
     - ``s_axis_tready`` high in every clock out of reset and low in every
       clock with ``rst_n`` low
   * - gain codes
     - in reset every strobe low and every code ``CODE_RESET``, every strobe
       high with every code ``CODE_RESET`` in clock 0, and a code that changes
       only in a clock with its strobe
   * - ``irq``
     - low in every clock with ``rst_n`` low, never unknown
   * - whole run
     - the cycle limit (``+max_clocks``) is not reached, and every write to
       the four logs succeeded

Cases
~~~~~

Every case below runs in ``make test`` on the team simulator and on Verilator
with seeds 1 and 2. The seeds change the random start state of
``slk_gain_top`` on the team simulator, Verilator's start values and
``pprot``. The case files are the same for every seed. Where a case allows,
records come back to back or with random gaps of 1 to 12 clocks, with random
classes and flags that pass the reset masks, and random contents in every
field the engine ignores. Each case ends by reading ``STATUS``, every global
register, every counter and every channel's registers.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Covers
   * - ``gain_registers``
     - every register's reset value, clamped settings read back, partial and
       zero ``pstrb``, read-only words written with every byte and with
       none, unmapped and misaligned addresses, counter words read low then
       high, high alone and low of one counter before the high of another
       under traffic
   * - ``gain_first_clock``
     - an APB access and a stream beat in clock 0 after the power-up reset,
       a 16-clock commanded reset and a one-clock reset, the last with a
       ``CODE`` write in clock 0
   * - ``gain_window_edges``
     - *E* at *P* - *H* - 1, *P* - *H*, *P* - 1, *P*, *P* + *H* - 1 and
       *P* + *H* on every channel, with *H* from 0 to several thousand and
       batches ending on the edges
   * - ``gain_window_extremes``
     - windows at both ends of the signed ``TOTAL`` field, *H* of
       0xFFFFFFFF and bounds past 32 bits on both sides
   * - ``gain_peak_outside``
     - a peak 20 % above ``PEAK``, outside both windows, then background
       that fills every batch with more counts on the left, until the run
       guard holds the code
   * - ``gain_limits_slew``
     - steps capped at ``MAX_STEP``, clamps at ``CODE_MIN`` and ``CODE_MAX``
       and at codes 0 and 0xFFFF, ``AT_LIMIT`` set and cleared, ``LIMIT`` and
       ``irq``
   * - ``gain_code_outside_limits``
     - codes above ``CODE_MAX`` and below ``CODE_MIN`` after limit writes,
       batches that push them away (held) and toward the limits (by at most
       ``MAX_STEP``)
   * - ``gain_polarity``
     - the same batches with ``POLARITY`` 0, 1 and 0 again, for both signs
       of *e*
   * - ``gain_negative_rounding``
     - *e* from -16 to 16 with four gain and shift pairs whose steps are
       fractions of a code, so steps round toward zero for both signs and
       fraction-only updates strobe nothing
   * - ``gain_settle_edges``
     - records ``SETTLE`` - 2 to ``SETTLE`` + 1 clocks after an acting batch
       end and ``SETTLE`` - 1 and ``SETTLE`` clocks after a ``CODE`` write,
       then ``SETTLE`` of 0, 1 and 2
   * - ``gain_same_channel_spacing``
     - records of one channel two and four clocks after an acting batch end
       with ``SETTLE`` of 2, 3, 4, 5 and 64
   * - ``gain_readout_stall``
     - stalls of 4,095, 4,096, 5,000 and 8,000 clocks after batch ends, each
       followed by a burst of queued records, across the reset ``SETTLE``
   * - ``gain_run_guard``
     - runs of ``RUN_LIMIT`` - 1 ended by a change of sign and by a locked
       batch, a run that reaches the limit, release by clearing and setting
       ``TRACK``, ``RUN_LIMIT`` 0 and 1
   * - ``gain_writes_while_running``
     - ``CTRL``, ``TRACK`` and ``STATUS`` writes under traffic on all
       channels, refused ``POLARITY`` and ``SETTLE`` writes, ``ENABLE``
       cleared and set in the clocks of records
   * - ``gain_track_at_batch_end``
     - ``TRACK`` cleared in the clock of the channel's batch end and 1, 10,
       11 and 12 clocks after it, and set and cleared in the clock of one of
       its records
   * - ``gain_code_after_track_clear``
     - a ``CODE`` write right after ``TRACK`` is cleared with the channel's
       update in the loop, and a ``CODE`` write whose strobe falls in the
       clock of another channel's update
   * - ``gain_consecutive_batch_ends``
     - two channels and then all sixteen ending batches in consecutive
       records
   * - ``gain_tracking_edges``
     - a record in the clock of the ``TRACK`` write and in the clocks its
       channel starts and stops tracking
   * - ``gain_timeout_at_batch_end``
     - a batch end in a tick clock with ``TIMEOUT`` = 1, silent channels
       timing out together, a record in a timeout clock, repeated timeouts,
       ``TICKS`` read back and ``TIMEOUT`` = 2
   * - ``gain_framing``
     - both framing errors and resync, disabled and enabled, the sticky bit
       and ``irq``, and a ``STATUS`` clear in the clock of a new error
   * - ``gain_refused_writes``
     - every refused write with every byte and with ``pstrb`` = 0: codes
       outside the limits, crossed limits, global settings while enabled,
       channel settings and ``CODE`` while the ``TRACK`` bit is set
   * - ``gain_reset_mid_traffic``
     - commanded resets of 16 and 3 clocks under traffic on all channels,
       with batches and updates under way, and operation after each
   * - ``gain_deadband_edges``
     - batches ending with \|\ *e*\ \| at ``DEADBAND`` and at the next even
       value, the last record on either side, for ``DEADBAND`` of 3, 4, 5,
       16 and 0xFFFF
   * - ``gain_run_saturation``
     - two channels through more than 255 acting batches of one sign with the
       run guard off, then with ``RUN_LIMIT`` at 255
   * - ``gain_refused_writes_in_update``
     - refused ``LOOP_GAIN``, ``POLARITY``, ``CODE``, ``CODE_MIN`` and
       ``CODE_MAX`` writes of a tracked channel, each kind with its
       ``pready`` in every clock from *t*\ :sub:`b` + 4 to *t*\ :sub:`b` +
       ``L_UPDATE`` of an acting batch end under traffic on all channels, so
       each one meets the update in the loop
   * - ``gain_uncapped_steps``
     - steps that ``MAX_STEP`` never caps, for twelve ``LOOP_GAIN`` and
       ``LOOP_SHIFT`` pairs and both polarities, with imbalances of either
       sign from 2 to 32,766 and codes away from the limits, and
       ``MAX_STEP`` equal to the largest step once
   * - ``gain_full_batch_imbalance``
     - two batches of 2\ :sup:`15` records of one channel, every record of
       the first on the left (*e* = -32,768, ``POLARITY`` 0) and every record
       of the second on the right (*e* = +32,768, ``POLARITY`` 1), with
       ``LOOP_GAIN`` 255, ``LOOP_SHIFT`` 0 and ``MAX_STEP`` at its largest
       value, so each step is the whole product 0x7F8000
   * - ``gain_run_guard_release``
     - an acting batch right after a held channel is released by a
       ``TRACK`` clear and set and by ``ENABLE``, another a few batches
       later, the guard firing again after ``RUN_LIMIT`` batches, a half
       batch discarded at the release and a held channel left beside a
       released one
   * - ``gain_readout_stall_spacing``
     - queued records of one channel two and four clocks apart after a
       stall, across an acting batch end and the end of its settle, for the
       reset ``SETTLE`` and for ``SETTLE`` of 3 to 13
   * - ``gain_reset_mid_access``
     - resets of 16, 1, 3 and 2 clocks falling in the setup clock and in
       each access clock of writes (taken and refused) and reads, each with
       an update in the loop, then reads from clock 0 and an acting batch

With ``BATCH_LOG2`` = 15 a batch can end with all 32,768 records on one side,
and the loop then receives *e* = ±32,768, whose magnitude needs bit 15 of the
loop's 16-bit magnitude. ``uncapped_steps`` reaches only ±32,766, so
``full_batch_imbalance`` adds one batch of each sign on channel 11. The code
starts at 0 with the limits at 0 and 0xFFFF, and both batches raise it (to
0x7F80 and then 0xFF00), because a raise shows a magnitude that is one short
in the integer part of the code as well as in the fraction. The records come
back to back, so each batch takes 65,536 clocks, and the case ends at clock
132,148 (cycle limit 150,000). The case generator checks its own plan against
the model before it writes the files: no record is skipped or out of window,
no update is clamped, and the model's ``LAST`` and ``CODE`` reads after each
batch are 32,768 on the intended side and the start code plus 0x7F8000 once
and twice. It prints one line per batch, for example ``e = -32768, step
0x7f8000, CODE reads 0x7f80 after it``. The run reads ``LAST``, ``CODE``,
``STATE`` and ``UPDATES`` after each batch, and the model check compares them,
both strobes and the final register dump with the model bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Run
     - Seed 1
     - Seed 2
     - Compared with the model
   * - team simulator
     - pass
     - pass
     - 191 reads, 30 writes, 4 strobe clocks
   * - Verilator
     - pass
     - pass
     - 191 reads, 30 writes, 4 strobe clocks

A trial on a copy of the tree, with the loop's magnitude masked to 15 bits
(a deliberate test bug, so 32,768 becomes 0 and every smaller magnitude is
kept), fails this case on Verilator with both seeds: the loop checker's and
the engine checker's accumulator checks fire after each batch, and the model
check finds 8 mismatches (three ``CODE`` reads, three ``UPDATES`` reads and
both strobes). ``uncapped_steps`` passes with the same fault, also with both
seeds. The run's cover point ``slew`` is not reached, which confirms that
``MAX_STEP`` limited neither step.

Reset during an APB access
~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification abandons an APB transfer that is under way when reset is
asserted. A case places such a reset with ``CommandWriter.reset_in_access``
in ``slk_model.gain.files``, called right after the access it interrupts,
with the clock of the access in which ``rst_n`` falls (0 for the setup clock,
up to 3 for the clock that would have had ``pready``) and the length of the
reset. It writes an ``ABORT`` command, marks the access as abandoned, and
starts a new reset segment at clock 0. In the testbench, ``psel`` and
``penable`` fall in the clock in which ``rst_n`` falls, the master logs only
the abandoned line, and the sequencer goes on in clock 0 after the reset.
The checker expects the abandoned line, the model gives the access no
effect, and the next segment must start from the reset values.

The analyzer's and the engine's testbenches use one APB master,
``slk_tb_companion_apb_master``. Its parameters are the log name, the seed
mask that keeps each testbench's ``pprot`` sequence, the wait states of
registers and of an optional slow window, and whether an abandoned transfer
is allowed. The analyzer's testbench gives the histogram window (0x1000 to
0x1FFF, 4 wait states) and forbids abandoned transfers. Moving both
testbenches to the shared master left the logs of every analyzer and engine
directed case unchanged on Verilator with seeds 1 and 2, and those of a
sample of cases on the team simulator and on Icarus.

Gain loop unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``slk_gain_loop_tb`` drives the loop's configuration and update interfaces
directly and checks it against a reference loop of its own, written from the
specification's section Loop. Two loops take the same stimulus, one of 16
channels and one built with four, whose other channels must hold
``CODE_RESET`` and never strobe after clock 0. In every clock the testbench
compares each channel's accumulator, ``gain_code``, ``AT_LIMIT`` and
``gain_strobe`` with the reference, and the ``update`` and ``limit`` count
strobes in the clock before the new code shows. While ``rst_n`` is low,
``gain_strobe`` must be low, and every code and accumulator must hold its
reset value from the second reset clock.

The directed cases run the step at every limit of its settings (``LOOP_GAIN``
0, 1 and 255, ``LOOP_SHIFT`` 0, 8 and 15, ``MAX_STEP`` 0, 1 and full, an
imbalance of 2\ :sup:`15` of either sign) for both polarities. They also
cover the rounding toward zero of negative steps, moves that change only
the fraction, the accumulator's clamps at 0 and 0xFFFF, and codes above
``CODE_MAX`` and below ``CODE_MIN`` that move toward their limits by at most
``MAX_STEP`` and never away. Updates of 16 channels come two clocks apart.
A tracking clear cancels an update in each clock from *t*\ :sub:`b` +
``L_TRACK`` to *t*\ :sub:`b` + ``L_UPDATE`` - 1, alone or with a code load,
and not in *t*\ :sub:`b` + ``L_UPDATE``. Resets come with updates and a
code load in flight. About 200,000 clocks of random updates, code loads,
limit changes, tracking drops and setting changes follow. The run fails
if some outcome (a code change, a fraction-only move, an unchanged code, a
clamp, a cancel, a code load) never happened.

Gain tracker unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``slk_gain_tracker_tb`` offers records of a channel and side in record time.
It turns the selected ones into hits ``L_HIT`` clocks later, and drives
``enable``, ``tracking``, the settings and code loads live. A reference
tracker of its own applies every clock's events in the specification's order
of events. Two trackers take the same stimulus, one of 16 channels and one
built with four. In every clock the testbench compares ``update`` with the
reference, the count strobes with the reference of ``L_COUNT`` - 1 clocks
before, and every channel's ``STATE``, ``LAST``, ``COUNT`` and ``BATCHES``
with the reference of ``L_COUNT`` clocks before.

The directed cases cover records two and four clocks after an acting batch
end for ``SETTLE`` 0 to 4, and records ``SETTLE`` - 1 and ``SETTLE`` clocks
after a batch end and after a code load, with tracking starting after the
load. A settle keeps the ``SETTLE`` of its start. ``DEADBAND`` is tested with
\|\ *e*\ \| equal to it and to one more, and the run guard below and at ``RUN_LIMIT``
3, at 1, and at 255 after a run held at 255 with the guard off. Runs end
at a sign change and at a locked batch. Tracking stops in each clock after
a batch end, up to the first that no longer cancels the update, and starts
in the clock of a record. Sixteen channels end their batches in
consecutive records, and one batch holds 2\ :sup:`15` records. At
successive ticks, ``TIMEOUT`` 0 lets ``TICKS`` count, ``TIMEOUT`` 1 meets a
batch end, a record, a start and a stop in the tick clock and repeats, and
``TIMEOUT`` 2 needs two ticks. Random traffic over one more tick follows,
with random settings, tracking drops and code loads. A run takes about
610,000 clocks, under 30 s on either simulator.

Model and checker
~~~~~~~~~~~~~~~~~

The subpackage ``slk_model.gain`` models ``slk_gain_top`` at the transaction
level. It takes the beats that were transferred, with their clocks, and the
completed APB accesses, with their setup and ``pready`` clocks, and applies
them in the order of the specification's section Order of events. Only the
clocks in which something happens are computed, so a run of a million
records takes well under a minute. Counters, sticky bits and the channel
words that show ``L_COUNT`` clocks late are kept as a queue of changes,
which gives every read the register contents of the clock before its
``pready``. The model gives every value read and every ``pslverr``, every
clock with a ``gain_strobe`` bit high with its mask and all 16 codes, every
change of ``irq``, and the code in force in any past clock, which the
closed-loop generator uses to scale the energies it draws.

``python -m slk_model.gain.check <run folder>`` splits ``beats_log.txt``,
``gain_apb.txt``, ``irq.txt`` and ``codes_log.txt`` at their ``RESET`` lines
and runs the model on each reset segment with what the engine received.
It compares the wait states, ``pslverr`` and data of every access, the mask
and codes of every strobe clock and every ``irq`` change before the
segment's ``RESET`` or ``END`` clock, and checks that every access of
``cmds.txt`` was made. A segment that ends in an ``ABORT`` must show the
access whose setup to ``pready`` clocks hold the ``ABORT`` clock as
abandoned in exactly that clock, and every other access as completed. The
model leaves an abandoned access out, because the specification gives it no
effect, and compares nothing of the segment from the reset clock on. At the end of each segment it checks the two rules of
the specification's section Counters on the model's totals. It also checks
them on the last counter reads when all the counters were read, low word
first, after the last record and write. A check that a case does not need
is named in ``skip_checks`` in ``case.json``. The checker then prints that
it was not compared. A missing or unparsed file fails the run. The last line
of the log starts with ``PASS`` or ``FAIL``, and at most 200 mismatches are
printed.

The self-tests in ``tests/test_gain.py`` check the model alone against the
specification's rules. These include the window edges over the whole
signed range and the rounding toward zero of negative steps. They also cover
the move clamp of a code outside new limits, the settle edges at ``SETTLE`` - 1
and ``SETTLE``, and records two clocks apart across an acting batch end. The
run guard is tested below and at ``RUN_LIMIT``, as is a timeout tick in the
clock of a batch end. An update must be cancelled by a ``TRACK`` clear at
*t*\ :sub:`b` + ``L_UPDATE`` - 2 and not at *t*\ :sub:`b` + ``L_UPDATE`` - 1.
The tests also cover refused writes, the ``L_COUNT`` delay of counters and
state words, and the shared holding register. Random traffic on four
channels checks the conservation rules, and a run written from the model
itself must pass the checker and fail it after three changes. You run them
from ``dv/model`` with ``python -m unittest tests.test_gain -v``.

Closed-loop generator
~~~~~~~~~~~~~~~~~~~~~

``slk_model.gain.generator`` plays the detector and the discriminator at the
transaction level, so the engine can be run in its loop without the
discriminator. Every channel draws Poisson sample clocks, and each record
arrives ``L_REL`` (416) clocks after its sample, or two clocks after the
record before when the stream is busy. Its ``TOTAL`` is drawn from a
reference spectrum and scaled by the position of the channel's line:

   *E* = ``PEAK`` *l* (1 + *o*) *d*\ (*t*) *G*\ (*c*)

with *l* the drawn light in units of the line, *o* the channel's starting
gain error, *d*\ (*t*) the detector gain and *G*\ (*c*) the analog gain of
the code *c* that ``gain_code`` showed ``ANALOG_DELAY`` clocks before the
sample. The generator drives ``GainModel`` incrementally in clock order, so
the code it reads is always the model's own code for that clock. The beats it
writes (``beats.txt``, with their arrival clocks) and the register sequence
(``cmds.txt``, ``case.json``) are replayed by ``slk_tb_gain_top``, and the
normal model check then requires the engine to produce the same codes.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Code-to-gain curve
     - *G*\ (*c*) = 2\ :sup:`(c - 0x8000) / 512`, 0.135 % per code
   * - Analog settling delay (``ANALOG_DELAY``)
     - 1,024 clocks
   * - Line
     - Gaussian at 1, sigma 0.034 (8 % FWHM)
   * - Background
     - exponential, decay length 1/3, density at 1 equal to 20 % of the
       line's height
   * - Range drawn
     - chosen per case so that both windows always lie inside it; the
       generator fails a case otherwise
   * - ``HALF_WIDTH``
     - 2 sigma of ``PEAK``; ``PEAK`` = 40,000
   * - Records rejected
     - 5 % of class 1 to 3 (``CLASS_MASK`` = 0x1), 5 % with a flag of the
       reset ``FLAG_REJECT_MASK`` (pile-up with a summed energy, the three
       saturations at full scale, bad sample, unsettled baseline, channel
       fault), and 2 % with ``RATIO_INVALID`` or ``AFTER_LOSS``, which pass

A channel can stop after a number of its own batches, or some batches after
its run guard fired, both judged from the model as it runs. A drift starts
at a given batch count and is paced by the channel's last ten batches, so
the detector gain changes by the planned amount over the planned number of
batches. You write a case with
``python -m slk_model.gain.generator <case> <folder> --seed <seed>``. The
seed sets every channel's Poisson train and every draw, so two seeds give
independent streams of the same case.

Measurements
~~~~~~~~~~~~

``make measure-gain`` runs every figure below, and ``make measure`` runs it
with the others. Each target ``measure-gain_<case>`` first runs its case on
the team simulator and the model check, then
``python -m slk_model.gain.measure <case> <run folder>``. This runs the
model check again with a model that keeps every batch end. Each figure is
printed as ``measure: NAME RESULT (target TARGET) PASS`` or ``MISS``, and the
last line is ``PASS`` or ``FAIL``. A miss, a figure without a value or a
model mismatch fails the target. The positions of the line come from the
codes in the engine's own ``codes_log.txt``, through the same curve and
delay as the generator.

Rate (``measure-gain_rate``). Records come back to back, one every two
clocks, on all 16 channels with ``BATCH_LOG2`` = 4 and ``SETTLE`` = 0. The
first 1,024 records are windowed and take the channels in turn, so every
channel ends its batches in 16 consecutive records. The remaining 58,976
records take the channels in a random order each round. Every counter read
at the end must equal the model's, ``RECORDS`` must equal the records
framed in the beat log, and the code changes logged, those of the model and
``UPDATES`` must be equal.

Conservation (``measure-gain_conservation``). Eight channels track the
spectrum with ``BATCH_LOG2`` = 6, ``SETTLE`` = 1,500 and ``TIMEOUT`` = 2.
Twelve times, one channel's records pause while its ``COUNT`` is read and
its ``TRACK`` bit cleared and set. A ninth channel falls silent and times
out, and a tenth does not track. At the end every ``COUNT`` is read and
``TRACK`` is cleared. ``RECORDS`` must equal the framed records and the sum
of the unselected records (counted from the fields and the ``TRACK``
writes, without the model), ``SETTLE_SKIPS``, ``OUT_OF_WINDOW`` and
``WINDOWED``. ``WINDOWED`` must equal 2\ :sup:`6` ``BATCHES`` plus the
``COUNT`` words read before each stop, timeout and the final stop.

Host access (``measure-gain_host``). Records come every two clocks on all
channels while every mapped word, seven unmapped or misaligned words,
accepted writes and refused writes are accessed back to back. Every access
must complete with exactly two wait states.

Closed loop (``measure-gain_loop``, ``measure-gain_lost``,
``measure-gain_drift``). The engine runs with the settings below. With them
the spectrum gives a capture edge at +13.7 % (the highest gain error at which
the imbalance still lowers the gain) and a lock point at +0.16 %, where the
falling background balances the line.

The closed-loop cases ``loop``, ``lost`` and ``drift`` run once for each of
the seeds in ``GAIN_SEEDS`` (1, 2 and 3), and the generator and the
simulator's random start take the same seed. ``measure-gain_<case>_<seed>``
runs one seed with its model check and figures, and keeps the figures in
``figures.json`` in its run folder. ``measure-gain_<case>`` then runs
``python -m slk_model.gain.measure <case> --worst`` on the kept files, which
prints the figures of every seed and then each figure at its worst over the
seeds and channels, into ``build/gain/figures/<case>.log``. A miss in any
seed fails the figure.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``BATCH_LOG2``
     - 10
     - as the target asks
   * - ``LOOP_GAIN``, ``LOOP_SHIFT``
     - 185, 5
     - a loop gain of 0.5 per batch near lock: 0.31 % rms over a drift
   * - ``MAX_STEP``
     - 0x1000 (16 codes, 2.2 %)
     - caps the first steps of a capture without slowing it
   * - ``SETTLE``
     - 2,048
     - ``L_UPDATE``, ``ANALOG_DELAY``, ``L_REL`` and a margin for a busy
       stream
   * - ``RUN_LIMIT``
     - 32
     - above the 14 to 16 batches of a capture from +12.9 % and never reached
       while a drift is followed
   * - ``DEADBAND``
     - 0
     - every batch acts

``loop`` starts channel 0 at +10 %, channel 1 at -10 % and channel 2 at
+12.9 %, 0.8 points inside the capture edge, and runs 36 batches each.
``lost`` starts channel 3 at +20 %. ``drift`` starts channels 0, 5, 10 and 15
at +10 %, each with a record every 10 clocks on average. After their 30th,
34th, 38th and 42nd batch the detector gain of channels 0 and 10 rises by
5 % and that of channels 5 and 15 falls by 5 %, each over 100 batches.
A capture counts the batches after which every later batch end sees the
line within 1 % of ``PEAK``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Target of make
   * - records counted at one every two clocks
     - all
     - 60,000 of 60,000, largest gap 2 clocks
     - ``measure-gain_rate``
   * - batch ends two clocks after another channel's
     - at least 15
     - 75
     - ``measure-gain_rate``
   * - code changes against the model and ``UPDATES``
     - equal
     - 676, 676 and 676
     - ``measure-gain_rate``
   * - counters against the model
     - all equal
     - 10 of 10 (rate and conservation)
     - ``measure-gain_rate``, ``measure-gain_conservation``
   * - every framed record counted once
     - equal
     - 93,693 = 15,340 + 13,873 + 49,989 + 14,491
     - ``measure-gain_conservation``
   * - ``WINDOWED`` against batches and discarded counts
     - equal
     - 14,491 = 64 x 220 + 411
     - ``measure-gain_conservation``
   * - wait states under full traffic
     - 2
     - 2 to 2 over 19,999 accesses (618 writes, 1,030 refused)
     - ``measure-gain_host``
   * - capture from +10 %
     - within 1 % in at most 30 batches
     - at most 8 batches over 3 seeds (``loop``), at most 9 over 4 channels
       in each of 3 seeds (``drift``)
     - ``measure-gain_loop``, ``measure-gain_drift``
   * - capture from -10 %
     - within 1 % in at most 30 batches
     - 7 batches in each of 3 seeds
     - ``measure-gain_loop``
   * - capture from +12.9 %, inside the capture range
     - within 1 % in at most 30 batches
     - at most 16 batches (15, 14 and 16)
     - ``measure-gain_loop``
   * - ``NO_PEAK`` during the captures
     - never
     - never, in 3 seeds
     - ``measure-gain_loop``
   * - start at +20 %, outside the capture range
     - ``NO_PEAK``, ``LOST``, code held off its limits
     - in each of 3 seeds, guard at batch 32 with the line at +29.8 % to
       +30.7 %, codes 0x803a, 0x803f and 0x803e held, none at a limit
     - ``measure-gain_lost``
   * - worst error over 100 batches of 5 % drift
     - at most 1 %
     - 0.72 % (seed 2, channel 0) over 4 channels in each of 3 seeds
     - ``measure-gain_drift``
   * - rms error over those batches
     - at most 0.5 %
     - 0.339 % (seed 2, channel 0), 0.110 % to 0.154 % on the channels
       that drift down
     - ``measure-gain_drift``
   * - ``NO_PEAK`` during the drift
     - never
     - never, on 4 channels in each of 3 seeds
     - ``measure-gain_drift``

Each closed-loop figure is the worst of three seeds, and of four channels in
each seed for the drift, so it is the worst of a few draws and not a bound.
The channels that drift up show about twice the rms error of those that
drift down, with mean errors of +0.26 % to +0.31 % against +0.02 % to
+0.07 %. This fits a loop that lags the drift by about 0.13 %, which adds
to the +0.16 % lock point on a rising gain and takes from it on a falling
one. This reading rests on the mean errors alone. The captures and a drift
on one channel were also run, from seed 1 only, with an earlier, eight
times flatter curve and ``LOOP_SHIFT`` = 2, with the same outcome.

System test
~~~~~~~~~~~

``slk_tb_gain_system`` joins ``slk_top`` and ``slk_gain_top`` by the
broadcast connection beside a readout with random back-pressure (ready
75 % of clocks, with the sink's long stalls of 16 to 256 clocks), as the
analyzer's system test does. The loop closes through the ADC lanes.
``stim.hex`` holds each lane's baseline and noise, and ``pulse.hex`` the
pulses alone, in quarter steps. In every clock ``slk_tb_gain_system_lanes``
adds each pulse sample times the gain that the channel's present
``gain_code`` gives, through the same curve and without an analog delay, and
rounds the sum to the nearest integer. The discriminator's commands are in
``top_cmds.txt`` and the engine's in ``cmds.txt``.

``python -m slk_model.gain.system case <folder>`` writes the case. Every
channel draws gamma pulses from the reference spectrum, 60 to 100 clocks
apart, with its line 10 % above (even channels) or below (odd channels) the
amplitude that gives ``PEAK``.

``PEAK`` is calibrated on the conditions of the case, because the
discriminator's baseline estimate takes in the slow light of earlier pulses
and so lowers ``TOTAL`` as the rate rises. For a train of 2,000 LSB pulses
the model puts the baseline 2.7 LSB above the lane's level at 117.3 clocks
apart and 4.8 LSB above it at 60 to 100 clocks apart, against -0.15 LSB for
pulses 1,000 clocks apart, which lowers ``TOTAL`` by 0.54 % from the first to
the second. The case generator therefore runs the discriminator's channel model on
one lane of 100,000 clocks with the case's spacing, spectrum and rounding at
the nominal gain, and takes ``PEAK`` as the median of ``TOTAL`` over the
drawn light among the clean pulses of the line (within two line widths).
For seed 1 this gives 24,238 from 565 pulses.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Gates
     - ``pre`` 4, ``short`` 8, ``tail`` 6, ``long`` 32, ``holdoff`` 16,
       ``tail_window`` 0
   * - Pulses
     - 2,000 LSB for the line, 0.66 to 1.25 of it, gamma shape
   * - Length
     - 200,000 clocks
   * - ``BATCH_LOG2``, ``LOOP_GAIN``, ``LOOP_SHIFT``, ``MAX_STEP``
     - 5, 110, 0, 0x1800 (a loop gain of 0.3 per batch)
   * - ``SETTLE``, ``RUN_LIMIT``, ``DEADBAND``
     - 1,024, 32, 0

The test is registered in ``make test`` as ``system_gain`` on the team
simulator and Verilator, seed 1. It passes when the testbench passes and two
checks pass on the run folder.

- ``python -m slk_model.gain.check`` runs the engine's model on the beats the
  engine took and compares its codes, strobes, reads and counters.
- ``python -m slk_model.gain.system_check`` checks the discriminator. Its
  input depends on the live codes, so the lanes write ``lanes.txt`` with
  every change of a lane's code (the line from which it holds and the exact
  bits of its gain) and, at the end, per lane the count of driven lines, the
  sum of the driven words and the sum of each word times its line number
  plus one, both modulo 2^64. The check rebuilds the driven samples from
  ``stim.hex``, ``pulse.hex`` and the log with the lanes' arithmetic, fails
  unless both sums of every lane match, and then runs the discriminator's
  model and checker (``slk_model.check``) with ``top_cmds.txt`` on the
  rebuilt input.

At this rate the readout's long stalls can fill a channel's record queue, so
the discriminator's checker treats the run as stalled. Every record that the
model gives and the readout did not take must then have been dropped behind
a full queue of 8 earlier records of its channel, the next record of the
channel must carry ``AFTER_LOSS``, no other record may carry it, and the
``DROPPED`` reads must agree. Every other field of every record is compared
exactly.

``make measure-gain_system`` prints the final position of every channel's
line from its last code, their average and spread beside the spectrum's lock
point, and the result of the discriminator's check. It requires every
channel to end within 2 % of ``PEAK`` and the discriminator's records to
match.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Target of make
   * - final peak position, every channel from 10 % off
     - within 2 %
     - worst -1.02 % (channel 2), average +0.02 %, 0.57 % rms, 20 to 26
       batches per channel
     - ``measure-gain_system``
   * - model check on the engine's logs
     - no mismatch
     - 0 on the team simulator and Verilator
     - ``make test T=system_gain``
   * - discriminator's records against its model on the driven input
     - no mismatch
     - 0 on both simulators. The team simulator's readout took 38,662 of
       the model's 38,792 records, and the 130 dropped were checked as
       above. Verilator's took all 38,792.
     - ``make test T=system_gain``

The run covers 202,697 clocks and 376 batches on either simulator. The
simulation takes under a minute on either simulator, the engine's check a
few seconds and the discriminator's check about a minute. The spectrum's
lock point is +0.16 %. A batch of 32 records leaves about 0.5 % rms per
channel, so the average of 16 final positions carries a standard error
near 0.14 %. Averaged over the last 60,000 clocks
of the run the positions come to +0.17 % on the team simulator and +0.21 %
on Verilator. Before ``PEAK`` was calibrated at the case's rate it was taken
from fixed 2,000 LSB pulses 117.3 clocks apart (24,332). The line then gave
a ``TOTAL`` 0.40 % below ``PEAK`` in the run (24,235 over 12,468 clean line
records after clock 60,000), so the loop held it 0.40 % high. The final
positions averaged +0.46 % on the team simulator and +0.48 % on Verilator,
and +0.49 % over the last 60,000 clocks on Verilator. A wider loop gain
(150 was tried first) brings the worst channel too close to the target.

Proofs
~~~~~~

The gain engine's record input, tracker and loop are proven together in
``dv/formal/gain/`` at a reduced size: four channels (``NUM_CHANNELS`` = 4
on the tracker and the loop) and the shortest batch of 16 records. Every
datapath width is the delivered one. The record stream is free, and the
registers are replaced by their write rules, so the settings are free but
change only as a host can change them: one write every fourth clock at most,
global settings only while ``ENABLE`` is 0, a channel's settings and its
``CODE`` only while its ``TRACK`` bit is 0, and ``CODE_MIN`` never above
``CODE_MAX``. You run them with ``make formal``, next to the analyzer and
merger proofs.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - What it proves
   * - ``gain_updates``
     - k-induction of depth 16
     - every finished batch whose imbalance exceeds ``DEADBAND``, that the
       run guard does not hold and whose channel keeps tracking to the
       update, gives exactly one update of its own channel with its
       imbalance, and no other update is sent; no update names a channel
       whose ``GUARD`` is set before or after its batch
   * - ``gain_loop``
     - k-induction of depth 16
     - the loop changes an accumulator only for an update whose channel
       tracked from the update to the write, or for a host ``CODE`` write;
       ``UPDATES`` strobes exactly for loop writes that change the code
   * - ``gain_loop_value``
     - k-induction of depth 16
     - each loop write stores the accumulator of the specification's step
       and clamp, and ``LIMIT`` strobes exactly for clamped writes
   * - ``gain_codes``
     - k-induction of depth 16
     - outside a host write an accumulator moves by at most ``MAX_STEP`` and
       never away from [``CODE_MIN``, ``CODE_MAX``]; ``gain_code`` changes
       only with its strobe; channels 4 to 15 keep ``CODE_RESET``
   * - ``gain_records``
     - k-induction of depth 16
     - every selected record is counted exactly once, as a settle skip, out
       of window or windowed
   * - ``gain_cover``
     - cover within 60 clocks
     - an update reaches the loop and changes a code

All six tasks pass in ``make formal`` (15 passed, 0 failed with the analyzer
and merger proofs). ``gain_codes``, ``gain_loop_value`` and ``gain_cover``
take 2 to 5 minutes each on a loaded machine, the others under a minute.
The cover reaches an update in clock 41 and its code change in clock 48.

A batch end is observed where the registers show it: the channel's
``BATCHES`` count steps ``L_COUNT`` clocks after the batch end, ``LAST``
gives its imbalance, and the state of the clock before gives the guard and
run as the batch found them. The induction is closed by invariants on the
tracker's channel counters (batch total equal to the side counts, the total
below the batch size, the imbalance equal to their difference, an empty
batch in a channel that does not track, a run below ``RUN_LIMIT`` while the
guard is clear).

The same properties are concurrent assertions in the checker
``slk_gain_engine_checker``, bound to ``slk_gain_top`` and listed with the
engine's checkers, so every gain testbench run checks them on 16 channels. The
case ``gain_settle_edges`` passes with the checker on both simulators and
both seeds. A copy of the loop whose host writes pulse no strobe fails
``settle_edges`` in the checker, and a copy of the tracker whose firing
batch still sends fails ``run_guard``.

Each proof was shown able to fail by a deliberate test bug applied to a copy
of one unit (``make formal-gain-planted``). Every bug is run as a bounded
check of 56 clocks from reset with ``abc bmc3`` and must give a
counterexample. All eight were caught:

.. list-table::
   :header-rows: 1

   * - Bug
     - Task
     - Result
   * - update sent whatever the live tracking
     - ``gain_updates``
     - counterexample in clock 42
   * - the batch that fires the run guard still sends
     - ``gain_updates``
     - counterexample in clock 42
   * - loop writes an update whose channel stopped in the last clock
     - ``gain_loop``
     - counterexample in clock 48
   * - loop ignores ``POLARITY``
     - ``gain_loop_value``
     - counterexample in clock 48
   * - step not limited to ``MAX_STEP``
     - ``gain_codes``
     - counterexample in clock 48
   * - raising update never clamped
     - ``gain_codes``
     - counterexample in clock 48
   * - host ``CODE`` write without a strobe
     - ``gain_codes``
     - counterexample in clock 2
   * - settle skip also counted out of window
     - ``gain_records``
     - counterexample in clock 15

The proofs say nothing about the record input's window compare and
selection, the registers and their counters, or more than four channels,
which are left to simulation. A batch needs 32 clocks of records, so a
bounded run from reset sees a loop write only from about 50 clocks on; the
tasks are unbounded for that reason.

Icarus
~~~~~~

``make test-gain-icarus`` writes a flat netlist of ``slk_gain_top`` with
Yosys, wraps it in ``slk_tb_gain_netlist`` and runs every case of ``gain.mk``'s list at seed 1 on
Icarus with the model check. Icarus reads no concurrent assertions, so the
monitors and the bound checkers are left out and only the procedural checks
and the model check apply. The runs are outside ``make test``.

Cover points
~~~~~~~~~~~~

``dv/gain/slk_tb_gain_cover.sv`` is bound into ``slk_gain_top`` by
``dv/gain/slk_tb_gain_cover_bind.sv`` in every team simulator and Verilator
run of the engine's cases. It watches the engine's ports and the interfaces
between its units, carries these cover points as ``cover property``
statements, and prints how many were reached at the end of the run (the line
starting with ``[tb] cover gain``). It follows the record framing and the
``TRACK`` bits itself from the ports, so a window edge and a refused write are
judged from the specification. Batch ends are taken from the channel's
``BATCHES`` as the register block sees it, ``L_COUNT`` clocks after the
record, and the result of an update from ``CODE`` and ``AT_LIMIT`` in the
clock *t*\ :sub:`b` + ``L_UPDATE``. The APB and stream cover points that the
engine's testbench shares with the block (``cover_read``, ``cover_write``,
``cover_read_error``, ``cover_write_error``, ``cover_partial_strobe``,
``cover_back_to_back``, ``cover_access_at_clock_zero``,
``cover_beat_at_clock_zero``, ``cover_reset_while_valid``) and those of the
engine's port monitor (``cover_two_strobes``, ``cover_strobes_back_to_back``,
``cover_irq_rise``) must be reached in the engine's runs as well.

   :header-rows: 1

   * - Cover point
     - Event
   * - ``cover_gain_frame_early_last``
     - framing error by ``tlast`` on a first beat, while enabled
   * - ``cover_gain_frame_missing_last``
     - framing error by a second beat without ``tlast``, while enabled
   * - ``cover_gain_frame_resync``
     - the beat with ``tlast`` that ends a resynchronization
   * - ``cover_gain_refused_unmapped``, ``cover_gain_refused_misaligned``
     - a write to an unmapped address, or with ``paddr[1:0]`` other than 0,
       answered with ``pslverr``
   * - ``cover_gain_refused_read_only``
     - a write to ``ID``, ``VERSION``, a counter or a read-only channel word,
       answered with ``pslverr``
   * - ``cover_gain_refused_global``
     - a write of a global setting while ``ENABLE`` is 1, answered with
       ``pslverr``
   * - ``cover_gain_refused_setting``
     - a write of ``PEAK``, ``HALF_WIDTH``, ``CODE_MIN`` or ``CODE_MAX``
       while the channel's ``TRACK`` bit is 1, answered with ``pslverr``
   * - ``cover_gain_refused_code_tracked``
     - a ``CODE`` write while the channel's ``TRACK`` bit is 1, answered with
       ``pslverr``
   * - ``cover_gain_refused_code_limits``
     - a ``CODE`` write outside [``CODE_MIN``, ``CODE_MAX``] with the
       ``TRACK`` bit at 0, answered with ``pslverr``
   * - ``cover_gain_refused_min_above_max``,
       ``cover_gain_refused_max_below_min``
     - a ``CODE_MIN`` or a ``CODE_MAX`` write that would leave ``CODE_MIN``
       above ``CODE_MAX``, answered with ``pslverr``
   * - ``cover_gain_window_left``, ``cover_gain_window_right``
     - a selected record in the left or the right window
   * - ``cover_gain_out_below``, ``cover_gain_out_above``
     - a selected record below *P* - *H* or at or above *P* + *H*
   * - ``cover_gain_edge_below``, ``cover_gain_edge_left_low``,
       ``cover_gain_edge_left_high``, ``cover_gain_edge_right_low``,
       ``cover_gain_edge_right_high``, ``cover_gain_edge_above``
     - a selected record with *H* > 0 and *E* at *P* - *H* - 1, *P* - *H*,
       *P* - 1, *P*, *P* + *H* - 1 or *P* + *H*
   * - ``cover_gain_locked``
     - a batch end that sets ``LOCKED`` with *e* other than 0, so the
       deadband decides it
   * - ``cover_gain_clamp_min``, ``cover_gain_clamp_max``
     - an update clamped to ``CODE_MIN`` or to ``CODE_MAX`` from a code
       inside the limits
   * - ``cover_gain_clamp_held``
     - an update clamped that holds a code outside its limits
   * - ``cover_gain_slew``
     - an update whose step floor(\|\ *e*\ \| *g* / 2\ :sup:`s`) exceeds
       ``MAX_STEP``
   * - ``cover_gain_settle_skip``
     - a selected record counted in ``SETTLE_SKIPS``
   * - ``cover_gain_run_guard``
     - a firing of the run guard, counted in ``LOST_PEAKS``
   * - ``cover_gain_timeout``
     - a timeout of at least one channel, counted in ``TIMEOUTS``
   * - ``cover_gain_update_cancelled``
     - an acting batch whose channel stops tracking in a clock between
       *t*\ :sub:`b` + 1 and *t*\ :sub:`b` + ``L_UPDATE`` - 1
   * - ``cover_gain_consecutive_batch_ends``
     - acting batch ends of two channels two clocks apart
   * - ``cover_gain_strobe_clock_zero``
     - every ``gain_strobe`` bit high in clock 0
   * - ``cover_gain_code_write_strobe``
     - the channel's ``gain_strobe`` in the clock after a host ``CODE``
       write
   * - ``cover_gain_track_at_batch_end``
     - a ``TRACK`` write whose ``pready`` is in the clock of that channel's
       batch end and clears its bit

Coverage
~~~~~~~~

``make coverage`` takes the engine's line, branch and cover point counts from
the Verilator runs of its directed cases in ``make test`` (seeds 1 and 2 of
each) and from the unit tests ``gain_loop`` and ``gain_tracker`` (two seeds
each). The report gives the engine's files (``rtl/slk_gain_*``) on their own
and fails when their line or branch coverage is below 90 %. To check the
engine alone, select its tests:

.. code-block:: sh

   make -j2 coverage T='gain_%'

This run checks only the engine's files, their exclusions and the cover
points of this chapter. Two of the cases were written for coverage alone
(``dv/model/slk_model/gain/cases_cover.py``, registered in
``dv/gain/gain_cover.mk``): ``deadband_edges`` ends batches with \|\ *e*\ \|
at ``DEADBAND`` and at the next even value, with the last record on either
side, for ``DEADBAND`` of 3, 4, 5, 16 and 0xFFFF, and ``run_saturation``
drives two channels through more than 255 acting batches of one sign with
the run guard off, then with ``RUN_LIMIT`` at 255.

The latest ``make coverage`` in ``make ci``, with the engine's 29 directed
cases and its two unit tests, gave these figures for the engine's files.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/slk_gain_counters.sv``
     - 21 of 21
     - 4 of 4
   * - ``rtl/slk_gain_input.sv``
     - 81 of 81
     - 25 of 25
   * - ``rtl/slk_gain_loop.sv``
     - 111 of 111
     - 35 of 35
   * - ``rtl/slk_gain_registers.sv``
     - 237 of 237
     - 109 of 109, 1 excluded
   * - ``rtl/slk_gain_tracker.sv``
     - 79 of 79
     - 12 of 12
   * - ``rtl/slk_gain_tracker_channel.sv``
     - 155 of 155
     - 45 of 45
   * - engine
     - 684 of 684 (100 %), none excluded
     - 230 of 230 (100 %), 1 excluded

All 47 cover points of this chapter were reached (48 counts, because two
monitors have ``cover_back_to_back``). The fewest were
``cover_gain_refused_min_above_max`` (2, one from each seed of
``refused_writes``), ``cover_gain_frame_missing_last`` and
``cover_two_strobes`` (4 each).

The ``else`` arm of the access phase chain in
``rtl/slk_gain_registers.sv`` (the line ``end else if (access_first ||
phase_q != '0) begin``) is excluded in ``dv/coverage/exclusions.txt``, as
the same arm of the analyzer's register block is. The arms above it leave
only clocks with an access and no ``pready``, and in those ``access_first``
holds whenever the phase is 0, so the condition is always true.

Bound checkers
~~~~~~~~~~~~~~

The gain engine has six bound checkers in ``rtl/checkers/``: one each for the
input, tracker, loop and registers, one on the top-level ports, and an
engine-wide checker bound at ``slk_gain_top`` that follows each batch through
the tracker and the loop. The engine's testbench binds three monitors beside
them, the port monitor on ``gain_code``, ``gain_strobe`` and ``irq`` and the
shared APB and stream monitors. Together they hold 116 concurrent assertions.
Their assertions take the sampled ``rst_n`` in the antecedent as described in
the section on the discriminator's bound checkers, so a reset of one clock,
which the case ``reset_mid_access`` applies, fires none of them.

Rows ``f240`` to ``f357`` of ``dv/checkers/firing.tsv`` put one fault into a
copy of the tree for every one of the 116 assertions. Most faults are in the
engine's RTL, and a fault for a testbench monitor is then placed in the RTL
that drives the ports the monitor watches. Several rows share one fault
where two checkers test the same rule, for example ``s_axis_tready`` high in
reset, which the input checker, the top-level checker and the stream monitor
each catch. Each row is judged by its own message only.

Some assertions can only be broken from the testbench side, so their rows
put the fault into a testbench file:

* The channel ranges of the tracker and the loop (f352, f353). The unit
  tests feed their four-channel instances only the channels those have. The
  rows drop that filter, so the small instances get hits and updates of
  channels 4 to 15.
* The checks of the APB master and of the stream source (f346 to f348).
  The rows offer the data of the next beat, which is unknown past the last
  beat of the file, latch the wrong address for the access phase, and raise
  ``penable`` a clock late.
* The slow window of the APB monitor (f349). The gain testbench binds the
  monitor without one, and every access of the engine has two wait states.
  The row binds it with every address in the window.
* A stalled or withdrawn beat and a beat in reset (f350, f351). The engine
  never stalls, and its ``s_axis_tready`` is its reset input, so no single
  fault of the engine or the source gives either one. The rows change what
  the monitor is bound to, ``tready`` low on last beats and ``rst_n`` low
  while a beat is offered.

The unknown-value checks need a run in four states, because the
engine otherwise starts from random two-state values. A test in the table can
carry make variables, and ``gain_<case>_DUT=`` runs that case on the team
simulator without a two-state start. Rows f341 to f345 run ``first_clock``
or ``registers`` so, with a flop left without its reset (the accumulators,
``irq``, ``pready``, the interrupt mask) or ``s_axis_tready`` gated by a
record field that has no reset. Verilator runs in two states, so these rows
and the stream source row f346 cannot fire there.

Each row runs the cheapest test that reaches its situation. The tracker's
and the loop's rows run their unit tests (``gain_tracker``, ``gain_loop``),
which bind only that unit's checker. The other rows run directed cases,
which bind every checker and monitor. The loop's checks of its own inputs
(a code write to a tracked channel, a code write or a limit or setting
change against an update in flight, a second update of a channel in flight,
an imbalance out of range) can only be broken by a fault in the tracker or
the registers, so their rows run a directed case as well. The rows of a
write against an update in flight (f297, f354, f355) run
``refused_writes_in_update``, which places writes of ``LOOP_GAIN``,
``POLARITY``, ``CODE``, ``CODE_MIN`` and ``CODE_MAX`` in every clock of an
update in the loop. The fault of the step product also runs
``uncapped_steps`` (f356, f357), because ``limits_slew`` caps every step and
a wrong product passes it.

Note that a unit test stops after 100 errors of its own reference check. A
fault that the reference sees in every clock can therefore end the run
before a slower assertion fails, so these rows use faults that show up in
few channels or few clocks. The row for ``tracker: RUN of channel %0d above
RUN_LIMIT`` runs ``gain_run_guard`` for this reason, because a run must pass
its limit before the assertion can fail and the unit test stops long before.

The first 101 rows took 87 minutes with two copies at a time on the shared
machine, of which about a quarter of an hour went to the unmutated
baselines of the eight tests. The 17 rows from f341 on and the repointed
f297 were run in three calls with two copies at a time, each row in 64 to
150 seconds for both simulators. You can run rows alone by passing their
ids to ``python3 scripts/mutants.py --table dv/checkers/firing.tsv run
--message``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 15 15

   * - Checker or monitor
     - Assertions
     - Rows
     - Fired on Verilator
     - Fired on the team simulator
   * - ``slk_gain_input_checker``
     - 11
     - 11
     - 11
     - 11
   * - ``slk_gain_tracker_checker``
     - 27
     - 27
     - 27
     - 27
   * - ``slk_gain_loop_checker``
     - 26
     - 27
     - 26
     - 26
   * - ``slk_gain_registers_checker``
     - 13
     - 13
     - 13
     - 13
   * - ``slk_gain_top_checker``
     - 9
     - 9
     - 8
     - 9
   * - ``slk_gain_engine_checker``
     - 10
     - 11
     - 10
     - 10
   * - ``slk_tb_gain_port_monitor``
     - 5
     - 5
     - 4
     - 5
   * - ``slk_tb_apb_monitor`` (gain testbench)
     - 9
     - 9
     - 7
     - 9
   * - ``slk_tb_analyzer_axis_monitor`` (gain testbench)
     - 6
     - 6
     - 4
     - 6
   * - all
     - 116
     - 118
     - 110
     - 116

Every assertion fired on the team simulator. The six below did not fire on
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Assertion
     - Row
     - Result on Verilator
   * - ``top: an output is unknown out of reset``
     - f341
     - Both seeds failed on the checks of clock 0 (accumulators and codes
       not at their reset value), not on this message.
   * - ``gain: gain_code, gain_strobe or irq unknown``
     - f342
     - Passed on both seeds.
   * - ``apb: pready or pslverr unknown``
     - f343
     - Seed 1 passed, and seed 2 failed on the APB master's check of
       ``pready`` in the setup clock, not on this message.
   * - ``apb: read data unknown``
     - f344
     - Both seeds failed on the model check of the first ``CTRL`` read,
       which returned a nonzero mask, not on this message.
   * - ``axis: tready unknown``
     - f345
     - Passed on both seeds.
   * - ``axis: beat unknown``
     - f346
     - Passed on both seeds. The model is run on the beats that the engine
       received, so the shifted data is not a mismatch.

Verilator runs in two states, so no unknown value reaches these checks
there.

Mutants
~~~~~~~

Rows m065 to m094 of ``dv/mutants/mutants.tsv`` are deliberate test bugs in
the gain engine's units: the input, the tracker and its channel, the loop,
the registers and the counters. They were drawn once by
``python3 scripts/mutants.py draw 30 --only`` with those six unit files, 15 on
control lines and 15 on data lines, and the table was committed before the
first run. Each mutant is linted in the engine's own file list, with
``slk_gain_top`` as the top.

Each row names the cheapest test that should catch it, on Verilator. The
tracker and the loop run their unit tests, which compare every clock with a
reference model and carry the units' bound checkers. The input, the
registers and the counters run one directed case of the engine's testbench,
where the model check of the register reads, strobes and ``irq`` decides as
well. A row counts as killed only when its test fails, by the testbench, an
assertion, the cycle limit or the model check. You can run the engine's rows
alone:

.. code-block:: sh

   python3 scripts/mutants.py run m065 m066 --jobs 2

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12

   * - Test
     - Rows
     - Killed
     - Survived
   * - ``gain_tracker``
     - 19
     - 18
     - 1 (waived)
   * - ``gain_loop``
     - 3
     - 3
     - 0
   * - ``gain_registers``
     - 5
     - 5
     - 0
   * - ``gain_first_clock``
     - 1
     - 1
     - 0
   * - ``gain_run_guard``
     - 1
     - 1
     - 0
   * - ``gain_window_edges``
     - 1
     - 1
     - 0

In the first run, 29 of the 30 rows were killed by the tests they were drawn
with. Sixteen of them were stopped by an assertion of a bound checker, eight
by a testbench's own compare and five by the model check of a directed
case (a wrong counter word, a high word of 1 after reset, an
``irq`` pulse that the model does not expect).

Row m071 (``code_channel_delay_q <= '1`` in the tracker, the reset value of
the delayed channel of a host code load) survived ``gain_tracker`` on both
seeds and is waived as equivalent in ``dv/mutants/waivers.tsv``. Each stage
of that delay line is read only together with the same stage of the delayed
write strobe, which reset clears, so the reset value never reaches a
channel. It is the gain engine's only waiver of the two it allows.

With ``--jobs 2`` on the shared machine under a load of about 25, the
baselines of the six tests took 6 minutes of wall time and the 30 rows
took 27 minutes, each row from 65 to 174 seconds including its own
Verilator build.

Cross-talk and veto filter
--------------------------

The filter is verified at the ports of ``slk_filter_top`` by its own
testbench, ``slk_tb_filter_top``, and the transaction-level model in
``slk_model.filter``. Both are written from the filter's interface
specification. For each case the case builder writes the register commands
and the stream beats, each with the earliest clock at which it may go, and runs
the model on a plan of the case to judge every access, so a refused write is
given as ``WE``, a refused read as ``RE`` and the others as ``W`` and ``RL``.
A case also says which of its writes it means to be refused, and the builder
writes no command file when the model judges one of them otherwise. Where a
case draws its timing at random (source gaps or output back-pressure), the
builder plans it four more times with other draws and refuses the case when
any access would be judged differently.

The testbench replays the commands and beats. Its source honours
``s_axis_tready`` and can hold beats back by random gaps, and its sink drives
``m_axis_tready`` at random with long stalls, held low or held high as the
commands say. The testbench logs every beat the filter takes and every beat it
sends, each with its clock, every completed APB access, every change of
``irq`` and every change of either ready. The checker then runs the model on
what the filter received and compares the output records, every read, every
``pslverr``, every ``irq`` change and ``s_axis_tready`` in every clock. A run
passes only when the simulator, the testbench and the checker all pass. The
bound checkers of ``rtl/slk_filter_checkers.f`` are compiled into every team
simulator and Verilator run.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make test``
     - the filter's cases with the other tests
   * - ``make test-filter``
     - every filter case on both simulators and both seeds, with its check
   * - ``make test-filter_<case>``
     - one case on its simulators and seeds, for example
       ``make test-filter_enable_offsets``
   * - ``make check-filter_<case>-<simulator>-<seed>``
     - one run and its check
   * - ``make test-filter-icarus``
     - every case of the default build at seed 1 on Icarus through a
       written-out netlist

The case files are written into ``build/filter/cases/<case>/`` by
``python -m slk_model.filter.cases <case> <folder>``, and
``python -m slk_model.filter.cases list`` names the cases. A run leaves
``run.log``, ``filter_apb.txt``, ``beats_log.txt``, ``out_beats.txt``,
``ready_log.txt``, ``irq.txt``, the checker's log
``slk_model.filter.check.log``, links to the case files and ``result`` in
``build/test/filter_<case>/<simulator>/<seed>/``. The whole set of directed
cases on both simulators took 5.5 processor-minutes from an empty build
folder, the two Verilator builds included.

Model and checker
~~~~~~~~~~~~~~~~~

The model frames the transferred beats by the specification's three states,
judges every record in its arrival clock *a* and every APB access in its
``pready`` clock *p*, in clock order, and applies a write from clock *p* + 1.
A record takes ``ENABLE`` and the settings of clock *a*. The judge keeps the 16
channel deadlines, the veto deadline and the previous enabled key as Python
integers, and judges every enabled record against the state that the earlier
records left before applying its own update. Each count and sticky bit is kept
as the list of its event clocks, so a register read with ``pready`` in clock
*p* holds every event of clock *e* with *e* + ``L_COUNT`` <= *p* - 1. The
output side comes from the log: a record's FIFO entry is freed and
``RECORDS_OUT`` counts in the clock its second output beat was transferred.

.. list-table::
   :header-rows: 1

   * - Check
     - What the checker requires
   * - outputs
     - the records that leave are the records that arrived, in order, less the
       dropped ones, every bit equal but ``CROSSTALK`` and ``VETOED``, which
       the model sets. A record still inside when a reset falls may be
       missing, and no other.
   * - latency
     - every first output beat no earlier than *a* + ``L_FILTER``. When the
       previous record's second beat left by *a* + ``L_FILTER`` - 1, the first
       beat goes in the first clock from *a* + ``L_FILTER`` with
       ``m_axis_tready`` high, and when that is *a* + ``L_FILTER`` and the
       ready is high in the next clock too, the second beat goes then.
   * - input ready
     - ``s_axis_tready`` in every clock as the credit rule gives it, from the
       free FIFO entries and the accepted records not yet stored or dropped at
       the end of the clock before, a held first beat counting one
   * - reads and errors
     - every read value and every ``pslverr``, with the lock of the write
       rules taken from the logged arrival clocks
   * - ``irq``
     - every change, high in each clock after one with a sticky bit and its
       mask bit set
   * - conservation
     - ``RECORDS_IN`` = ``RECORDS_OUT`` + ``DROPPED`` + the records inside, on
       the model's totals at the end of every reset segment, and exactly
       ``RECORDS_IN`` = ``RECORDS_OUT`` + ``DROPPED`` on the counters read at
       the end of every case once the stream has gone quiet
   * - source
     - the beats taken are those of ``beats.txt`` in order, none before its
       clock, and all of them by the end of the run

The checker also prints how often the run reached the events of the cover
list (lines starting with ``check: cover``), counted by the model.

Where the specification leaves a reading open, the model takes the following
one. Each is a question to settle in the specification.

* ``IDLE`` counts a record as inside up to and including the clock of its
  second output beat's transfer, *a* + ``L_JUDGE`` for a dropped record, and
  the clock of the beat that discards a first beat.
* A sticky bit whose clearing write has ``pready`` in *e* + ``L_COUNT`` - 1
  stays set, because the event shows in the clock the write takes effect. A
  write with ``pready`` in *e* + ``L_COUNT`` clears it.
* A ``STATUS`` write clears only the sticky bits in the bytes that ``pstrb``
  enables.
* A record on a veto channel takes part in the order check and becomes the
  previous key, like every enabled record.
* The counters' holding register reads 0 after reset until the first low read.
* Beyond the clocks in the latency row, the output timing under
  back-pressure is not fixed, so the checker requires only order and content
  there.

Testbench modules
~~~~~~~~~~~~~~~~~

The filter's testbench uses the block's sequencer and the companion blocks'
APB master and loggers. It has its own source and sink, because the
companion bench's source fails when ``tready`` falls and the block's sink
fails on time stamps that go back, which an order-error case sends on.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``slk_tb_filter_top``
     - clock, ``slk_filter_top``, cycle limit, progress, error limit of 100,
       end of run and verdict. The run ends once the commands are done, the
       source is empty and ``m_axis_tvalid`` has been low for 17 clocks.
   * - ``slk_tb_sequencer``
     - reads ``cmds.txt``, owns ``rst_n`` and the clock count *t*, gives
       every access 4 clocks and drives the sink's ready percentage from
       ``READY``
   * - ``slk_tb_companion_apb_master``
     - APB transfers that wait for ``pready``, check exactly 2 wait states
       and ``pslverr``, randomize ``pprot`` and write ``filter_apb.txt``
   * - ``slk_tb_filter_source``
     - offers each beat of ``beats.txt`` from its clock on and holds it until
       ``s_axis_tready`` takes it. After each transfer it holds the next beat
       back by 1 to *n* clocks with the probability that ``source.txt``
       gives.
   * - ``slk_tb_filter_sink``
     - ``m_axis_tready`` high with the commanded probability, with stalls of
       16 to 256 clocks between 0 and 100 %, writes ``out_beats.txt`` and
       ``ready_log.txt``, and checks that a stalled beat holds
   * - ``slk_tb_beat_logger``, ``slk_tb_irq_logger``
     - write ``beats_log.txt`` and ``irq.txt``
   * - ``slk_tb_apb_monitor``, ``slk_tb_filter_port_monitor``
     - concurrent assertions and cover points on the ports, bound in by
       ``slk_tb_filter_bind.sv``
   * - ``slk_tb_filter_cover``
     - cover points of the rules, judged from the ports (see `Cover points`_)
   * - ``slk_tb_filter_netlist``
     - ``slk_filter_top`` wrapper around the netlist that Yosys writes for
       Icarus

Files
~~~~~

The clock count *t* is the specification's clock number. It restarts at 0
after every ``RESET``, and every log gets a line ``RESET`` when a commanded
reset starts.

.. list-table::
   :header-rows: 1

   * - File
     - Written by
     - Contents
   * - ``cmds.txt``
     - case builder
     - the block's command language with the filter's addresses
   * - ``beats.txt``
     - case builder
     - ``<t> <tlast> <tdata>`` per beat, the earliest clock of the beat
   * - ``source.txt``
     - case builder
     - ``gaps <percent> <longest>``, the source's random gaps
   * - ``case.json``
     - case builder
     - name, seed, what the case covers, the count width of its build and the
       clocks it marks
   * - ``filter_apb.txt``
     - testbench
     - one line per access, as in the gain engine's ``gain_apb.txt``
   * - ``beats_log.txt``, ``out_beats.txt``
     - testbench
     - ``<t> <tlast> <tdata>`` per beat taken and per beat sent
   * - ``ready_log.txt``
     - testbench
     - ``<t> <s_axis_tready> <m_axis_tready>`` in clock 0, whenever either
       changes, and in the last clock of the run
   * - ``irq.txt``
     - testbench
     - ``<t> <level>`` whenever ``irq`` in clock *t* differs from the clock
       before

A record's arrival clock is the clock of its second beat. With no gaps and
``s_axis_tready`` high, a record placed at clock *a* arrives exactly then,
because ``s_axis_tready`` does not fall with the output ready at one record
every two clocks. A case places a write's ``pready`` in a chosen clock by
starting the write 3 clocks before it.

Checks on every run
~~~~~~~~~~~~~~~~~~~

These checks do not depend on the model. The bus-functional models make them
procedurally, so Icarus makes them too, and the monitors repeat them as
concurrent assertions on the team simulator and Verilator.

.. list-table::
   :header-rows: 1

   * - Interface
     - Check
   * - input files
     - every line of ``cmds.txt``, ``beats.txt`` and ``source.txt`` parses,
       ``END`` is present, and no beats are left in a segment the run never
       reached
   * - APB
     - ``pready`` after exactly 2 wait states, ``pready`` and ``pslverr`` only
       in an access phase and low in reset, ``pslverr`` as ``W``, ``WE`` or
       ``RE`` expects, and known read data
   * - input stream
     - ``s_axis_tready`` low in every clock with ``rst_n`` low and in clock 0,
       known out of reset, no beat taken in reset, and the source's beat held
       while ``s_axis_tready`` is low
   * - output stream
     - ``m_axis_tvalid`` low in reset and in clock 0, a beat held with its
       data and ``m_axis_tlast`` while ``m_axis_tready`` is low,
       ``m_axis_tlast`` on every second beat, and known data in a valid beat
   * - ``irq``
     - low in every clock with ``rst_n`` low, never unknown
   * - whole run
     - the cycle limit (``+max_clocks``) is not reached, fewer than 100
       errors, and every write to the logs succeeded

The reset checks start at the second clock edge after power-up, before which
no flop has seen the reset. In a commanded reset they hold from its first
clock, so the filter must take its outputs low with ``rst_n`` itself.

Cases
~~~~~

Every case below runs in ``make test`` on the team simulator and on Verilator
with seeds 1 and 2. The seeds change the random start state of
``slk_filter_top`` on the team simulator, Verilator's start values, ``pprot``,
the source's gaps and the sink's draws. The case files are the same for every
seed. Every field the filter ignores carries random bits, so the checker sees
that they pass unchanged. Each case ends by letting every record leave and
reading ``STATUS`` and every counter.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Covers
   * - ``filter_registers``
     - every register's reset value with the holding register read first,
       settings written with every bit and read back, partial and zero
       ``pstrb``, actions that would store 3 whole and through the strobes,
       read-only words written with every byte and with none, unmapped and
       misaligned addresses, settings refused while enabled, counter words
       read low then high, high alone and low of one counter before the high
       of another under traffic
   * - ``filter_first_clock``
     - a beat and an APB access in clock 0 after the power-up reset, after a
       commanded reset of 16 clocks, after one of one clock and after one
       that abandons a write
   * - ``filter_window_ends``
     - *T* - *T*\ :sub:`source` equal to the window and one above it for both
       rules, with the reset windows, with wide ones, with deadlines that
       carry out of the low 35 bits, and with both windows at 0xFFFFFFFF just
       below the largest key, records two and four clocks apart
   * - ``filter_window_zero``
     - ``XT_WINDOW`` = 0 and ``VETO_WINDOW`` = 0, so only a record with its
       source's own key is marked
   * - ``filter_key_split``
     - keys whose low 35 bits and high bits compare the other way, for the
       order check and both windows, and keys apart only in
       ``TIMESTAMP_EXT``
   * - ``filter_equal_keys``
     - equal keys in both channel orders and three records with one key: only
       the later record is cross-talk, and an equal key is in order
   * - ``filter_self_neighbor``
     - a channel in its own mask, judged against the deadline of its
       channel's earlier source and never its own update, with drop
   * - ``filter_two_clocks``
     - neighbors two, three and four clocks apart: a deadline set, replaced,
       closed by an order error and opened again by the record two clocks
       before, and a paddle two clocks before a detector record
   * - ``filter_chain_three``
     - a chain through three detectors with tag and with drop, a dropped
       record still opening its window, and chains broken by a gamma and by a
       pile-up flagged middle record
   * - ``filter_both_rules``
     - both rules on one record with each of the nine pairs of actions, and
       each rule alone under each pair
   * - ``filter_veto_flags``
     - a paddle record with each of the 16 flags and with none, under
       ``VETO_FLAG_REJECT`` of 0x0200 (reset), 0x00E9, 0 and 0xFFFF, the
       targets with each flag as well
   * - ``filter_veto_forward``
     - a detector record just before the paddle's is not vetoed and one just
       after is, records of veto channels pass unchanged and are neither
       sources nor targets, a paddle with channel fault opens nothing, and a
       second veto channel replaces the deadline
   * - ``filter_order_errors``
     - an order error on a source, on a plain record and on a paddle record,
       out-of-order records while disabled and the first after ``ENABLE``,
       ``ORDER_ERROR`` with ``irq``, cleared through the byte strobes, with
       the mask set after the bit, and cleared in the clock its event shows
       and in the clock after
   * - ``filter_framing``
     - ``tlast`` on a first beat, a second beat without ``tlast`` with its
       resync beats, a stray ``tlast`` between records, disabled and
       enabled, ``FRAME_ERROR`` with ``irq``, ``IDLE`` while a first beat is
       held, and the sticky bit cleared in the clock a new error shows and in
       the clock after
   * - ``filter_enable_offsets``
     - ``ENABLE`` cleared and set with the ``CTRL`` write's ``pready`` at
       every clock from 3 before to 5 after a cross-talk record's arrival,
       with tag and with drop, and the counters read after each group
   * - ``filter_refused_settings``
     - every setting refused while enabled, settings writes with ``pready``
       from *a* + 4 to *a* + 7 after ``ENABLE`` is cleared in an enabled
       record's arrival clock, a second enabled record extending the lock,
       and writes taken while only disabled records are in the judge
   * - ``filter_output_hold``
     - ``m_axis_tready`` held low for 100,000 clocks with 48 records offered
       back to back, ``IDLE`` and the counters read while held, then 200
       records back to back at 50 % ready with stalls
   * - ``filter_reset_mid_traffic``
     - resets of 16 clocks and of one with records in the FIFO, in the judge
       and waiting at the input, and of two clocks with a first beat held,
       followed by a lone ``tlast`` beat in clock 0
   * - ``filter_all_masks``
     - each of the 256 source and target channel pairs under random masks on
       all 16 channels, with one mask full and one empty, and every channel's
       counts read
   * - ``filter_saturation``
     - a build with 4-bit per-channel counts (``SLK_TB_CHANNEL_COUNT_W``):
       the ``CROSSTALK`` and ``VETOED`` counts of two channels stop at 15,
       read before and after, while the global counts go on
   * - ``filter_random``
     - six phases of random settings, masks and actions, 1,800 records with
       random channels, classes and flags, clustered keys, order errors and
       framing errors, settings refused while enabled, with 30 % source gaps
       of up to 6 clocks and the output ready 60 % of clocks with stalls

Measurement runs
~~~~~~~~~~~~~~~~

``make measure-filter`` runs four filter-only streams and one system stream on the
team simulator, checks each run against the filter model (and the system run
against the analyzer model too), and then prints every figure of the filter's
plan with PASS or MISS. A figure that misses its target, a run that fails its
model check, or a log that can't be read fails its make target. Each figure has
a target of its own, listed in the tables below, and ``make measure`` includes
them all.

Stimulus
^^^^^^^^

The generator (``python -m slk_model.filter.generator``) draws a 4 x 4 array of
detectors with edge neighbors. Every detector sees 100 kcps of independent
neutrons and 300 kcps of gammas. Fission chains arrive at 40 kHz with the
Cf-252 multiplicity distribution, each neutron detected with probability 0.3
in a random detector after an exponential delay of 20 ns. Every detected
neutron, cross-talk included, is followed with probability 10 % by a neutron
in a random neighbor, 3 to 20 ns later. A veto paddle on channel 15 sees muons
at 2 kcps, each followed by a Poisson burst (mean 3) of neutrons in other
detectors within 1 us. Muon records carry flag sets from a fixed cycle of 20:
6 clean, 11 clipped, saturated or piled up, and 3 with ``CHANNEL_FAULT``, two of
which also carry other flags. A stream can hold several segments, each starting at a
lower time than the one before, as after a sync load.

Flags follow from the pulses of each channel under the discriminator's
measurement configuration (``PRE`` 8, ``LONG`` 200, ``HOLDOFF`` 16 and
``TAIL_WINDOW`` 200 samples):

* a pulse within the hold-off after a trigger makes no record;
* ``PILEUP`` is set on every record whose gate holds a pile-up mark, and a
  pulse marks pile-up when it rises within 36 samples of the pulse before it;
* ``SECOND_TRIGGER`` is set when another trigger lies in the gate, and ``RIDING``
  when the previous trigger is at most 200 samples earlier;
* ``BAD_SAMPLE`` is set when a pulse above full scale lies in the gate (1 % of
  amplitudes come from a high tail, so about 0.8 % of records are clipped).

One detector pulse can't saturate an integral under that configuration, so
``SAT_TAIL`` and ``SAT_TOTAL`` are put on 0.05 % of detector pulses at a chosen
rate. In the streams about 5 % of detector records carry ``PILEUP``, 14 %
``SECOND_TRIGGER`` and 14 % ``RIDING``. Only ``PILEUP`` of the three is in the
default ``SOURCE_FLAG_REJECT``, so about 6 % of neutron records fail to open a
window because of a flag. Every record's origin (independent, fission-chain
sibling, cross-talk with its source, muon, burst with its muon) is written to
``origins.txt`` beside the case.

Runs
^^^^

.. list-table::
   :header-rows: 1

   * - Run
     - Stream
     - Pace
     - Output ready
     - Actions (cross-talk, veto)
   * - ``line``
     - 26.5 ms in two segments (21 ms, then 5.5 ms after a jump back), 162,198 records
     - one record every 2 clocks
     - high
     - tag, tag
   * - ``pace4``
     - 0.5 ms, 3,100 records
     - one record every 4 clocks
     - high
     - tag, tag
   * - ``random``
     - 0.5 ms, 3,100 records
     - offered every 2 clocks
     - random at 50 %, with the sink's long stalls
     - drop, tag
   * - ``stall``
     - 0.25 ms, 1,517 records
     - offered every 2 clocks
     - low for 100,000 clocks from the 1,000th clock of the stream
     - drop, drop
   * - ``system``
     - 3 ms without a paddle, 19,866 records
     - time stamps sped up 8 times, 14.0 Mcps of neutrons
     - random at 50 %, with the sink's long stalls
     - drop, off

Every filter run uses ``XT_WINDOW`` = 960 (30 ns), ``VETO_WINDOW`` = 38,400
(1.2 us), the reset class and flag masks, ``VETO_CHANNELS`` = channel 15 and the
``NEIGHBORS`` masks of the whole 4 x 4 array. The paddle sits in the place of
detector 15, so its records, 30 % of which are of neutron class, would open
windows on channels 11 and 14 if the filter took a veto channel as a source.
The ``line`` segment starts 5,000,000 samples below 2^48, so its keys carry into
``TIMESTAMP_EXT`` in mid-stream. Reads of counters, per-channel counts,
``NEIGHBORS`` and ``STATUS``, and a refused write of ``XT_WINDOW``, are placed every
5,000 clocks during traffic.

The system run joins the filter to the multiplicity analyzer by the broadcast
connection of their specifications. The analyzer selects neutrons with
``PREDELAY`` = 1 sample, ``GATE`` = 32 samples and ``LONG_DELAY`` = 512 samples, and
runs one cycle over the whole stream. Records are paced no faster than the
analyzer's sustained 16 Mcps of events.

Record counts
^^^^^^^^^^^^^

The statistical figures compare a count with its prediction, so the width of the
3-sigma band sets the stream length.

* Cross-talk: about 38,000 independent neutron records at a window coverage of
  about 0.9 % give some 340 accidental marks. The 3-sigma band is then about
  16 % of the prediction, which resolves a window wrong by about 5 ns of its
  30 ns.
* Veto: the same 26.5 ms hold about 156,000 independent records and 48 muons
  that open the window, so some 340 records fall in veto windows, again a band
  of about 16 %.
* System: cross-talk adds about 0.1 doubles for every counted trigger, and the
  spread of a difference of two streams is about 0.8 times the root of the
  trigger count. About 5,000 triggers put the excess without the filter near
  9 standard deviations, well clear of the target's 5.

Results
^^^^^^^

The latest ``make measure-filter`` gave these figures, all within their targets.

.. list-table::
   :header-rows: 1

   * - Figure
     - Condition
     - Result
     - Target
     - Make target
   * - ``s_axis_tready`` at line rate
     - ``line``, both rules on, output ready
     - never low over 162,198 records
     - never falls
     - ``make measure-filter_rate``
   * - Latency at line rate
     - ``line``
     - 6 clocks for all 162,198 records
     - ``L_FILTER`` (6) for every record
     - ``make measure-filter_rate``
   * - ``s_axis_tready`` at the discriminator's pace
     - ``pace4``, both rules on, output ready
     - never low over 3,100 records
     - never falls
     - ``make measure-filter_rate``
   * - Latency at the discriminator's pace
     - ``pace4``
     - 6 clocks for all 3,100 records
     - ``L_FILTER`` (6) for every record
     - ``make measure-filter_rate``
   * - Records lost, repeated or reordered, random output ready
     - ``random``
     - 3,100 in, 3,023 out, 77 removed by the rules, none lost, repeated or reordered
     - none
     - ``make measure-filter_rate``
   * - Records lost, repeated or reordered, output stalled
     - ``stall``
     - 1,517 in, 1,476 out, 41 removed, none lost, repeated or reordered, stall of 100,000 clocks
     - none
     - ``make measure-filter_rate``
   * - Conservation
     - every run, last counter reads
     - ``RECORDS_IN`` = ``RECORDS_OUT`` + ``DROPPED`` in all five runs, equal to the records sent and received
     - exact
     - every ``make measure-filter_*``
   * - Injected cross-talk marked
     - ``line``, the source qualifies
     - 3,753 of 3,753
     - all
     - ``make measure-filter_crosstalk``
   * - Accidental marks on independent neutrons
     - ``line``
     - 330 of 38,234 (0.863 %) against 336.3 (0.879 %), -0.34 standard deviations
     - within 3
     - ``make measure-filter_crosstalk``
   * - Burst records vetoed
     - ``line``, muon without ``CHANNEL_FAULT``
     - 149 of 149
     - all
     - ``make measure-filter_veto``
   * - Vetoed independent records
     - ``line``
     - 332 of 156,313 (0.212 %) against 339.4 (0.217 %), -0.40 standard deviations
     - within 3
     - ``make measure-filter_veto``
   * - APB wait states under full traffic
     - ``line``, 455 accesses during the stream, 65 of them refused
     - 2 on every access
     - at most the specification's 2
     - ``make measure-filter_host``
   * - Analyzer against its model on the filter's output
     - ``system``
     - 0 mismatches
     - exact
     - ``make measure-filter_system``
   * - Doubles with cross-talk, filtered, against the source without it
     - ``system``, 4,766 counted triggers
     - 53 against 17, +0.75 standard deviations
     - within 3
     - ``make measure-filter_system``
   * - Doubles without the filter against the source without cross-talk
     - ``system``
     - 544 against 17, +8.64 standard deviations
     - more than 5
     - ``make measure-filter_system``

The cross-talk run also found 700 injected cross-talk records whose source
carries a reject flag, is not of neutron class or made no record. Three of
them were marked by another source. Of the 1,209 fission-chain records, 71
were marked, and these marks are checked against the model only. Among the 55
muons, 31 were clipped, saturated or piled up without a fault and 7 carried
``CHANNEL_FAULT``.
The 18 burst records of the faulted muons were not vetoed.

How the predictions are formed
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The accidental share of marks for a channel is the share of that channel's
live time that the windows of its neighbors' sources cover, taken from the
generated stream. Live time leaves out the hold-off after each of the channel's
own records, because no record can start there. The share of plain time would
overstate the marks by several percent, because the windows of cross-talk sit
close to those hold-offs. Sibling records are left out of this count.

The vetoed share is 1 - exp(-R W) for each segment, where R is the rate of the
muons in the stream that open the window and W is ``VETO_WINDOW``. The share
that the windows really cover is printed beside it as a cross-check.

In the system run the filtered figure is the analyzer's own ``SUM_RA`` -
``SUM_A``, which must equal the count from the gate definitions over the records
it took. The two reference figures are counted in the same way from the
generator's stream with cross-talk and no filter, and from the same source
generated without cross-talk and filtered by the filter model. The standard
deviation of each figure comes from 50 batches of counted triggers, and a
difference uses the root of the sum of squares.

Processor time
^^^^^^^^^^^^^^

``make -j2 measure-filter`` took 2 minutes 6 seconds of processor time, of which
about 23 seconds is make reading the Makefile. The ``line`` case takes about 12
seconds to write, 7 seconds to simulate, 11 seconds to check and about 6 seconds
for each of its four figures. The system case takes about 11 seconds to write.
``make test`` also runs the system testbench on Verilator, which took about
2 minutes 40 seconds of processor time with its build and make's reading of the
Makefile.

Limits
^^^^^^

* The paddle takes the place of detector 15 in the filter-only runs, so the
  cross-talk figure is measured over 15 detectors, not 16.
* Over 140 short streams the accidental-mark figure of an ideal filter came out
  0.2 standard deviations low on average, about 2.5 % of the prediction, with
  the cause not found. In the ``line`` run this is about half a standard
  deviation.
* The filtered system doubles exceed the reference by the cross-talk of sources
  that carry ``PILEUP``, which the rules keep. The standard deviation treats the
  two streams as independent, although they share most records, so the band is
  wider than the spread between them.
* The reference doubles of the system figures come from the models, not from
  further runs of the RTL.
* The ``stall`` run holds no muon, so its veto drop action removes nothing.

Proofs
~~~~~~

The filter's record path is proven in ``dv/formal/filter/`` with the record
input and the output unit built as delivered, except that the output FIFO
holds 3 records (``FIFO_DEPTH`` = 3) instead of 8. The judge cannot be built
for fewer than 16 channels, so the record path runs a stand-in for it: three
flop stages that carry each record from the record port to the verdict, with
the verdict's drop and tag bits free. A separate task proves that the real
judge, with all 16 channels and every input free, gives its verdicts with
exactly that timing and carries each record unchanged. No property of the
record path depends on what the verdict says, so the stand-in hides nothing.
Reset is applied in the first clock and can come again in any clock.
``ENABLE``, ``m_axis_tready`` and the input beats are free. You run the
proofs with ``make formal``, next to the other blocks' proofs.

The harness tells records apart by two fields of the input beats, which the
filter never reads: the low 4 bits of each beat carry the number of records
framed since reset, and bit 4 marks one record, chosen freely, which the
harness follows bit by bit to its output.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - What it proves
   * - ``filter_path``
     - k-induction of depth 1
     - every framed record reaches its verdict once and in order, every kept
       record leaves once and in order as its two beats with ``TLAST`` on the
       second, no beat leaves without a kept record, and the followed record
       leaves with every bit as it came in and its flags as the verdict asked
   * - ``filter_credit``
     - k-induction of depth 1
     - ``s_axis_tready`` follows the credit rule exactly, accepted records
       never exceed the FIFO, and whole records always leave one entry free
   * - ``filter_master``
     - k-induction of depth 1
     - ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast`` hold while
       ``m_axis_tready`` is low
   * - ``filter_progress``
     - unbounded, by ``abc pdr``
     - a record that arrives in clock *a* with ``m_axis_tready`` high from
       *a* on has left, or been dropped, by *a* + 7
   * - ``filter_judge``
     - k-induction of depth 5
     - the judge gives one verdict ``L_JUDGE`` - 1 clocks after each record
       on its record port, with the record unchanged, and drop, tags and count
       strobes only with a verdict
   * - ``filter_cover``
     - cover within 24 clocks
     - the input stalled behind a held first beat with 2 records stored, a
       record leaving 7 clocks after its arrival, a followed record dropped,
       a store and a departure in one clock

All six tasks pass. On a quiet machine they take 36 s of processor time
together and 19 s of wall time with two at a time (engines: path 5 s,
credit 4 s, master 6 s, progress 7 s, judge 1 s, cover 5 s); on the loaded
machine about 80 s and 4 minutes. The cover reaches its points in clocks 7
to 10.

The progress bound is tight. With a bound of 6 the same task finds a
counterexample. For a FIFO of *D* records the bound is
max(``L_FILTER``, 2(*D* - 2)) + 1 clocks: a record completes only while the
FIFO keeps a spare entry, so at most *D* - 2 other records are ahead of it.
For the delivered depth of 8 this is 13 clocks, which ``abc pdr`` proved
outside CI in 70 s with ``FIFO_DEPTH`` = 8, and a bound of 12 fails there
in clock 31.

The proof showed that the FIFO never holds 8 whole records: a record's
second beat is taken only while an entry is free beyond it, as the
specification's credit rule says, so one entry is always free once the
input stalls. This is the specification's stated behaviour (a stalled output
leaves ``FILTER_FIFO_DEPTH`` - 1 records stored), and ``filter_credit``
proves it.

The same properties are concurrent assertions of the filter's bound
checkers, so every filter run checks them with the delivered FIFO:

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - records once and in order
     - input: "record valid differs from the reference", "record is not its two beats"; judge: "verdict valid %0d, expected %0d", "verdict carries another record ..."; output: "beat does not match the oldest stored record", "beat sent with no record stored", "TLAST on the wrong beat of a record"; top: "more records out and dropped than in", "idle parts all clear with records inside"
   * - credit and no overflow
     - output: "credit ready differs from the credit rule", "stored and pending records exceed the FIFO", "first beat taken with no FIFO entry left for its record", "record stored into a full FIFO"; output: "every FIFO entry holds a record, with none left for a held first beat"
   * - master holds under stall
     - output: "TVALID, TDATA or TLAST changed while TREADY was low"; port monitor: "output beat changed or withdrawn before the handshake"
   * - progress within a bound
     - output: "record not gone %0d clocks after its arrival with TREADY high"
   * - judge timing
     - judge: "verdict valid ...", "verdict carries another record ...", "drop or tag without a verdict", "DROPPED strobe %0d for drop %0d", "strobe without the verdict of an enabled record"


The progress bound and the spare-entry assertion have the firing rows f530
and f531, on ``filter_output_hold``.

Each proof was shown able to fail by a deliberate test bug applied to a copy
of one unit (``make formal-filter-planted``). Every bug runs its task as a
bounded check of 24 clocks from reset with ``abc bmc3``, without the
invariants, and must give a counterexample. All ten were caught, in 40 s on
a quiet machine:

.. list-table::
   :header-rows: 1

   * - Bug
     - Task
     - Result
   * - a ``TLAST`` beat in resync completes a record
     - ``filter_path``
     - counterexample in clock 5
   * - a dropped record is stored
     - ``filter_path``
     - counterexample in clock 9
   * - the head entry is sent again instead of the next
     - ``filter_path``
     - counterexample in clock 11
   * - the ``CROSSTALK`` tag lands on the ``VETOED`` bit
     - ``filter_path``
     - counterexample in clock 9
   * - the credit keeps no spare entry
     - ``filter_credit``
     - counterexample in clock 7
   * - a held first beat is not counted as pending
     - ``filter_credit``
     - counterexample in clock 4
   * - the master loads a new beat whatever ``m_axis_tready``
     - ``filter_master``
     - counterexample in clock 10
   * - the master waits a clock between records
     - ``filter_progress``
     - counterexample in clock 13
   * - a record that arrived with ``ENABLE`` at 0 gets no verdict
     - ``filter_judge``
     - counterexample in clock 4
   * - the verdict carries the record one stage behind
     - ``filter_judge``
     - counterexample in clock 4

The proofs say nothing about the judge's rules (windows, neighbor masks,
veto, order errors, actions), the registers, the counters or the interrupt,
which are left to simulation and the model. The record path is proven at a
depth of 3 records, not 8.

Checker firing
~~~~~~~~~~~~~~

Rows ``f370`` to ``f529`` of ``dv/checkers/firing.tsv`` put one fault into a copy of the tree for
the filter's checkers and for the two monitors of its testbench: 23 rows for
``slk_filter_input_checker``, 38 for ``slk_filter_judge_checker``, 24 for
``slk_filter_output_checker``, 35 for ``slk_filter_registers_checker``, 24
for ``slk_filter_top_checker``, 8 for ``slk_tb_filter_port_monitor`` and 8
for ``slk_tb_apb_monitor``. Most faults are in the filter's RTL. Several
rows share a fault where two checkers test one rule, such as
``s_axis_tready`` high in reset, which the input checker, the top-level
checker and the port monitor each catch. The master-side checks of the APB
monitor and the registers checker, and the input-stability check of the port
monitor, put the fault into the testbench's APB master or stream source.

Two assertions have no row:

* ``filter: input beat transferred while rst_n is low``. The stream source
  offers no beat in reset and the filter's ``s_axis_tready`` is gated by
  ``rst_n``, so only two faults together (one in the source, one in the
  filter) can transfer a beat in reset.
* ``apb: pready not in the fifth access clock``. The filter's testbench
  binds the APB monitor without a slow address range, and every filter
  access has two wait states.

The unknown-value checks run their case on the team simulator in four states
(``filter_<case>_DUT=``), with a flop left without its reset, or a value
forced unknown. Verilator runs in two states, so these rows cannot fire there.

Each row runs the cheapest directed case that reaches its situation:
``first_clock`` for reset and clock 0, ``registers`` and
``refused_settings`` for the APB rules, ``framing``, ``order_errors``,
``equal_keys`` and ``enable_offsets`` for their events, ``output_hold`` for
anything that needs the output stalled, and ``both_rules`` for the rest.

Each row runs on both simulators, two seeds each, in its own copy of the
tree. The 160 rows and 26 baselines took about 40 minutes with two copies at a time.

.. list-table::
   :header-rows: 1

   * - Checker or monitor
     - Assertions
     - Rows
     - Fired on Verilator
     - Fired on the team simulator
   * - ``slk_filter_input_checker``
     - 23
     - 23
     - 20
     - 23
   * - ``slk_filter_judge_checker``
     - 38
     - 38
     - 31
     - 38
   * - ``slk_filter_output_checker``
     - 24
     - 24
     - 22
     - 24
   * - ``slk_filter_registers_checker``
     - 35
     - 35
     - 29
     - 35
   * - ``slk_filter_top_checker``
     - 24
     - 24
     - 20
     - 24
   * - ``slk_tb_filter_port_monitor``
     - 9
     - 8
     - 6
     - 8
   * - ``slk_tb_apb_monitor`` (filter binding)
     - 9
     - 8
     - 6
     - 8

Every row fires its own message on the team simulator. The 26 rows that do
not fire on Verilator are all unknown-value checks (f390 to f392, f415,
f416, f428 to f431, f472 to f478, f508 to f513, f517, f520, f526, f527),
which only a four-state run can break.

Three first faults, in five rows, were equivalent in the testbench and were replaced (the
table holds the replacements): the record fields taken from the beat being
received instead of the held record (every field lies in the first beat,
which is still held then), and the verdict's record and channel taken one
stage early (the input holds its record until the next arrival, two clocks
on at the soonest). The formal judge task catches the stage-early record
because its record port is free in every clock. Three rows needed another
case than the first one chosen: ``order_errors`` has no order error on a
target with an open neighbor deadline, and ``enable_offsets`` no first
record after ``ENABLE`` inside an open veto window, while ``two_clocks`` has
both; ``refused_settings`` cannot change a setting under an enabled record
with a fault of the lock alone, because an APB write takes longer than the
judge, so those rows use a setting that flips with ``status.holding``.

Icarus
~~~~~~

``make test-filter-icarus`` writes a flat netlist of ``slk_filter_top`` with
Yosys, wraps it in ``slk_tb_filter_netlist`` and runs every case of the
default build at seed 1 on Icarus with the model check. Icarus reads no
concurrent assertions, so the monitors, the cover module and the bound
checkers are left out and only the procedural checks and the model check
apply. The runs are outside ``make test``. The narrow-count case runs only on
the other two simulators, and the wrapper stops a run that asks for another
count width.

Cover points
~~~~~~~~~~~~

``dv/filter/slk_tb_filter_cover.sv`` is bound into ``slk_tb_filter_top`` in
every team simulator and Verilator run. It follows the framing, the
registers and the rules from the ports as the specification gives them, so
a window end or a refused write is judged from the specification and not
from the design. It carries these cover points as ``cover property``
statements and prints their counts at the end of the run (lines starting with
``[tb] cover filter rules``). The port monitor carries the stream cover
points (``[tb] cover filter ports``). The APB cover points of the block's
monitor (``cover_read``, ``cover_write``, ``cover_read_error``,
``cover_write_error``, ``cover_partial_strobe``, ``cover_back_to_back``,
``cover_access_at_clock_zero``) must be reached in the filter's runs as well.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Reached by
   * - ``cover_crosstalk_window_end``, ``cover_veto_window_end``
     - an enabled record with *T* equal to an open deadline of its neighbors
       or to the veto deadline
     - ``filter_window_ends``, ``filter_window_zero``, ``filter_key_split``,
       ``filter_veto_flags``
   * - ``cover_crosstalk_beyond_end``, ``cover_veto_beyond_end``
     - *T* one above such a deadline, and the record not marked by that rule
     - the same cases
   * - ``cover_both_rules``
     - a record that is both cross-talk and vetoed
     - ``filter_both_rules``, ``filter_window_zero``, ``filter_random``
   * - ``cover_actions_off_off``, ``cover_actions_off_tag``,
       ``cover_actions_off_drop``, ``cover_actions_tag_off``,
       ``cover_actions_tag_tag``, ``cover_actions_tag_drop``,
       ``cover_actions_drop_off``, ``cover_actions_drop_tag``,
       ``cover_actions_drop_drop``
     - both rules on one record under each pair of ``XT_ACTION`` and
       ``VETO_ACTION``
     - ``filter_both_rules``
   * - ``cover_order_error``, ``cover_order_error_source``,
       ``cover_order_error_veto``
     - an order error, on a record that is a source, on a paddle record that
       opens the veto window
     - ``filter_order_errors``, ``filter_random``, and the first two also
       ``filter_two_clocks`` and ``filter_key_split``
   * - ``cover_equal_keys``
     - a cross-talk record with the previous record's key
     - ``filter_equal_keys``
   * - ``cover_self_neighbor``
     - a record marked by its own channel's deadline
     - ``filter_self_neighbor``
   * - ``cover_neighbor_two_clocks``
     - a record marked by a deadline that a source two clocks before opened
     - ``filter_two_clocks``, ``filter_both_rules``, ``filter_all_masks``
   * - ``cover_chain_three``
     - a record marked by a deadline that a marked record opened
     - ``filter_chain_three``
   * - ``cover_frame_early_last``, ``cover_frame_missing_last``,
       ``cover_frame_stray_between``
     - ``tlast`` on a first beat, a second beat without ``tlast``, and
       ``tlast`` on the beat after a complete record
     - ``filter_framing``, ``filter_reset_mid_traffic``, ``filter_random``
   * - ``cover_enable_cleared_in_judge``, ``cover_enable_set_in_judge``
     - a ``CTRL`` write that changes ``ENABLE`` from a clock in which a record
       (an enabled one, for clearing) is in the judge
     - ``filter_enable_offsets``, ``filter_refused_settings``
   * - ``cover_refused_in_judge``
     - a settings write refused while ``ENABLE`` is 0 and an enabled record
       is in the judge
     - ``filter_refused_settings``
   * - ``cover_channel_saturated``
     - a cross-talk count past the largest value of its channel count
     - ``filter_saturation``
   * - ``cover_credit_limit``
     - ``s_axis_tvalid`` high and ``s_axis_tready`` low while an output beat
       waits, the credit at its limit
     - ``filter_output_hold``, ``filter_reset_mid_traffic``,
       ``filter_random``
   * - ``cover_input_stalled``, ``cover_input_stalled_long``
     - an input beat held by ``s_axis_tready``, for one clock and for 64
     - ``filter_output_hold``
   * - ``cover_output_held_long``
     - an output beat held for 1,000 clocks
     - ``filter_output_hold``
   * - ``cover_output_back_to_back``
     - a record's first output beat in the clock after the previous one's
       second
     - most cases
   * - ``cover_input_at_clock_zero``, ``cover_reset_with_output``
     - a beat offered in clock 0, and a reset falling while an output beat is
       offered
     - ``filter_first_clock``, ``filter_reset_mid_traffic``

Every cover point above was reached in the Verilator runs of the directed
cases. The Verilator coverage data of these runs is not yet merged by
``make coverage``, so the filter's line and branch coverage is not measured.

Not covered here
~~~~~~~~~~~~~~~~

The counters are not run past 2\ :sup:`32` events, so their carry into the
high word is seen only through the holding register's reads of 0. A reset in
the middle of an APB access is taken from ``filter_first_clock`` alone, with
one write. The rate, cross-talk, veto and system targets are measured by the
filter's measurement cases, not by these.

Known issues in detail
----------------------

The README lists each known issue in one line. This section gives the detail.

* Synthesis of the discriminator meets the clock only by the synthesis tool's
  estimate after repair (4 ps to spare). Its report on ideal clocks before
  buffering and sizing shows five paths short: the gate-sum product (143 ps),
  the ratio multiply (134 ps), the integrator's prefix-sum enable (115 ps),
  the CFD product behind the applied select (102 ps) and the merger's release
  compare against the time base (84 ps). The same five units were short, in a
  different order, before the last change to the register unit, which touched
  none of them. No timing exception was added, and the whole discriminator's
  routed layout meets setup by 93.7 ps and hold by 7.4 ps, as does every
  unit's at both corners.

* The macros of the merger, of the analyzer and of the whole discriminator
  are placed by a script, because the macro placer's own choice did not route:
  it set register files flipped, inside the core or off the M4 track grid, and
  the router left violations around their pins (294 at the whole
  discriminator). The register block is laid out alone at 8 channels (40,943
  cells after synthesis and 48,168 after layout); at 16 channels it is laid
  out only within the whole discriminator.

* Icarus cannot read interface ports, so the Icarus runs go through a netlist
  that Yosys writes from the RTL, without the bound checkers. Icarus simulates
  it at 50 to 60 clocks a second, so a directed case of the discriminator
  takes from 2 minutes to about an hour there. These runs stay outside ``make
  ci``, which runs only the ``registers`` case on Icarus.

* The unbounded proof of the merger's order and conservation runs at four
  channels with queues of four records and a 6-bit time base, and the proof of
  per-channel order and ``AFTER_LOSS`` is bounded at 16 clocks. The analyzer's
  proofs run with a history of 4 entries and 8 histogram bins of 4 bits. They
  show that nothing is lost or duplicated, not that every event is eventually
  taken, and they leave out the input unit, the registers and the clear sweep.

* A 60 LSB pulse 9 samples ahead of a 600 LSB pulse is left unflagged in one
  case in four. The model does the same, so this is a limit of the pile-up
  rule, not an RTL fault. At 12 and 15 samples every case is flagged.

* A warm-up seed takes the first evaluated sample, pulse or not. A pulse there
  leaves the baseline off until the excursion re-seed (32,768 clocks at the
  default excursion time). This holds after a reset and after a channel is
  switched on.

* After a channel is switched on its noise estimate restarts from 0, so the
  first events after the warm-up can carry ``PILEUP`` from marks made against
  a small hysteresis.

* The discriminator's checker compares some timing-dependent outcomes by
  invariants or within a window of clocks: an ``APPLY`` copy that waits behind
  held events, the clock of a loss to a full event queue, and the side of a
  ``SWAP`` on which an event falls. The analyzer's checker does the same for
  the length of draining, for live histogram reads, for the clock in which
  ``RUN_CLOCKS`` and ``LOST`` follow their events (0 to 24 clocks), and for
  which events a full history drops (checked by conservation only).

* No analyzer, gain engine or filter case reaches a nonzero high word of a
  64-bit counter at the top level. The carry is shown in the analyzer's counter bank
  unit test, and for the gain engine's bank only in a smoke run that forced
  the counter's flops, which is not part of the tests. Saturated bins and
  ``SATURATED`` with its interrupt are reached at the analyzer's top level on
  a build with 4-bit bins (``analyzer_saturation``), not on the delivered
  32-bit build.

* Five mutants (m004, m034, m060, m071, m106) are waived as equivalent by
  reasoning written in ``dv/mutants/waivers.tsv``, not by an equivalence tool. Mutant
  m039 is killed only by the counter bank's unit test, because the register
  block never selects a counter index past the last one.

* ``make checker-firing`` fails (it stays outside ``make ci``). Every row of
  the discriminator was run again on the current checkers: 109 of its 123
  assertions with a row fired on Verilator and 112 on the team simulator. Eight
  rows (f002, f003, f004, f006, f011, f012, f044, f108) report ``line gone``
  because the RTL changed under them, f007 now fails without its message on
  both simulators because its fault changes the register its rewritten
  assertion watches, and f016 now survives on both simulators with the cause
  not found. The analyzer's rows (f122 to f239, f359 to f368) and the gain
  engine's rows (f240 to f357) were not run again on the current checkers, so
  their results are those of the checkers before the sampled ``rst_n`` (the
  gain engine's already after it) and before the ``ENABLE`` gating. Of the
  analyzer's 130 assertions, 124 had fired on the team simulator and 118 on
  Verilator. The filter's 162 rows were run on the current checkers: 160 of
  f370 to f529 fire on the team simulator and 134 on Verilator, the others
  checking for unknown values, and f530 and f531 are given in the filter's
  section. The rows that fire only on the team simulator check for unknown
  values, which Verilator's two-state runs never have.

* Of the gain engine's 116 checker and monitor assertions, all were shown to
  fire on the team simulator and 110 on Verilator. The six others check for
  unknown values, which Verilator's two-state runs never have, so their rows
  run the team simulator in four states. Eight assertions can only be broken
  from the testbench (two channel ranges of the unit tests, the APB master's
  and the stream source's own checks, the APB monitor's slow window, and a
  stalled beat and a beat in reset, which an engine that never stalls and
  follows its reset input cannot give), so their faults are in the testbench.

* The scripts in ``scripts/`` grew from 911 to 1,229 lines, where the aim was
  to keep them at their size. The mutant script gained the run of the
  checker-firing table by assertion message, the log trimming that keeps a
  planted fault's copy from filling the disk, the baseline taken from the runs
  of ``make test``, the lint of a gain engine mutant in its own file list,
  make variables after a firing row's test, and the following of a row's line
  through the history.

* ``.ci/run`` took 24 minutes 13 seconds of wall time and 148 minutes of
  processor time (136 user, 11 system) on 8 cores, 2 processor-minutes
  inside the aims of 30 minutes and 150 processor-minutes. The run before it,
  on the same simulations with other runs sharing the 8 cores, took 48
  minutes 13 seconds and 260 processor-minutes, and the one before the sync,
  short-reset and gate-engine changes 40 minutes 31 seconds and 200. On 2
  cores the latest run would take at least 74 minutes. The shared compiler
  cache brought a mutant's build down to what its fault changed, but the
  filter's judge mutants each run the judge unit test's 40,000 random records
  on two seeds, 124 to 217 seconds apiece in the latest run and 260 to 410
  under load, and the analyzer's history proof takes 14 minutes (8 of
  processor time) with eight prefetch entries per reader, against 3 to 5
  with two. Running each judge mutant against a shorter case that kills it,
  and proving the history at a smaller prefetch depth, are the next steps.

* Verilator gives no expression coverage and no line points on continuous
  assignments, so the coverage figure does not cover them.

* The equivalence checker finds unknown values in the reference of five units
  (a constant in the channel and the merger, an out-of-range index in the
  registers, and both in the analyzer and the gain engine). The proofs pass
  with those values left free.

* The gain engine's proofs run at four channels with the shortest batch, and
  assume that register writes come at least four clocks apart, as two wait
  states give. They leave out the input's window compare and selection, the
  registers and the counters, and prove the count of every selected record on
  the count strobes, which carry no channel. Those parts rest on simulation.

* The gain engine's closed-loop figures are the worst over seeds 1 to 3 (for
  the drift, over four channels in each seed), so each rests on a few draws
  and is not a statistical bound. The captures and the start outside the
  capture range are still separate runs. The drift case streams about two
  million beats, so the closed-loop runs are built with a stream source of
  2^22 beats, and like the engine's other measured cases they run on the team
  simulator only.

* In the gain system test the discriminator's checker treats the run as
  stalled, because the readout's long random stalls drop records at this rate
  on some draws (130 of 38,792 on the team simulator, none on Verilator). A
  missing record is then checked against a full queue, ``AFTER_LOSS`` and
  ``DROPPED``, and ``AFTER_LOSS`` is judged by those rules instead of field by
  field. The test's figures come from seed 1 only.
* Synthesis of the filter reports the judge's 35-bit low sum of the clock
  after arrival (``u_input.record_q`` to ``u_judge.split_veto_low_q``) 46 ps
  short on ideal clocks before buffering and sizing, and 1 ps to spare by the
  estimate after repair. The routed layout meets setup at the slow corner by
  156 ps on that path, so the sum was left in one clock.

* The filter's cross-talk figure is measured over 15 detectors, because the
  veto paddle of the filter-only runs takes the place of detector 15. Over 140
  short streams run through the model alone, the accidental-mark figure came
  out 0.2 standard deviations low on average, about 2.5 % of the prediction,
  and the cause was not found. In the measured run this is about half a
  standard deviation.

* The filter's figures come from seed 1 only. The system figure compares two
  streams that share most of their records as if they were independent, so
  its 3-standard-deviation band is wider than the spread between them, and
  its two reference figures come from the models rather than from further
  runs of the RTL.

* On the team simulator the analyzer's checkers that are disabled by
  ``ENABLE`` do not check the last clock before ``ENABLE`` is cleared,
  because the simulator reads the disable condition after the edge.
  Verilator checks that clock.
