# Salakot-PSD

Salakot-PSD is a 16-channel neutron/gamma pulse-shape discriminator for
14-bit, 500 MSPS digitizers, written in SystemVerilog for ASAP7 at one
500 MHz clock. Every accepted pulse becomes one 256-bit record on a 128-bit
AXI4-Stream port, with a time stamp in 1/64 of a sample, short, tail and total
integrals, the tail-to-total ratio, an energy-dependent class and quality
flags. Control is APB4, and a sync input loads the time base.

Beside it, each with its own top level and usable alone, the repository
holds three companion blocks that take a record stream in the discriminator's
format. The neutron multiplicity analyzer builds the R+A and A multiplicity
histograms of a shift-register coincidence gate pair and a Rossi-alpha
histogram. The gain-stabilization engine tracks a reference peak in each
channel's spectrum of total integrals and drives the analog front end's
16-bit gain code of that channel to hold the peak at its set position. The
cross-talk and veto filter sits inline on the stream and tags or removes
records that are cross-talk of a record in a neighboring detector or that
follow a veto paddle's record.

The discriminator, the multiplicity analyzer, the gain-stabilization engine
and the cross-talk and veto filter are each at release 1.0. Each has every
feature of its specification, and the known issues below list no data
corruption or hang in any of them.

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

 AXI4-Stream records ──► filter input: frame, hold first beat, credit ◄── FIFO room
                              │ one whole record per arrival, ENABLE of its clock
                 judge: order check, 16 channel deadlines, veto deadline, neighbor masks
                              │ record with drop and tag bits, 4 clocks after arrival
                 output: 8 records in flops, flags set, drops removed ──► AXI4-Stream records
                 registers (APB4, settings, masks, counters, status, irq) ◄──► host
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

Cross-talk and veto filter:

- Inline AXI4-Stream slave and master with real back-pressure, a registered
  `s_axis_tready` from a credit that keeps a spare FIFO entry, and one record
  every two clocks with a fixed latency of 6 clocks.
- The analyzer's framing rules, with the first beat held until its record is
  complete, so no half record is ever sent on.
- Cross-talk by per-channel neighbor masks and a window on the 70-bit time
  key, source and target class masks and a source flag mask, so chains
  through several detectors are marked.
- A forward veto window from veto-channel records with a flag mask of its
  own, so clipped, saturated and piled-up muons still veto.
- Each rule off, tagging (`CROSSTALK` or `VETOED` flag) or dropping, with
  both rules on one record, and an order check that closes every window on a
  time-base jump back.
- `ENABLE` of a record's arrival clock decides all its effects, settings
  locked while an enabled record is judged, 64-bit counters with atomic
  reads, saturating per-channel counts, sticky status and an interrupt.

The specifications of everything seen at the ports and registers are
[doc/interface.rst](doc/interface.rst) for the discriminator,
[doc/analyzer_interface.rst](doc/analyzer_interface.rst) for the analyzer,
[doc/gain_interface.rst](doc/gain_interface.rst) for the gain engine and
[doc/filter_interface.rst](doc/filter_interface.rst) for the filter.
The register headers for software are [sw/slk_regs.h](sw/slk_regs.h),
[sw/slk_analyzer_regs.h](sw/slk_analyzer_regs.h),
[sw/slk_gain_regs.h](sw/slk_gain_regs.h) and
[sw/slk_filter_regs.h](sw/slk_filter_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, its file lists (`slk_top.f`, `slk_analyzer_top.f`, `slk_gain_top.f`, `slk_filter_top.f`) and the bound checker modules |
| `dv/` | testbenches, the Python model and stimulus generator, formal proofs, mutants |
| `doc/` | specifications, design, design review, verification plan |
| `syn/` | timing constraints and layout settings |
| `sw/` | register headers |
| `scripts/` | generators of the constant tables and helper scripts |
| `tools/` | everything that names the team's own tools, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`. The CI script `.ci/run` installs the system
packages it needs, makes the model's Python environment (`make venv`: NumPy
and SciPy at the versions of `dv/model/requirements.txt` in `build/venv`) and
then calls it. Any target that needs the model makes that environment on first
use, which needs the package index once; an environment that already imports
both is kept. `make ci` runs `lint` and `elab`,
then `test` and `measure` in one call, then `coverage`, `formal` and
`mutants` in one call, each on all four blocks:

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on each top with its checkers |
| `elab` | the synthesis tool reads each top and refuses latches, loops, undriven and multiply driven nets |
| `test` | unit tests, directed top-level cases and the system tests on fixed seeds, each compared with the Python model; CI adds the Icarus run of the discriminator's `registers` case |
| `measure` | the long top-level cases, printing each target figure against its requirement |
| `coverage` | line, branch and cover-point coverage in Verilator, with a 90 % floor |
| `formal` | SymbiYosys proofs of the merger, of the analyzer's history, engines and histograms, of the gain engine's updates, codes and record counts, and of the filter's record path, credit, master port, progress bound and judge timing |
| `mutants` | the deliberate faults of `dv/mutants/mutants.tsv`, each in a copy of the tree |

