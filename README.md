# Salakot-PSD

Salakot-PSD is a 16-channel neutron/gamma pulse-shape discriminator for
14-bit, 500 MSPS digitizers, written in SystemVerilog for ASAP7 at one
500 MHz clock. Every accepted pulse becomes one 256-bit record on a 128-bit
AXI4-Stream port, with a time stamp in 1/64 of a sample, short, tail and total
integrals, the tail-to-total ratio, an energy-dependent class and quality
flags. Control is APB4, and a sync input loads the time base.

Beside it, each with its own top level and usable alone, the repository
holds two companion blocks that take a record stream in the discriminator's
format. The neutron multiplicity analyzer builds the R+A and A multiplicity
histograms of a shift-register coincidence gate pair and a Rossi-alpha
histogram. The gain-stabilization engine tracks a reference peak in each
channel's spectrum of total integrals and drives the analog front end's
16-bit gain code of that channel to hold the peak at its set position.

This is release 1.0 of the discriminator. It has every feature of its
specification, and the known issues below list no data corruption or hang.
The multiplicity analyzer and the gain-stabilization engine are complete in
RTL and tests, and each is laid out whole.

```
 adc lane c ──► conditioner ──┬──► trigger ─────────┐
 (x16)          baseline,     ├──► pile-up ─────────┤ onsets, marks
                noise, stuck  └──► integrator ◄─────┘ prefix delay line, 2 x 256x32 SRAM
                  16-bit tick           │ closed events with tick and fraction
        16 channels ──► event processor: round robin ─► time stamp ─► ratio ─► bin ─► class
                                        │ records
                      merger: 16 queues in 4 x 128x64 SRAM, time order ──► AXI4-Stream, 2 beats
 time base (64-bit now, sync) ──► processor, merger   registers (APB4, config, tables, counters)

 AXI4-Stream records ──► analyzer input: frame, select, order, break, anchor, WARM
                              │ 37-bit time, counted and break bits
                 history: 2048 x 39 SRAM, one write and six prefetching readers
                   │ Rossi trigger reader        │ gate trigger reader and four taps
           Rossi: 32 events in flops        gates: R+A and A multiplicities
                   │ one bin per clock           │ one result per trigger
           histogram 512 x 32               histograms 2 x 256 x 32 (1R1W register files)
                   └──────────── registers (APB4, commands, counters, irq) ◄──► host

 AXI4-Stream records ──► gain input: frame, select, exact window compare
                              │ channel and side, one per selected record
                 tracker: settle, left and right counts, batch end, deadband, run guard, timer
                              │ channel and imbalance, one per acting batch
                 loop: step, slew limit, polarity, 16.8 accumulators, limits ──► gain_code, gain_strobe
                 registers (APB4, settings, codes, counters, status, irq) ◄──► host
```

## Features

Discriminator:

- Input conditioner per channel: polarity, over-range and missing samples,
  stuck-bit monitor, a baseline and noise estimate that follow only quiet
  samples, excursion detection with re-seed after a DC step.
- Leading-edge arming and a digital constant-fraction discriminator taken
  from the level latched at arming, interpolated to 1/64 sample and passed
  through a 64-entry fraction-correction table. Hold-off, minimum width, and
  a count of rejected arms.
- Pile-up detection from the smoothed second difference with noise-scaled
  hysteresis, plus second triggers in the gate and pulses riding on a previous
  tail, all matched to gates by onset.
- Short, tail and total integrals from a prefix-sum delay line, so gates of
  successive events overlap with no dead time. Sums saturate and never wrap.
- Ratio by a normalized reciprocal table and a multiply, a log-spaced energy
  bin, and a double-buffered threshold table per channel and bin.
- Channels carry a 16-bit sample tick, and the event processor rebuilds the
  64-bit time stamp once for all of them.
- Time-ordered output across all channels, with every dropped record counted
  per channel.
