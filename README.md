# Salakot-PSD

Salakot-PSD is a 16-channel neutron/gamma pulse-shape discriminator for
14-bit, 500 MSPS digitizers, written in SystemVerilog for ASAP7 at one
500 MHz clock. Every accepted pulse becomes one 256-bit record on a 128-bit
AXI4-Stream port, with a time stamp in 1/64 of a sample, short, tail and total
integrals, the tail-to-total ratio, an energy-dependent class and quality
flags. Control is APB4, and a sync input loads the time base.

```
 adc lane c ──► conditioner ──┬──► trigger ─────────┐
 (x16)          baseline,     ├──► pile-up ─────────┤ onsets, marks
                noise, stuck  └──► integrator ◄─────┘ prefix delay line, 2 x 256x32 SRAM
                                        │ closed events
        16 channels ──► event processor: round robin ─► ratio ─► bin ─► class (2 banks, 4 x 256x32)
                                        │ records
                      merger: 16 queues in 4 x 128x64 SRAM, time order ──► AXI4-Stream, 2 beats
 time base (64-bit now, sync) ──► all        registers (APB4, config, tables, counters) ◄──► all
```

## Features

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
- Time-ordered output across all channels, with every dropped record counted
  per channel.
- Shadowed configuration applied only while a channel is idle, live and dead
  time, per-class rate counters, and a snapshot-and-clear that loses no count.

The specification of everything seen at the ports and registers is in
[doc/interface.rst](doc/interface.rst). The register header for software is
[sw/slk_regs.h](sw/slk_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, its file lists and the bound checker modules |
| `dv/` | testbenches, the Python model and stimulus generator, formal proofs |
| `doc/` | specification, design review, verification plan |
| `syn/` | timing constraints and layout settings |
| `sw/` | register header |
| `scripts/` | generators of the constant tables and helper scripts |
| `tools/` | everything that names the team's own tools, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`. The CI script `.ci/run` installs NumPy and
SciPy in `build/venv` and then calls it. `make ci` runs these targets in turn:

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the whole design with its checkers |
| `test` | unit tests and directed top-level tests on fixed seeds, each record compared with the Python model; CI adds the Icarus run of the `registers` case |
| `measure` | the long top-level cases, printing each target figure against its requirement |
| `elab` | the synthesis tool reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `coverage` | line, branch and cover-point coverage in Verilator, with a 90 % floor |
| `formal` | SymbiYosys proofs of the merger's order and conservation |
| `mutants` | the deliberate faults of `dv/mutants/mutants.tsv`, each in a copy of the tree |

`make synth` and `make pnr` run outside CI. The test plan is in
[doc/verification.rst](doc/verification.rst), the design in
[doc/design.rst](doc/design.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Which tool runs each step is
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures.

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
| Line and branch coverage of the RTL | 100.0 % lines, 99.5 % branches | 90 % | `make coverage` |
| Merger sustained rate, TREADY high, all queues full | 3.0 clocks per record | 4 | `make test T=merger` |

Synthesis of the full block (`make synth`, ASAP7 RVT, slow corner, 2.0 ns):
401,818 cells, 105,904 of them registers, 74,162 um2 of cells, 36
`fakeram7_256x32` and 4 `fakeregfile_128x64` macros. The synthesis tool's
estimate after repair meets the clock with 13 ps to spare. Its report on ideal
clocks before buffering and sizing still shows four paths short by up to
147 ps (see known issues).

Layout (`make pnr`) is done unit by unit from one settings file and one SDC,
because the full block is far past 40,000 cells. The register block is laid
out at 8 channels. After routing, at the slow (WC) and fast (BC) corners:

| Unit | Cells | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `slk_channel` | 22,459 | 2 | 231.5 ps | 46.5 ps | 754.7 ps | 6.0 ps | 0 | proved |
| `slk_event_processor` | 10,885 | 4 | 308.6 ps | 52.4 ps | 562.0 ps | 23.2 ps | 0 | proved |
| `slk_merger` | 26,285 | 4 | 49.6 ps | 53.4 ps | 647.5 ps | 20.3 ps | 0 | proved |
| `slk_timebase` | 666 | 0 | 194.4 ps | 34.6 ps | 813.8 ps | 30.0 ps | 0 | proved |
| `slk_registers` (8 channels) | 47,090 | 0 | 47.1 ps | 62.8 ps | 480.4 ps | 26.8 ps | 0 | proved |

The synthesized netlist of the whole block, started from unknown values,
leaves reset with every control output known, and it passes the `apply_edge`
top-level test (`make pnr`).

## Known issues

- Icarus cannot read interface ports, which the design uses between units.
  Icarus therefore runs only the top-level `registers` case, on a Verilog
  netlist that Yosys writes from the RTL
  (`make test-top_registers_netlist-icarus`, about five minutes). `make ci`
  runs it beside `make test`. The other directed cases run on the team
  simulator and Verilator only.
- Synthesis meets the clock only by the synthesis tool's estimate after
  repair (13 ps to spare). Its report on ideal clocks before buffering and
  sizing shows four paths short after two rounds of pipelining: the ratio
  multiply (147 ps), the CFD product behind the applied select (131 ps), the
  gate-sum product (118 ps) and the merger's minimum tree (56 ps). The unit
  layouts meet setup and hold at both corners.
- The full block is laid out only unit by unit, and the register block at
  8 channels (40,122 cells, just above the 40,000-cell limit for a whole
  unit). The merger's four RAM macros are placed by a script, because the
  macro placer's own choice did not route.
- The unbounded proof of the merger's order and conservation runs at four
  channels with queues of four records and a 6-bit time base. The proof of
  per-channel order and `AFTER_LOSS` is bounded at 16 clocks.
- A 60 LSB pulse 9 samples ahead of a 600 LSB pulse is left unflagged in one
  case in four. The model does the same, so this is a limit of the pile-up
  rule, not an RTL fault. At 12 and 15 samples every case is flagged.
- The checker compares some timing-dependent outcomes by invariants or within
  a window of clocks, not exactly: an `APPLY` copy that waits behind held
  events, the clock of a loss to a full event queue, and the side of a `SWAP`
  on which an event falls.
- A disabled channel keeps running its pile-up detector with a noise
  estimate of 0 and makes marks, which reach no record.
- Two mutants (m004, m034) are waived as equivalent by reasoning written in
  `dv/mutants/waivers.tsv`, not by an equivalence tool.
- Verilator did not fire a concurrent assertion placed inside a generate loop
  in a bound checker. The event processor's checker was rewritten without
  such loops. Other checkers were not reviewed for the same blind spot.
- Verilator gives no expression coverage and no line points on continuous
  assignments, so the coverage figure does not cover them.
- The equivalence checker finds unknown values in the reference of three
  units (a constant in the channel and the merger, an out-of-range index in
  the registers). The proofs pass with those values left free.