Every Verilator build counts coverage, and the directed cases of one
testbench share one build, so `coverage` takes its data from the Verilator
runs of `test` and runs on its own only the cases that `test` runs on the team
simulator alone. `mutants` takes the baseline of each named test from the
runs of `test`. A run ends at 100 errors on either simulator. The Verilator
builds compile through ccache when it is installed (`.ci/run` installs it),
so the mutants' copies of the tree recompile only what their fault changed.

`.ci/run` took 24 minutes 13 seconds of wall time and 148 minutes of
processor time (136 user, 11 system) on an 8-core machine with only two short
layout runs beside it, from a clean checkout of commit 0007b9c with an empty
`HOME`, within the aims of 30 minutes and 150 processor-minutes by 2
processor-minutes; the commits after it change only documents, the layout
sign-off scripts and the form of the gate-level monitor lists of `make pnr`,
none of which `make ci` runs. The run before it, on the
same simulations with other runs sharing the machine, took 48 minutes 13
seconds and 260 processor-minutes, so the aims hold only on an unshared
machine, see the known issues. `make mutants` follows each row's line through the
git history, so it needs a full clone, and `.ci/run` fetches the history of a
shallow one.

These run outside CI: `make synth` and `make pnr` (synthesis, layout,
equivalence and gate-level runs), `make test-icarus` (every directed case of
the discriminator on Icarus), `make test-analyzer-icarus` and
`make test-gain-icarus` and `make test-filter-icarus` (every analyzer, gain
engine and filter case on Icarus), `make checker-firing` (a deliberate fault
for each checker assertion), and `make formal-gain-planted` and
`make formal-filter-planted` (a deliberate fault for each gain engine and
filter proof). The test plan is in [doc/verification.rst](doc/verification.rst),
the design in [doc/design.rst](doc/design.rst) and the review of the plans in
[doc/design_review.rst](doc/design_review.rst). Which tool runs each step is
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures, and for the analyzer, the gain engine and the filter
those of their plans.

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

The class agreement, pile-up and time-stamp rows were measured with
`THRESHOLD` 40, `HOLDOFF` 16, `TAIL_WINDOW` 200 and every other channel
setting at reset, and the rate and stall rows at reset. The pulses rise in
2 ns (10 to 90 %) and decay with 3.5 ns prompt and 60 ns slow light, on
4 LSB rms of white noise. The loaded fraction table,
`dv/tests/cases/fraction_table_2ns.txt`, was fitted by
`python -m slk_model.calibrate` to noise-free pulses of this shape from 500 to
8000 LSB at these settings, so the time-stamp figure holds for this shape.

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
| History sustained rate, every reader ready or the taps stepped as at the longest gates | 7.00 clocks per event in both | 7 | `make test T=analyzer_history` |
| Gate engine rate behind a burst at the longest gates, four streams | 6.957 to 6.985 clocks per event | 7.00 or less | `make measure-analyzer_gate_rate` |
| Gate engine rate behind a burst at the shortest gates, four streams | 7.000 clocks per event | 7.00 or less | `make measure-analyzer_gate_rate` |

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

