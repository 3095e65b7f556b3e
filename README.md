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

The test command is `make ci`, which runs `lint`, `test` and `elab`. The CI
script `.ci/run` installs the Python packages in `build/venv` and then calls
it. Other targets are described in the Makefile and in tools/README.rst.

## Layout and sign-off

`make pnr` runs outside `make ci`. It synthesizes each unit, lays it out with
the OpenROAD flow scripts from one settings file, `syn/layout/config.mk`, and
the block constraints, `syn/constraints.sdc`, and then proves the routed
netlist equal to its RTL. It also runs the synthesized netlist of the whole
block at gate level, once from an unknown state through reset and once on a
short top-level case. It fails on any unmet check.

The whole block is too large to lay out here, so the layout is done unit by
unit. Units with interface ports get a flat harness in `syn/layout/`.

| Unit | Size laid out |
| --- | --- |
| `slk_channel` | one channel, 2 delay-line RAMs |
| `slk_event_processor` | 16 channels, 4 threshold RAMs |
| `slk_merger` | 16 channels, 4 record RAMs |
| `slk_timebase` | whole |
| `slk_registers` | 8 channels (40,100 cells), because 16 channels are 79,000 cells |

A unit passes when every net is routed, the router leaves no DRC violation,
setup and hold slack are not negative at the slow (WC) and fast (BC) corners
at the 2.0 ns clock, and the equivalence checker proves the routed netlist.
The figures are written to `build/pnr/summary.txt`; the tools that run each
step are listed in [tools/README.rst](tools/README.rst).

## Measured results

No figure has been measured on the whole block yet.

## Known issues

- Icarus cannot read interface ports, which the design uses between units,
  so no test runs the RTL in Icarus yet.