- A channel that is switched off holds still (no triggers, marks, RAM
  enables or counter strobes) and restarts as after reset when it is
  switched on.
- Shadowed configuration applied only while a channel is idle, live and dead
  time, per-class rate counters, and a snapshot-and-clear that loses no count.

Multiplicity analyzer:

- AXI4-Stream sink that never stalls its source, with a broadcast connection
  for use beside a readout on the discriminator's output.
- Record framing with both framing errors and resynchronization, selection by
  channel, class and flag masks, full 70-bit order check, after-loss
  detection on every record of a masked-in channel.
- A 2048-event delay line in one SRAM macro, read by six prefetching readers.
- Coincidence gates as four taps of the delay line, with predelay, gate and
  long delay in samples, multiplicities capped at bin 255 and 64-bit sums.
- Rossi-alpha histogram of 512 bins of 1/64 to 1 sample, from a window of the
  32 latest events.
- Histograms with one increment per clock, 32-bit bins that saturate, host
  reads with a fixed wait under full traffic, and a clear sweep.
- Warm-up by an anchor and a full-width look-back test, measurement cycles
  with a preset, drain and done, 13 counters with atomic 64-bit reads, sticky
  status and an interrupt.

Gain-stabilization engine:

- AXI4-Stream sink that never stalls its source, with the broadcast
  connection beside a readout and the analyzer's framing rules.
- Selection by tracked channel, class and flag masks, and an exact signed
  compare of the total integral with a left and a right window beside each
  channel's peak position.
- Batches of 2^4 to 2^15 windowed records per channel, the imbalance of
  right and left counts, a deadband, and the finished counts kept for the
  host.
- A settle of a set number of clocks of record arrival after every acting
  batch and every host code write, decided in the channel's own update, so
  records of one channel two clocks apart are judged right.
- A run guard that holds a channel whose peak has left both windows, and a
  batch timer that holds a channel whose source is gone.
- One pipelined loop for all 16 channels: a step from the imbalance rounded
  toward zero, a slew limit, polarity, 16.8 code accumulators, and limits
  that bound the move, so a code outside them only moves toward them.
- 16-bit gain codes with a one-clock strobe per change for a DAC interface,
  and a strobe of every channel after reset.
- Write rules that refuse setting changes under tracking, 64-bit counters
  with atomic reads, sticky status and an interrupt.