Cross-talk and veto filter (the stimulus, the record counts and how each
prediction is formed are in the test plan):

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Output records, counters and status against the model | 0 mismatches in every case | bit-exact | `make test`, `make measure` |
| `s_axis_tready` and latency at one record every 2 clocks, both rules on, output ready | never low, 6 clocks for all 162,198 records | never falls, `L_FILTER` for every record | `make measure-filter_rate` |
| The same at one record every 4 clocks | never low, 6 clocks for all 3,100 records | the same | `make measure-filter_rate` |
| Output ready at random 50 %, and held low for 100,000 clocks | none lost, repeated or reordered (3,100 and 1,517 records, 77 and 41 removed by the rules) | none | `make measure-filter_rate` |
| Conservation `RECORDS_IN` = `RECORDS_OUT` + `DROPPED` | exact in every run | exact | `make test`, `make measure` |
| Injected cross-talk marked where its source qualifies | 3,753 of 3,753 | all | `make measure-filter_crosstalk` |
| Accidental marks on independent neutrons against the window coverage | 330 against 336.3, -0.34 standard deviations | within 3 | `make measure-filter_crosstalk` |
| Burst records vetoed, muon without channel fault | 149 of 149 | all | `make measure-filter_veto` |
| Vetoed independent records against the veto rate and window | 332 against 339.4, -0.40 standard deviations | within 3 | `make measure-filter_veto` |
| System: the analyzer against its model on the filter's output | 0 mismatches | exact | `make measure-filter_system` |
| System: doubles with cross-talk, filtered, against the source without it | 53 against 17, +0.75 standard deviations | within 3 | `make measure-filter_system` |
| System: doubles without the filter against the source without cross-talk | 544 against 17, +8.64 standard deviations | more than 5 | `make measure-filter_system` |
| Host access under full traffic | 2 wait states on all 455 accesses | the specification's 2 | `make measure-filter_host` |

Verification figures:

| Figure | Result | Make target |
| --- | --- | --- |
| Line and branch coverage of the whole RTL, four blocks | 99.7 % lines (4,612 of 4,627), 99.4 % branches (2,232 of 2,245), every cover point of the test plan hit | `make coverage` |
| Line and branch coverage of the analyzer's RTL | 99.7 % lines, 99.6 % branches | `make coverage T='analyzer_%'` |
| Line and branch coverage of the filter's RTL | 97.1 % lines (442 of 455), 95.8 % branches (158 of 165), every cover point of its chapter hit | `make coverage T='filter_%'` |
| Line and branch coverage of the gain engine's RTL | 100 % lines (684), 100 % branches (230, one excluded), every cover point of its chapter hit | `make coverage` |
| Mutants | 92 rows: 88 killed, 4 waived as equivalent with written reasons (m004, m034 in the discriminator, m060 in the analyzer, m071 in the gain engine) | `make mutants` |
| Analyzer proofs at a small size | 4 properties proved by induction, 10 covers reached | `make formal` |
| Gain engine proofs at 4 channels | 5 properties proved by k-induction of depth 16, 1 cover reached; each of 8 deliberate faults gives a counterexample | `make formal`, `make formal-gain-planted` |
| Checker assertions of the discriminator shown to fire by a deliberate fault | 130 of 136 have a row; 116 fire on Verilator and 120 on the team simulator (131 faults, 8 of them on lines the RTL has since changed) | `make checker-firing` |
| Checker assertions of the analyzer shown to fire by a deliberate fault, on the checkers before the sampled `rst_n` and `ENABLE` gating except f533 and f534 | 126 of 132 on the team simulator, 120 of 132 on Verilator (130 faults) | `make checker-firing` |
| Checker assertions of the gain engine shown to fire by a deliberate fault, on the current checkers | 116 of 116 on the team simulator, 110 of 116 on Verilator (118 faults) | `make checker-firing` |
| Directed cases of the discriminator on Icarus, through the netlist | 25 of 25 passed with the model check (the first 23 in three parts, `sync_run_fall` and `switch_off_sweep` alone, not in one call of the target) | `make test-icarus` |
| Analyzer cases on Icarus, through its netlist | 25 of 25 passed with the model check (23 in one call of the target, `drain_long_walk` and `gate_reads_backlog` alone) | `make test-analyzer-icarus` |
| Filter proofs with a FIFO of 3 records | 5 properties proved (4 by k-induction, the progress bound of 7 clocks by PDR), 1 cover reached; each of 10 deliberate faults gives a counterexample | `make formal`, `make formal-filter-planted` |
| Checker assertions of the filter shown to fire by a deliberate fault | 162 of 164 have a row; all 162 fire on the team simulator and 136 on Verilator (the others check for unknown values) | `make checker-firing` |
| Filter mutants | 30 rows: 29 killed, 1 waived as equivalent with its written reason (m106) | `make mutants` |
| Filter cases on Icarus, through its netlist | 21 of 21 passed with the model check | `make test-filter-icarus` |
| Gain engine cases on Icarus, through its netlist | 29 of 29 passed with the model check (22 in one call of the target, the two coverage cases and the five newest cases alone) | `make test-gain-icarus` |

