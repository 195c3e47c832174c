# Burnisher-CP

Burnisher-CP is a 12-link electron, photon and tau cluster processor for a
collider calorimeter trigger. Every bunch crossing it evaluates 128 sliding
4x4x2 tower windows against 16 threshold sets, sends up to eight sorted trigger
objects in a 640-bit result frame at a fixed latency, finds jets and forms
energy sums on the same towers for a second frame in the same cycles, and
keeps a 256-crossing readout pipeline that trigger accepts drain over
AXI4-Stream. The RTL is
Verilog-2005 for one 400.8 MHz clock on ASAP7 with its SRAM macros.

```
 12 links ─> playback ─> link_rx x12 ─> link_align ─┬─> tower_map ─┬─> sum_engine ─┬─> decision
 (64-bit,    mux   ^                       ^        │        │     │               │       │
  10 words/        │ patterns              │        ├─> spy  │     └─> energy      └─> jet <┤
  crossing)        │                       │        │        v           │              │   v
                   │                       │        └─> readout_pipe <─ out_format <────┴─ object_sel
 timing ─────> control ────────────────────┘                 │              │
 AXI4-Lite ──> control ─ register bus ─> all units           v              └─> result and jet frames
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
- Jet finder on the same 128 windows: 4x4x2 jet ET from the window sums,
  the cluster path's local maxima, eight jet sets with per-eta 15-bit
  thresholds and a jet or core size bit, one jet per 2x2 group, top eight by
  jet ET. Energy sums of the 256 core towers with per-eta noise cuts: ET,
  and Ex and Ey from run-time signed cos and sin weights per phi row. Both
  leave in a CRC-protected jet frame on a port of their own, in the cycles
  of the result frame.
- Readout pipeline addressed by crossing, derandomizer with truncation and
  busy, packed tower slices, and 0 to 5 six-word jet slices per accept.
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
| `make pnr` | layout of every unit, whole except the mapper, which is laid out at 76 of its 418 positions, from one config and constraint file; equivalence of each synthesized and routed netlist and of the whole mapper's synthesized netlist; and two simulations of the full synthesized netlist |

The commands of the simulator, synthesis, the router and the equivalence
check are kept in `tools/` (see `tools/README.rst`).

## Measured results

Release 1.1, which adds the jet finder, the energy sums and the jet frame
(interface version 0x00010100). The figures below come from one run of the
CI script on a clean clone of this release and from the steps of `make pnr`
that this release changed, run unit by unit rather than in one call. Where
that CI run had not finished a step when these figures were taken, the row
says so.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latest link's word 8 to result word 0, smallest release latency | at most 40 cycles, same for every crossing and skew | 29 cycles for every crossing of 10 skew patterns, and of played patterns with skews up to 64 cycles | `make test` (`rt_latency`, `rt_latency_2`, `pb_delay`) |
| release to result word 0 | fixed | 34 cycles on every checked frame; proved for the path from the mapper input | `make test`, `make formal` |
| jet frame against result frame | same cycles, so the same latency | jet word 0 in the cycle of result word 0 and both ports valid in the same cycles, on every crossing of every top-level run; proved for the path from the mapper input | `make test`, `make formal` |
| readout at the acceptance load (3 + 5 slices, accepts every 40 crossings on average, tready low 20%) | no lost, duplicated or reordered event, busy before truncation | 75% of cycles with an event waiting carry a word, 0 truncated, 0 lost; busy checked against its rule in every cycle of every run | `make test` (`ro_acceptance`) |
| the same load with 5 jet slices | no lost, duplicated or reordered event, busy before truncation | 74% of cycles with an event waiting carry a word (79% under Verilator), 0 truncated, 0 lost, busy not raised | `make test` (`ro_acceptance_jets`) |
| unit and top-level runs, under the simulator and Verilator | all pass | 260 runs under each simulator, no known issue; all 260 pass under the simulator, and under Verilator 212 had passed and none failed when the figures were taken | `make test` |
| line and branch coverage of the RTL, test plan cover points | 90% of lines and branches, every cover point | not yet measured on this release (its run waits for the Verilator runs); 99.0% of line and 99.9% of branch points in release 1.0 | `make coverage` |
| formal proofs (ordering, spacing, fixed latency) | proved at small sizes | 19 of 20 tasks pass, the fixed-latency proofs now with the jet frame and the derandomizer order proof with jet slices; the derandomizer order cover ran past the former 15-minute limit beside the other CI steps and passed when rerun alone under the 30-minute limit (11 minutes on a loaded machine) | `make formal` |
| mutants (deliberate one-line faults, each applied to a copy) | every one caught or proved equivalent, at most two waived | 56 rows: M48 proved equivalent, M49 killed by the energy checker, M56 and M19 waived, M11 gone; the full table run had not finished | `make mutants` |
| full design at 400.8 MHz on ASAP7 | no negative slack | 646,790 cells, +48 ps by the synthesis estimate | `make synth` |
| tower mapper | (design review) | 285,599 cells, +727 ps before buffering | `make synth` |
| unit layouts | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, both netlists equivalent | met by all twelve units, the mapper at 76 of its 418 positions; the jet finder (41,303 cells) is laid out whole | `make pnr` |
| full synthesized netlist | one top-level test, every control output known after reset from unknown state | both pass, 167 result and 167 jet frames checked | `make pnr` |

`doc/implementation.rst` has the synthesis and layout tables, and
`formal/README.rst` the proofs.

## Known issues

- The whole mapper (282,853 cells) has no layout. Its detailed routing still
  had 155,759 violations when the run was stopped after 40 minutes. It is
  laid out at 76 of its 418 positions, which holds every RTL line but not the
  full fan-out of its shared nets.
- The derandomizer, the readout pipeline and the control unit meet hold at
  their inputs only with the PDK's hold buffers, which the layout hooks take
  off the don't-use list for hold repair. The thinnest margin is 14 ps of
  setup at WC in the derandomizer, on a counter path through hold buffers.
- The link receivers, the sum engine and the reduced mapper were not laid
  out again for this release, because their RTL has not changed since
  release 1.0.
- The bunch-counter recovery takes the release latency active in P0(n) + 4.
  A bcr in the crossing whose P0 + 4 is the token crossing's release cycle,
  after a commit that raises the latency, is recovered with the old latency
  while crossing n - 2 is already released with the new one, so its frames
  can reach the fresh hunt and the links stay zeroed until their buffers
  overflow (nine crossings in a probe with 44 to 64 cycles). The recovery
  bound excludes a commit pending from crossing n - 2, so the specification
  holds, but the rule could take the latency that releases crossing n - 2.
- With five jet slices an event at the acceptance load is 307 words, 96% of
  what the readout port carries at 80% ready, so busy rises more often and
  an accept source that keeps accepting after busy can see truncated
  events. The derandomizer bench's load run without busy control truncated
  12 of 1,037 accepts with five jet slices and 1 of 1,049 without them.
- The readout pipeline sends jet slice k only together with result slice k.
  Other arrival orders of jet copies reach the derandomizer only in its own
  bench.
- The object selector's move onto the shared ranking module is checked by
  its bench, the top-level runs and 200,000 cycles of side-by-side
  simulation against the earlier module, not by an equivalence proof, which
  gave no answer in 25 minutes.
- Four specification points were settled after the model and the design
  disagreed, so their tests are not independent checks: when an emptying
  takes effect relative to a release, BCN_OK on a CRC-bad frame, masked
  positions raising no link error, and a resync of a receiver that is not
  locked giving no RESTART.
- The order proofs hold at small sizes only. The derandomizer's cuts the
  store contents to zero, so tower packing and the data words are checked
  only in simulation, and its progress proof is bounded.
- The netlist simulation runs no playback or spy traffic.
- Mutants M19 and M56 are waived as equivalent in the block, each with its
  reason in the table. M08, waived in release 1.0, is now killed by the
  readout pipeline's own bench. M45 is proved equivalent only from reset,
  because it changes the reset value of a register that is loaded before it
  is read. Mutant M11 no longer applies, because a size parameter of the
  mapper changed its line.
