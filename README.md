# Burnisher-CP

Burnisher-CP is a 12-link electron, photon and tau cluster processor for a
collider calorimeter trigger. Every bunch crossing it evaluates 128 sliding
4x4x2 tower windows against 16 threshold sets, sends up to eight sorted trigger
objects in a 640-bit result frame at a fixed latency, and keeps a 256-crossing
readout pipeline that trigger accepts drain over AXI4-Stream. The RTL is
Verilog-2005 for one 400.8 MHz clock on ASAP7 with its SRAM macros.

```
 12 links ─> playback ─> link_rx x12 ─> link_align ─┬─> tower_map ─> sum_engine ─> decision
 (64-bit,    mux   ^                       ^        │        │                         │
  10 words/        │ patterns              │        ├─> spy  v                         v
  crossing)        │                       │        └─> readout_pipe <─ out_format <─ object_sel
 timing ─────> control ────────────────────┘                 │              │
 AXI4-Lite ──> control ─ register bus ─> all units           v              └─> result frames (64-bit)
                                                          derand ─> AXI4-Stream readout, busy
```

## Features

- Link receivers with frame lock, CRC-32 and bunch-number tagging, elastic
  buffers that absorb 64 cycles of skew and release all links together at a
  programmed latency.
- Run-time tower map with masks, zeroing of bad frames and probation after a
  loss of lock.
- Column-swept window sums with shared partial sums, em and tau tests for 16
  threshold sets with per-eta thresholds, declustering and saturation.
- One object per 2x2 group, top eight by cluster ET, multiplicities and
  overflow, and a CRC-protected result frame every crossing.
- Readout pipeline addressed by crossing, derandomizer with truncation and
  busy, packed tower slices.
- AXI4-Lite register file with shadowed tables that commit on a chosen
  crossing.
- Test-pattern playback of up to 25 looped frames on every link, with the
  local bunch number and a fresh CRC or raw, and a per-link delay to play
  skew. Spy capture of the frames the aligner releases, for up to 25
  crossings from a chosen bunch number.

The port and register specification is `doc/interface.rst`, the design
description `doc/design.rst`, and the design review `doc/design_review.rst`.
The register header for software is `include/bcp_regs.h`.

## Build and test

The test command, which CI runs, is

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the shipped build), `test`
(every unit and top-level bench under the simulator and under Verilator) and
`elab` (the synthesis tool's elaboration check: no latch, loop, undriven or
multiply driven net). Other targets:

| target | what it does |
| --- | --- |
| `make unit U=NAME` | one bench (`dv/unit/NAME` or `top`) under both simulators |
| `make coverage` | line and branch coverage of the RTL from the Verilator runs |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | the mutant table run against its tests |
| `make synth` | synthesis of the full design on ASAP7 |
| `make pnr` | layout of every unit under 40,000 cells, the derandomizer and the decision engine, and of the mapper at 76 of its 418 positions, from one config and constraint file, equivalence of its netlists, and a netlist simulation; the whole mapper and the readout pipeline are synthesized and checked for equivalence only |

The commands of the simulator, synthesis, the router and the equivalence
check are kept in `tools/` (see `tools/README.rst`).

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latest link's word 8 to result word 0, smallest release latency | at most 40 cycles, same for every crossing and skew | 29 cycles for every crossing of 10 skew patterns | `make test` (`rt_latency`, `rt_latency_2`) |
| release to result word 0 | fixed | 34 cycles on every checked frame; proved for the path from the mapper input | `make test`, `make formal` |
| readout port use at the acceptance load (3 + 5 slices, accepts every 40 crossings on average, tready low 20%) | no lost, duplicated or reordered event, busy before truncation | 78% of cycles with an event waiting carry a word, 0 truncated, 0 lost | `make test` (`ro_acceptance`) |
| line and branch coverage of the RTL, test plan cover points | 90% of lines and branches, every cover point | 98.8% of line points, 99.8% of branch points, 92 of 92 cover bins, no exclusions | `make coverage` |
| formal proofs (ordering, spacing, fixed latency) | proved at small sizes | 18 of 18 tasks pass; the bounded ones are listed below | `make formal` |
| mutants (30 deliberate one-line faults, each applied to a copy) | every one caught or proved equivalent, at most two waived | 27 caught, 1 proved equivalent, 2 waived | `make mutants` |
| full design at 400.8 MHz on ASAP7 | no negative slack | 535,351 cells, +32 ps by the synthesis estimate | `make synth` |
| tower mapper | (design review) | 290,284 cells, +840 ps before buffering | `make synth` |
| unit layouts | routed, no DRC, no negative slack at both corners | met for control, link receiver, output formatter, sum engine, object selector, decision engine and the mapper at 76 of 418 positions; the aligner and derandomizer fail (below) | `make pnr` |

`doc/implementation.rst` has the synthesis and layout tables, and
`formal/README.rst` the proofs.

## Known issues

- Test-pattern playback and spy capture are not built yet.
- `make pnr` does not pass. The aligner's layout leaves 574 router DRC
  violations at the pins of its register-file macros, so it has no clean
  layout or post-route timing. The derandomizer routes clean but misses setup
  (-36 ps) and hold (-535 ps) at its input ports, whose 100 ps minimum budget
  is far below its own clock-tree delay, and the equivalence check of its
  netlist gives no answer.
- The whole mapper (282,853 cells) has no layout. Its detailed routing still
  had 155,759 violations when the run was stopped after 40 minutes. It is
  laid out at 76 of its 418 positions, which holds every RTL line but not the
  full fan-out of its shared nets.
- The readout pipeline is over 40,000 cells and has no layout. The readout
  pipeline and derandomizer show negative slack into macro pins before
  buffering; no layout of the pipeline confirms or clears it.
- The aligner's release-order proof is bounded at 24 cycles (its release
  spacing proof is unbounded). The derandomizer's ordering proof is bounded
  at 34 cycles, in which only the first event leaves, so the order of later
  events is checked only by the bound checker in simulation.
- A bunch-counter reset anywhere but at the end of the orbit leaves the
  receivers' tags newer than the local bunch number, so the links release
  zeros until their buffers overflow and realign them.
- Mutants M08 and M19 are waived as equivalent in the block, each with its
  reason in the table.