## Synthesis and layout

Synthesis of the discriminator (`make synth`, ASAP7 RVT, slow corner,
2.0 ns), before and after the channels were narrowed to a 16-bit tick and
switched-off channels were made to hold still:

| Build | Cells | Registers | Area | Estimate after repair | Worst ideal-clock path before repair |
| --- | --- | --- | --- | --- | --- |
| before | 401,818 | 105,904 | 74,162 um2 | +13 ps | -147 ps |
| release 1.0 | 377,968 | 95,434 | 69,383 um2 | +4 ps | -143 ps |

Both have 36 `fakeram7_256x32` and 4 `fakeregfile_128x64` macros.

The analyzer (`make synth`): 26,883 cells, 6,419 of them registers,
8,321 um2, one `fakeram7_2048x39` and four `fakeregfile_128x64` macros. It
meets the clock by 18 ps by the estimate after repair and by 99 ps on ideal
clocks before repair.

The gain engine (`make synth`): 38,225 cells, 8,472 of them registers,
5,406 um2 and no macro. It meets the clock by 103 ps by the estimate after
repair and by 48 ps on ideal clocks before repair.

The filter (`make synth`): 23,815 cells, 7,029 of them registers,
3,768 um2 and no macro. It meets the clock by 1 ps by the estimate after
repair and misses by 46 ps on ideal clocks before repair, on the judge's
35-bit low sum in the clock after arrival. Its routed layout meets setup by
156 ps at the slow corner.

Layout (`make pnr`) takes the discriminator whole, with its 40 macros placed
by a script, and also unit by unit from the same settings file and SDC: the
channel, the event processor, the merger and the time base at full size, and
the register block at 8 channels, the size at which it was first laid out
alone. The whole layout times the paths between the units, which the unit
layouts see only as port delays. The analyzer is laid out whole with its five
macros, and the gain engine and the filter whole. Each layout fails
`make pnr` on a net left unrouted, any router violation count above 0,
negative setup or hold slack at either corner, timing without the final
extraction, a clock other than 2 ns, a port without separate minimum and
maximum delays, an untimed register or endpoint, a timing exception other
than the reasoned false path from `sync_in`, a corner on the other corner's
libraries, or an equivalence proof that does not end in a proof; and
`make pnr` fails on any gate-level run that does not pass. Plain `make synth`
and then plain `make pnr` passed on a clean clone (commit 4bbdb54) with an
empty `HOME`, in 41 s and 19 minutes 25 seconds on 8 cores, with 8.1 GB at
the peak. After that run only the sign-off scripts changed, to fail a report
that gives one corner's check twice and to share their reading of reports and
lines, and the make function that lists the gate-level monitors, whose lists
are file for file the same: the summary gave the same pass on that run's
results, and the time base and the merger, laid out again, gave the same
figures line for line; the other seven layouts and the gate-level runs were
not run again. After routing, at the slow (WC) and fast (BC) corners:

| Unit | Cells | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `slk_channel` | 19,547 | 2 | 229.1 ps | 46.7 ps | 753.2 ps | 4.8 ps | 0 | proved |
| `slk_event_processor` | 9,740 | 4 | 250.8 ps | 48.3 ps | 550.4 ps | 22.0 ps | 0 | proved |
| `slk_merger` | 26,285 | 4 | 49.6 ps | 53.4 ps | 647.5 ps | 20.3 ps | 0 | proved |
| `slk_timebase` | 666 | 0 | 194.4 ps | 34.6 ps | 813.8 ps | 30.0 ps | 0 | proved |
| `slk_registers` (8 channels) | 48,168 | 0 | 139.7 ps | 66.7 ps | 527.1 ps | 28.2 ps | 0 | proved |
| `slk_top` (whole discriminator) | 436,587 | 40 | 93.7 ps | 27.7 ps | 485.7 ps | 7.4 ps | 0 | proved |
| `slk_analyzer_top` (whole) | 29,503 | 5 | 444.8 ps | 52.6 ps | 633.4 ps | 18.2 ps | 0 | proved |
| `slk_gain_top` (whole) | 40,607 | 0 | 457.6 ps | 49.8 ps | 636.2 ps | 21.0 ps | 0 | proved |
| `slk_filter_top` (whole) | 26,332 | 0 | 156.0 ps | 45.4 ps | 550.1 ps | 18.0 ps | 0 | proved |