The specifications of everything seen at the ports and registers are
[doc/interface.rst](doc/interface.rst) for the discriminator,
[doc/analyzer_interface.rst](doc/analyzer_interface.rst) for the analyzer
and [doc/gain_interface.rst](doc/gain_interface.rst) for the gain engine.
The register headers for software are [sw/slk_regs.h](sw/slk_regs.h),
[sw/slk_analyzer_regs.h](sw/slk_analyzer_regs.h) and
[sw/slk_gain_regs.h](sw/slk_gain_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, its file lists (`slk_top.f`, `slk_analyzer_top.f`, `slk_gain_top.f`) and the bound checker modules |
| `dv/` | testbenches, the Python model and stimulus generator, formal proofs, mutants |
| `doc/` | specifications, design, design review, verification plan |
| `syn/` | timing constraints and layout settings |
| `sw/` | register headers |
| `scripts/` | generators of the constant tables and helper scripts |
| `tools/` | everything that names the team's own tools, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`. The CI script `.ci/run` installs NumPy and
SciPy in `build/venv` and then calls it. `make ci` runs `lint` and `elab`,
then `test` and `measure` in one call, then `coverage`, `formal` and
`mutants` in one call, each on all three blocks:

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on each top with its checkers |
| `elab` | the synthesis tool reads each top and refuses latches, loops, undriven and multiply driven nets |
| `test` | unit tests, directed top-level cases and the system tests on fixed seeds, each compared with the Python model; CI adds the Icarus run of the discriminator's `registers` case |
| `measure` | the long top-level cases, printing each target figure against its requirement |
| `coverage` | line, branch and cover-point coverage in Verilator, with a 90 % floor |
| `formal` | SymbiYosys proofs of the merger, of the analyzer's history, engines and histograms, and of the gain engine's updates, codes and record counts |
| `mutants` | the deliberate faults of `dv/mutants/mutants.tsv`, each in a copy of the tree |

Every Verilator build counts coverage, and the directed cases of one
testbench share one build, so `coverage` takes its data from the Verilator
runs of `test` and runs on its own only the cases that `test` runs on the team
simulator alone. `mutants` takes the baseline of each named test from the
runs of `test`. A run ends at 100 errors on either simulator.

`.ci/run` took 37 minutes 20 seconds of wall time (247 minutes of processor
time) on an 8-core machine in its latest run, from a clean checkout with the
gain engine included, and 28 minutes 29 seconds (195 minutes) in the run
before it. The two trees differed only in test-model and make-file
refactoring that runs the same simulations, so the spread comes from the
machine, and the 30-minute aim is met in one run and missed in the other.
The run before the latest cases, seeds and system check were added took
26 minutes 13 seconds (181 minutes).

These run outside CI: `make synth` and `make pnr` (synthesis, layout,
equivalence and gate-level runs), `make test-icarus` (every directed case of
the discriminator on Icarus), `make test-analyzer-icarus` and
`make test-gain-icarus` (every analyzer and gain engine case on Icarus),
`make checker-firing` (a deliberate fault for each checker assertion) and
`make formal-gain-planted` (a deliberate fault for each gain engine proof). The test plan is in [doc/verification.rst](doc/verification.rst),
the design in [doc/design.rst](doc/design.rst) and the review of the plans in
[doc/design_review.rst](doc/design_review.rst). Which tool runs each step is
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures, and for the analyzer and the gain engine those of
their plans.

Discriminator:

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Events lost, 16 channels at 1 Mcps Poisson, TREADY 50 % | 0 lost, 0 dropped | 0 | `make measure` (rate) |
| Events lost with the output stalled | 598 missing, 598 counted in `DROPPED` | every loss counted | `make measure` (stall) |
| Live time against the model | 0 clocks per gate at worst | 1 clock per gate | `make measure` (rate) |
| Integrals, ratio, class against the fixed-point model | 0 mismatches in every case | bit-exact | `make test`, `make measure` |
| Class agreement with the double-precision model | 99.83 % of 1,809 events | at least 99.5 % | `make measure` (class_agreement) |
| Pile-up pairs flagged, 20 ns and more, up to 10:1 | 100.00 % of 874 pairs | at least 95 % | `make measure` (pileup_pairs) |
| Single pulses falsely flagged, 4 LSB rms noise | 0.000 % of 1,063 | at most 0.5 % | `make measure` (pileup_single) |
| Time-stamp rms error, 500 LSB and more, table loaded | 20.7 ps over 964 pulses | at most 120 ps | `make measure` (timing) |
| Time-stamp rms error, identity table (for reference) | 137.8 ps | | `make measure` (timing) |
| Merger sustained rate, TREADY high, all queues full | 3.0 clocks per record | 4 | `make test T=merger` |

Multiplicity analyzer:

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Histograms and counters against the model | 0 mismatches in every case | bit-exact | `make test`, `make measure` |
| History drops at 16 Mcps Poisson, P+G = 8190, D = 32767, `ROSSI_SHIFT` = 6 | 0 drops over 101,711 events | 0 | `make measure-analyzer_rate` |
| History drops in a 512-record burst at one record per two clocks on top | 0 | 0 | `make measure-analyzer_rate` |
| Conservation: selected = stored + dropped + order errors, histogram sums | holds in every measurement run (history full: 4,100 = 3,147 + 953 + 0) | exact | `make measure` |
| Uncorrelated source: R+A minus A doubles | 153, 0.64 standard deviations from 0 | within 3 | `make measure-analyzer_physics_uncorrelated` |
| Correlated source: doubles against the generator's correlated pairs | 32,836 against 32,746, 0.07 standard deviations | within 3 | `make measure-analyzer_physics_correlated` |
| Correlated source: Rossi die-away from a fit | 19.62 ns against 20.00 ns, -1.9 % | within 5 % | `make measure-analyzer_physics_correlated` |
| Histogram read wait under 16 Mcps traffic | 4 wait states on all 1,024 reads | the specification's 4 | `make measure-analyzer_m4_histogram_reads` |
| History sustained rate, every reader ready | 7.00 clocks per event | 7 | `make test T=analyzer_history` |

Gain-stabilization engine (the closed-loop settings, curve and spectrum are in
the test plan):

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Codes, strobes, counters, `LAST` words and channel states against the model | 0 mismatches in every case | bit-exact | `make test`, `make measure` |
| Rate: one record every two clocks, 16 channels, `BATCH_LOG2` = 4 | 60,000 of 60,000 records counted, 75 batch ends two clocks after another channel's, 676 code changes in the log, the model and `UPDATES` | no record missed, no update lost | `make measure-gain_rate` |
| Conservation: framed = unselected + settle skips + out of window + windowed | 93,693 = 15,340 + 13,873 + 49,989 + 14,491 | exact | `make measure-gain_conservation` |
| Conservation: windowed = 2^B batches + discarded counts | 14,491 = 64 x 220 + 411 | exact | `make measure-gain_conservation` |
| Capture from +10 %, -10 % and +12.9 % (inside the capture range), `BATCH_LOG2` = 10, seeds 1 to 3 | within 1 % after at most 8, 7 and 16 batches (seeds 1, 2, 3: 8, 8, 8; 7, 7, 7; 15, 14, 16), `NO_PEAK` never set | within 30 batches | `make measure-gain_loop` |
| Capture from +10 % on the four drift channels, seeds 1 to 3 | within 1 % after at most 9 batches (8 or 9 on each of the 12 channels) | within 30 batches | `make measure-gain_drift` |
| 5 % drift over 100 batches after a capture from +10 %, up on channels 0 and 10, down on 5 and 15, seeds 1 to 3 | worst 0.72 %, rms at most 0.339 % over the 12 channels (seeds 1, 2, 3: worst 0.60 %, 0.72 %, 0.57 %, rms 0.320 %, 0.339 %, 0.292 %), `NO_PEAK` never set | within 1 %, rms at most 0.5 % | `make measure-gain_drift` |
| Start at +20 %, outside the capture range, seeds 1 to 3 | run guard at batch 32 in each seed with the line at +29.8 %, +30.7 % and +30.5 %, `NO_PEAK` and `LOST` set, codes 0x803a, 0x803f and 0x803e held, none at a limit | `NO_PEAK` and `LOST`, code held off its limits | `make measure-gain_lost` |
| System: discriminator and engine, the loop closed through the ADC lanes, every channel 10 % off | worst channel -1.02 % at the end, average +0.02 % (lock point of the spectrum +0.16 %) | within 2 % | `make measure-gain_system` |
| System: the discriminator's records against its model on the input the lanes drove | 0 mismatches on both simulators, 38,662 of 38,792 records taken and 130 dropped under the readout's stalls on the team simulator | bit-exact | `make test T=system_gain` |
| Host access under full traffic | 2 wait states on all 19,999 accesses | the specification's 2 | `make measure-gain_host` |

Verification figures:

| Figure | Result | Make target |
| --- | --- | --- |
| Line and branch coverage of the whole RTL, three blocks | 99.9 % lines (4,170 of 4,172), 99.7 % branches (2,073 of 2,080), every cover point of the test plan hit | `make coverage` |
| Line and branch coverage of the analyzer's RTL | 99.7 % lines, 99.6 % branches | `make coverage T='analyzer_%'` |
| Line and branch coverage of the gain engine's RTL | 100 % lines (684), 100 % branches (230, one excluded), every cover point of its chapter hit | `make coverage` |
| Mutants | 90 rows: 86 killed, 4 waived as equivalent with written reasons (m004, m034 in the discriminator, m060 in the analyzer, m071 in the gain engine) | `make mutants` |
| Analyzer proofs at a small size | 4 properties proved by induction, 10 covers reached | `make formal` |
| Gain engine proofs at 4 channels | 5 properties proved by k-induction of depth 16, 1 cover reached; each of 8 deliberate faults gives a counterexample | `make formal`, `make formal-gain-planted` |
| Checker assertions of the discriminator shown to fire by a deliberate fault | 118 of 125 on Verilator, 122 of 125 on the team simulator (123 faults) | `make checker-firing` |
| Checker assertions of the analyzer shown to fire by a deliberate fault | 124 of 130 on the team simulator, 118 of 130 on Verilator (128 faults) | `make checker-firing` |
| Checker assertions of the gain engine shown to fire by a deliberate fault | 116 of 116 on the team simulator, 110 of 116 on Verilator (118 faults) | `make checker-firing` |
| Directed cases of the discriminator on Icarus, through the netlist | 25 of 25 passed with the model check (the first 23 in three parts, `sync_run_fall` and `switch_off_sweep` alone, not in one call of the target) | `make test-icarus` |
| Analyzer cases on Icarus, through its netlist | 25 of 25 passed with the model check (23 in one call of the target, `drain_long_walk` and `gate_reads_backlog` alone) | `make test-analyzer-icarus` |
| Gain engine cases on Icarus, through its netlist | 29 of 29 passed with the model check (22 in one call of the target, the two coverage cases and the five newest cases alone) | `make test-gain-icarus` |

## Synthesis and layout

Synthesis of the discriminator (`make synth`, ASAP7 RVT, slow corner,
2.0 ns), before and after the channels were narrowed to a 16-bit tick and
switched-off channels were made to hold still:

| Build | Cells | Registers | Area | Estimate after repair | Worst ideal-clock path before repair |
| --- | --- | --- | --- | --- | --- |
| before | 401,818 | 105,904 | 74,162 um2 | +13 ps | -147 ps |
| release 1.0 | 377,784 | 95,433 | 69,369 um2 | +13 ps | -120 ps |

Both have 36 `fakeram7_256x32` and 4 `fakeregfile_128x64` macros.

The analyzer (`make synth`): 22,044 cells, 5,091 of them registers,
7,613 um2, one `fakeram7_2048x39` and four `fakeregfile_128x64` macros. It
meets the clock by the estimate after repair (0 ps to spare) and by 85 ps on
ideal clocks before repair.

The gain engine (`make synth`): 38,225 cells, 8,472 of them registers,
5,406 um2 and no macro. It meets the clock by 103 ps by the estimate after
repair and by 48 ps on ideal clocks before repair.

Layout (`make pnr`) takes the discriminator unit by unit from one settings
file and one SDC, because the full block is far past 40,000 cells, and the
register block at 8 channels. The analyzer is laid out whole with its five
macros, and the gain engine whole. After routing, at the slow (WC) and fast
(BC) corners:

| Unit | Cells | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `slk_channel` | 19,547 | 2 | 229.1 ps | 46.7 ps | 753.2 ps | 4.8 ps | 0 | proved |
| `slk_event_processor` | 9,740 | 4 | 250.8 ps | 48.3 ps | 550.4 ps | 22.0 ps | 0 | proved |
| `slk_merger` | 26,285 | 4 | 49.6 ps | 53.4 ps | 647.5 ps | 20.3 ps | 0 | proved |
| `slk_timebase` | 666 | 0 | 194.4 ps | 34.6 ps | 813.8 ps | 30.0 ps | 0 | proved |
| `slk_registers` (8 channels) | 47,090 | 0 | 47.1 ps | 62.8 ps | 480.4 ps | 26.8 ps | 0 | proved |
| `slk_analyzer_top` (whole) | 24,449 | 5 | 418.9 ps | 47.3 ps | 629.5 ps | 17.6 ps | 0 | proved |
| `slk_gain_top` (whole) | 40,607 | 0 | 457.6 ps | 49.8 ps | 636.2 ps | 21.0 ps | 0 | proved |

The synthesized netlists of the three tops, started from unknown values,
leave reset with every control output known (and the gain engine with every
code at its reset value and every strobe high in the first clock after
reset). The discriminator's netlist passes the `apply_edge` case, the
analyzer's the `gate_edges` case and the gain engine's the `settle_edges`
case (`make pnr`). Synthesis gives the gain engine 38,225 cells, under the
40,000 cells of a block laid out whole, and its layout holds 40,607 with the
buffers that repair added.

## Known issues

- Synthesis of the discriminator meets the clock only by the synthesis
  tool's estimate after repair (13 ps to spare). Its report on ideal clocks
  before buffering and sizing shows five paths short: the CFD product behind
  the applied select (120 ps), the gate-sum product (109 ps), the ratio
  multiply (80 ps), the merger's minimum tree (70 ps) and, new with the
  switch-off gating, the integrator's prefix-sum enable (0.2 ps). The first
  four were listed after two rounds of pipelining, and no timing exception was
  added. Every unit's routed layout meets setup and hold at both corners.
- The full discriminator is laid out only unit by unit, and the register
  block at 8 channels (40,122 cells, just above the 40,000-cell limit for a
  whole unit). The macros of the merger and of the analyzer are placed by a
  script, because the macro placer's own choice did not route.
- Icarus cannot read interface ports, so the Icarus runs go through a
  netlist that Yosys writes from the RTL, without the bound checkers. Icarus
  simulates it at 50 to 60 clocks a second, so a directed case of the
  discriminator takes from 2 minutes to about an hour there. These runs stay
  outside `make ci`, which runs only the `registers` case on Icarus.
- The unbounded proof of the merger's order and conservation runs at four
  channels with queues of four records and a 6-bit time base, and the proof of
  per-channel order and `AFTER_LOSS` is bounded at 16 clocks. The analyzer's
  proofs run with a history of 4 entries and 8 histogram bins of 4 bits. They
  show that nothing is lost or duplicated, not that every event is eventually
  taken, and they leave out the input unit, the registers and the clear sweep.
- A 60 LSB pulse 9 samples ahead of a 600 LSB pulse is left unflagged in one
  case in four. The model does the same, so this is a limit of the pile-up
  rule, not an RTL fault. At 12 and 15 samples every case is flagged.
- A warm-up seed takes the first evaluated sample, pulse or not. A pulse
  there leaves the baseline off until the excursion re-seed (32,768 clocks at
  the default excursion time). This holds after a reset and after a channel
  is switched on.
- After a channel is switched on its noise estimate restarts from 0, so the
  first events after the warm-up can carry `PILEUP` from marks made against a
  small hysteresis.
- The discriminator's checker compares some timing-dependent outcomes by
  invariants or within a window of clocks: an `APPLY` copy that waits behind
  held events, the clock of a loss to a full event queue, and the side of a
  `SWAP` on which an event falls. The analyzer's checker does the same for
  the length of draining, for live histogram reads, for the clock in which
  `RUN_CLOCKS` and `LOST` follow their events (0 to 24 clocks), and for which
  events a full history drops (checked by conservation only).
- No analyzer or gain engine case reaches a nonzero high word of a 64-bit
  counter at the top level. The carry is shown in the analyzer's counter
  bank unit test, and for the gain engine's bank only in a smoke run that
  forced the counter's flops, which is not part of the tests. Saturated bins
  and `SATURATED` with its interrupt are reached at the analyzer's top level
  on a build with 4-bit bins (`analyzer_saturation`), not on the delivered
  32-bit build.
- Four mutants (m004, m034, m060, m071) are waived as equivalent by
  reasoning written in `dv/mutants/waivers.tsv`, not by an equivalence tool. Mutant m039
  is killed only by the counter bank's unit test, because the register block
  never selects a counter index past the last one.
- `make checker-firing` fails (it stays outside `make ci`). Of the
  discriminator's 125 checker assertions, 122 were shown to fire on the team
  simulator and 118 on Verilator, and of the analyzer's 130 (its checkers
  and the monitors of its testbench), 124 and 118. The ten that fire only on
  the team simulator check for unknown values, which Verilator's two-state
  runs never have, so their rows run the team simulator in four states. Of
  the nine not shown on either, the merger's three input checks guard their
  own source, five check the testbench's stream source and APB master, and
  one is the Rossi bin range, and no design fault breaks them. Five rows
  (f116, f145, f191, f192, f202) have a fault that cannot change what their
  assertion sees, so they survive and the target reports them, and each of
  their assertions fires by a second row. The reasons are in the section on
  bound checkers of the verification plan. The discriminator's 102 rows that
  had fired on both simulators before runs were limited to 100 errors were
  not run again, so their results on the team simulator date from before the
  limit. Every checker later took the sampled `rst_n` into its antecedents,
  so that a one-clock reset fires none of them on the team simulator. All
  118 gain engine rows and 14 rows of the discriminator and the analyzer
  were run again after that change, with the same results, and the other
  rows keep their results from the checkers before it.
- Of the gain engine's 116 checker and monitor assertions, all were shown
  to fire on the team simulator and 110 on Verilator. The six others check
  for unknown values, which Verilator's two-state runs never have, so their
  rows run the team simulator in four states. Eight assertions can only be
  broken from the testbench (two channel ranges of the unit tests, the APB
  master's and the stream source's own checks, the APB monitor's slow
  window, and a stalled beat and a beat in reset, which an engine that
  never stalls and follows its reset input cannot give), so their faults are
  in the testbench.
- The scripts in `scripts/` grew from 911 to 1,023 lines, where the aim was
  to keep them at their size. The mutant script gained the run of the
  checker-firing table by assertion message, the log trimming that keeps a
  planted fault's copy from filling the disk, the baseline taken from the
  runs of `make test`, the lint of a gain engine mutant in its own file
  list, and make variables after a firing row's test.
- The 30-minute aim for `.ci/run` on 8 cores is not met in every run. The
  two latest runs of the same simulations took 28 minutes 29 seconds and
  37 minutes 20 seconds, with processor time from 195 to 247 minutes, so a
  machine under other load or with fewer cores takes longer.
- Verilator gives no expression coverage and no line points on continuous
  assignments, so the coverage figure does not cover them.
- The equivalence checker finds unknown values in the reference of five
  units (a constant in the channel and the merger, an out-of-range index in
  the registers, and both in the analyzer and the gain engine). The proofs
  pass with those values left free.
- The gain engine's proofs run at four channels with the shortest batch, and
  assume that register writes come at least four clocks apart, as two wait
  states give. They leave out the input's window compare and selection, the
  registers and the counters, and prove the count of every selected record
  on the count strobes, which carry no channel. Those parts rest on
  simulation.
- The gain engine's closed-loop figures are the worst over seeds 1 to 3
  (for the drift, over four channels in each seed), so each rests on a few
  draws and is not a statistical bound. The captures and the start outside
  the capture range are still separate runs. The drift case streams about
  two million beats, so the closed-loop runs are built with a stream source
  of 2^22 beats, and like the engine's other measured cases they run on the
  team simulator only.
- In the gain system test the discriminator's checker treats the run as
  stalled, because the readout's long random stalls drop records at this
  rate on some draws (130 of 38,792 on the team simulator, none on
  Verilator). A missing record is then checked against a full queue,
  `AFTER_LOSS` and `DROPPED`, and `AFTER_LOSS` is judged by those rules
  instead of field by field. The test's figures come from seed 1 only.