The synthesized netlists of the four tops, started from unknown values,
leave reset with every control output known (and the gain engine with every
code at its reset value and every strobe high in the first clock after
reset). The discriminator's netlist passes the `apply_edge` case, the
analyzer's the `gate_edges` case, the gain engine's the `settle_edges` case
and the filter's the `both_rules` case (`make pnr`). Synthesis gives the gain engine 38,225 cells, under the
40,000 cells of a block laid out whole, and its layout holds 40,607 with the
buffers that repair added.

## Known issues

Each line gives the issue and its reason. The detail of each is in the
section "Known issues in detail" of the test plan.

- Synthesis of the discriminator meets 2 ns only by the estimate after repair (4 ps to spare), with five paths short on ideal clocks, because the gate-sum product, the ratio multiply, the integrator's prefix-sum enable, the CFD product and the merger's release compare were not pipelined further. The whole discriminator and every unit meet setup and hold at both corners after routing.
- Synthesis of the filter misses 2 ns by 46 ps on ideal clocks before repair (1 ps to spare after repair), because the judge's 35-bit low sum is taken in one clock. Its routed layout meets setup by 156 ps.
- The macros of the merger, of the analyzer and of the whole discriminator are placed by a script, because the macro placer's own choice did not route.
- The Icarus runs go through a netlist without the bound checkers and stay outside `make ci`, because Icarus cannot read interface ports and simulates the discriminator at 50 to 60 clocks a second.
- The proofs run at reduced sizes (merger at 4 channels, analyzer with 4 history entries and 8 bins, gain engine at 4 channels, filter with a FIFO of 3 records) and prove no loss or duplication but not every kind of progress, because the full sizes are out of reach of the solvers. The filter's judge rules and registers are not proven.
- A 60 LSB pulse 9 samples ahead of a 600 LSB pulse is left unflagged in one case in four, because the pile-up rule cannot see it; the model does the same.
- A warm-up seed takes the first evaluated sample, pulse or not, so a pulse there leaves the baseline off until the excursion re-seed.
- After a channel is switched on its noise estimate restarts from 0, so the first events can carry `PILEUP` from marks made against a small hysteresis.
- The checkers of the discriminator and the analyzer compare some timing-dependent outcomes by invariants or within a window of clocks, because the exact clock depends on arbitration the model does not follow.
- No analyzer, gain engine or filter case reaches a nonzero high word of a 64-bit counter at the top level, because 2^32 events take too long to simulate; the carry is shown in the analyzer's counter unit test only.
- Five mutants (m004, m034, m060, m071, m106) are waived as equivalent by written reasoning, not by an equivalence tool, and m039 is killed only by a unit test, because the register block never selects a counter past the last one.
- `make checker-firing` fails and stays outside `make ci`, because some assertions cannot fire on Verilator's two-state runs, some rows' lines have moved, f007 and f016 no longer fire, and the analyzer's and the gain engine's rows were not run again on the current checkers.
- `.ci/run` meets its aims of 150 processor-minutes and 30 minutes only on an unshared 8-core machine (148 and 24 minutes 13 seconds; 260 and 48 minutes 13 seconds when shared), because the filter's judge mutants run the 40,000-record judge unit test and the analyzer's history proof takes 14 minutes with its eight-entry buffers; on 2 cores it would take at least 74 minutes.
- Verilator gives no expression coverage and no line points on continuous assignments, so the coverage figure does not cover them.
- The equivalence checker finds unknown values in the reference of five units, and those proofs pass with the values left free.
- The gain engine's closed-loop figures are the worst over seeds 1 to 3, so each rests on a few draws and is not a statistical bound.
- The gain system test checks the discriminator's records as under a stall, because the readout's random stalls drop records at this rate on some draws.
- The filter's cross-talk figure is measured over 15 detectors, because the veto paddle takes the place of detector 15.
- The filter's accidental-mark prediction runs about 2.5 % high over many short streams of an ideal filter, with the cause not found; it is about half a standard deviation in the measured run.
- The filter's figures come from seed 1 only, and its system figure treats two streams that share most records as independent, so its band is wide.
- The scripts in `scripts/` have grown past their size at the last release, because the mutant script took on the firing table, the filter and the shared compiler cache.
