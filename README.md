# Burnisher-CP

Burnisher-CP is a 12-link electron, photon and tau cluster processor for a
collider calorimeter trigger. Every bunch crossing it evaluates 128 sliding
4x4x2 tower windows against 16 threshold sets, sends up to eight sorted trigger
objects in a 640-bit result frame at a fixed latency, finds jets and forms
energy sums on the same towers for a second frame in the same cycles, and
keeps a 256-crossing readout pipeline that trigger accepts drain over
AXI4-Stream. Ten strip links carry the em layer of the window cores at four
times finer eta granularity, and em-mode threshold sets can require a compact
shower shape. A pile-up estimate per eta ring, formed from the crossing's own
towers, can be subtracted before any sum. Two side inputs and a side output
join chips into a sorting tree, so that the root sends the eight largest
objects of every chip below it. The RTL is Verilog-2005 for one 400.8 MHz
clock on ASAP7 with its SRAM macros.

The pulse processor (`bcp_pulse_top`) is a companion block in the same
repository. It takes the digitized pulses of 48 calorimeter channels, finds
the crossing of each pulse with a five-tap filter and a peak test, calibrates
it to a 10-bit tower ET and sends one tower link frame per crossing in the
format that a Burnisher-CP tower link receives, so twelve of them feed one
Burnisher-CP.

```
 12 links ─> playback ─> link_rx x12 ─┐
 10 strip links ───────> link_rx x10 ─┴> link_align ─┬─> tower_map ─┬─> pileup ─┬─> sum_engine ─┬─> decision
 (64-bit,    mux   ^                       ^         │              │           ├─> energy      │    ^   │
  10 words/        │ patterns              │         ├─> strip_map ─┘           └─> shape ──────┼────┘   │
  crossing)        │                       │         ├─> spy  │                                 └─> jet <┤
                   │                       │         │        v                                      │   v
                   │                       │         └─> readout_pipe <──────── out_format <─────────┴─ object_sel
 timing ─────> control ────────────────────┘                  │                    │
 AXI4-Lite ──> control ─ register bus ─> all units            v                    └─> result and jet frames
                                                           derand ─> AXI4-Stream readout, busy
 2 side links ─> link_rx x2 ─> side_align ─> side_merge ─> side frames, readout_pipe
                                   ^
                                   └─ own list from object_sel
```

```
 48 channels x 10-bit samples ─> sample (+ playback) ─> filter x6 lanes ─> peak ─> calib ─> frame ─> one tower link
 timing, AXI4-Lite ──────────> control (tables, commit, marked frames, spy, counters) ─┘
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
- Fine em strips: ten strip links with the tower links' framing, lock, CRC,
  tagging, error counters and resync, each enabled by STRIP_ENABLE (a
  disabled strip link changes nothing). A strip map from 160 link groups to
  the 153 core positions with masks, zeroing and probation, and a shape unit
  that forms, for every window, the concentration, width and hadronic
  fraction codes by restoring division. Each em-mode set can require, per
  eta bin, a minimum concentration, a maximum width and a maximum hadronic
  fraction. The shape codes move the decision stage and everything after it
  two cycles later for every setting. The strip links are read out in 0 to 5
  packed strip slices per accept at the tower offset, which share the tower
  store, and they play and are spied like the tower links.
- Pile-up subtraction per eta ring and layer: the mean of the ring's live
  core towers, each clamped to CEIL, scaled by SCALE / 128 plus OFFSET
  (per layer and eta bin), is subtracted from all 19 towers of the ring,
  and saturated towers stay saturated. Every sum, test, jet and energy sum
  uses the corrected towers, while local maxima are found on the raw ones
  so that neighboring chips agree. The four stages of the subtraction move
  everything after the tower mapper four cycles later for every setting.
- Cross-chip sorting over two side links (links 22 and 23) with the tower
  links' framing, lock, CRC, error counters, resync, playback and spy. Each
  enabled side input has an elastic lane released at S(B) = R(B) + 39 +
  SIDE_DELAY (0 to 511 cycles) with a fixed 64-cycle skew limit and
  probation. The chip's own list waits in a 64-crossing list buffer, and the
  top eight of up to 24 objects are chosen in the side order (key, chip ID,
  group, input, position), with saturating multiplicities, overflow and a
  tree error flag. The side frame leaves on its own port with word 0 in
  S(B) + 16 for every crossing. With SIDE_ENABLE, SIDE_DELAY, CHIP_ID and
  SIDE_SLICES at reset, every result frame, jet frame, event and latency is
  that of interface 1.3, and the side port carries the chip's own list. Side
  frames are kept in a side pipeline row of their crossing and read out in 0
  to 5 nine-word side slices per accept after the jet slices.
- Readout pipeline addressed by crossing, derandomizer with truncation and
  busy, packed tower and strip slices, and 0 to 5 six-word jet slices per
  accept.
- AXI4-Lite register file with shadowed tables that commit on a chosen
  crossing.
- Test-pattern playback of up to 25 looped frames on every link, with the
  local bunch number and a fresh CRC or raw, and a per-link delay to play
  skew. Spy capture of the frames the aligner releases, for up to 25
  crossings from a chosen bunch number.
- Pulse processor: eight sample words a crossing at a programmed
  SAMPLE_PHASE, with missing, short, doubled and out-of-phase words making a
  crossing bad; a five-tap filter per channel with signed 6-bit
  coefficients, exact in 19 bits, six channels a cycle on rotating lanes; a
  peak where f(n) > f(n - 1) and f(n) >= f(n + 1); pedestal, gain and noise
  cut to a 10-bit ET limited at 1023; saturated pulses placed by their
  leading edge, with runs extended over nearby saturated samples; every
  frame whose window from n - 4 to n + 3 holds a bad crossing sent with its
  CRC inverted, so Burnisher-CP counts a CRC error and zeroes that link for
  that crossing alone; word 0 of the frame of crossing n in P0(n + 3) + 22
  for every crossing and setting; shadowed per-channel tables that commit by
  output crossing; 25-crossing playback of sample words, and spy capture of
  sample words and output frames.

The port and register specification is `doc/interface.rst`, the design
description `doc/design.rst`, and the design review `doc/design_review.rst`.
The register header for software is `include/bcp_regs.h`. The pulse
processor has its own specification (`doc/pulse_interface.rst`), design
description (`doc/pulse_design.rst`), file list (`rtl/bcp_pulse.f`) and
register header (`include/bcp_pulse_regs.h`).

## Build and test

The test command, which CI runs, is

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the shipped build), `test`
(every unit and top-level bench under the simulator and under Verilator),
`elab` (the synthesis tool's elaboration check: no latch, loop, undriven or
multiply driven net), `coverage`, `formal` and `mutants`, one make job per
run line, proof task and mutant row, with the longest started first.
`.ci/run` prints the wall time and the core count of the run. Other targets:

| target | what it does |
| --- | --- |
| `make unit U=NAME` | one bench (`dv/unit/NAME`, `top`, `chain`, `pulse` or `system`) under both simulators |
| `make coverage` | line and branch coverage of the RTL from the Verilator runs |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | the mutant table run against its tests |
| `make synth` | synthesis of the full design and of the pulse processor on ASAP7 |
| `make pnr` | layout of every unit, whole except the mapper, which is laid out at 76 of its 418 positions, from one config and constraint file, and the pulse processor whole with a constraint file of its own; equivalence of each synthesized and routed netlist and of the whole mapper's synthesized netlist; two simulations of the full synthesized netlist and one of the pulse processor's |
| `make header-check` | compiles the register header and checks its addresses and reset values |

The commands of the simulator, synthesis, the router and the equivalence
check are kept in `tools/` (see `tools/README.rst`).

## Measured results

Interface 1.4: interface 1.3 with cross-chip sorting over side links, side
rows and slices in the readout, side playback and spy, and the pulse
processor beside it. The run, coverage, formal, mutant and CI-time figures
come from one `.ci/run` on a clean clone of the final tree with an empty
HOME, on 8 cores. Synthesis and layout figures come from the targeted runs
that each row names, one target at a time.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latest link's word 8 to result word 0, smallest release latency | at most 40 cycles, same for every crossing and skew | 35 cycles for every crossing of 10 skew patterns, and of played patterns with skews up to 64 cycles; a late enabled strip link counts; the same with pile-up subtraction on | `make test` (`rt_latency`, `rt_latency_2`, `pb_delay`, `rt_strip_latency`, `pu_latency`, `pu_latency_2`) |
| release to result word 0 | fixed | 40 cycles on every checked frame, with strip links and the pile-up tables at reset and in use; proved for the path from the mapper input through the pile-up unit, the strip mapper and the shape unit | `make test`, `make formal` |
| jet frame against result frame | same cycles, so the same latency | jet word 0 in the cycle of result word 0 and both ports valid in the same cycles, on every crossing of every top-level run; proved | `make test`, `make formal` |
| pile-up subtraction | as specified, every tower of every ring of every crossing | every result and jet frame of every top-level run checked against the model with the subtraction, including the worked examples, every field at 0, 1 and its maximum per layer, n from 0 to 16, zeroed links, edge clusters with raw declustering and commits around an accept; the unit's rings checked tower by tower in its own bench | `make test` (`pu_*`, `dv/unit/pileup`) |
| shape codes and tests | as specified, every window of every crossing | every result frame of every top-level run checked against the model with its shape codes; the shape unit's codes checked window by window in its own bench | `make test` (`rt_shape_*`, `rt_strip_*`, `pu_shape`, `dv/unit/shape`) |
| readout at the acceptance load (3 + 5 slices, accepts every 40 crossings on average, tready low 20%) | no lost, duplicated or reordered event, busy before truncation | 100,000 crossings a run: 2,519 (simulator) and 2,466 (Verilator) accepts at a measured mean spacing of 39.70 and 40.56 crossings (checked against 40 +- 1.5, shortest spacing 4), 77% and 77% of cycles with an event waiting carry a word, 0 events truncated, none lost, every event compared; busy checked against its rule in every cycle of every run | `make test` (`ro_acceptance`) |
| the same load with 5 jet slices | no lost, duplicated or reordered event, busy before truncation | the same accepts, 79% of cycles with an event waiting carry a word, 0 truncated, 15 (simulator) and 0 (Verilator) accepts met busy | `make test` (`ro_acceptance_jets`) |
| unit and top-level runs, under the simulator and Verilator | all pass | 1,290 runs, 645 under each simulator, all passed in the clean-clone CI run; no run is listed as a known issue | `make test` |
| side frames | word 0 in S(B) + 16 for every crossing, every object, flag and multiplicity as specified | every side frame of every top-level run checked word by word and by cycle against the model, including equal keys and chip IDs on all three inputs, SIDE_DELAY 0 and 511 and changes between them, faults, disabled inputs, a bcr inside the orbit and latency changes; a chain of two chips in one bench with every frame of both checked; timing resyncs in every phase while side inputs are live, one every crossing at LATENCY 255 and SIDE_DELAY 511 with both side inputs played, and two bursts of 8 to 12 resyncs at the longest side schedule with every lane counter checked (no overflow); proved from the side release S on (lane word w in S + 2 + w, word 0 in S + 16), with the release in S(B) itself and the release spacing not proved | `make test` (`side_*`, `pb_side_*`, `chain_*`), `make formal` (`latency/side_align`, `latency/side_merge`) |
| readout with side slices | no lost, duplicated or reordered event, busy before truncation | every event of every top-level run checked; with 3 tower, 5 result and 5 side slices at the acceptance load 33 of 2,469 (simulator) and 34 of 2,492 (Verilator) events were truncated, each after busy rose, none short only by the side entries and none lost, and with a source that stops on busy at SIDE_DELAY 511 busy rose and no event was truncated or lost | `make test` (`ro_side_*`) |
| line and branch coverage of the RTL, test plan cover points | 90% of lines and branches, every cover point | 99.0% (908 of 917) of line and 99.9% (1,629 of 1,630) of branch points, no exclusions, and 983 of 983 cover bins in the clean-clone CI run. The pulse processor's files alone: 142 of 142 line and 268 of 268 branch points from their unit benches | `make coverage` |
| formal proofs (ordering, spacing, fixed latency) | proved at small sizes | 35 of 35 tasks pass in the clean-clone CI run: the fixed-latency proofs on the R + 40 schedule, the side aligner's port and hold proofs with its flush map and the side merge's, the order, spacing and progress proofs with side slices (progress bound 68 cycles), and the pulse processor's output cycle | `make formal` |
| mutants (deliberate one-line faults, each applied to a copy) | every one caught or proved equivalent, at most two waived | 261 rows in the clean-clone CI run: 218 killed, 33 proved equivalent, M19 and M56 waived, and M07, M10, M30, M44, M65, M70, M176 and M249 no longer apply because their lines changed. M257 to M262 are drawn over the side aligner's flush map | `make mutants` |
| CI time (`.ci/run` on a clean clone) | about 30 minutes | Not met: 3,176 s on 8 cores, with an empty HOME, for the whole of `make ci`. The longest jobs are three mutant rows that end in an equivalence proof (M256 2,005 s, M26 1,476 s, M48 1,446 s) and the four acceptance runs under Verilator (750 to 950 s each). Every job records its wall and CPU seconds (`make job-times`), and `make ci` starts the longest jobs first from `.ci/job-times.txt`, which holds the times of that run | `make ci` |
| full design at 400.8 MHz on ASAP7 | no negative slack | 1,235,168 cells, +10 ps by the synthesis estimate, on the tree with the side flush map (worst path inside the pile-up unit) | `make synth` |
| unit layouts | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, both netlists equivalent | met by all 17 units laid out, the strip mapper (105,729 cells), the shape unit (81,823) and the pile-up unit (99,878) whole, the mapper at 76 of its 418 positions. Laid out again with the input delays from the netlist's sources, and the side aligner with its flush map: receiver 1,630 cells (+305.7 ps setup WC, +11.2 ps hold BC), link aligner 45,219 (+93.0, +16.4), control unit 157,678 (+46.9, +11.1), readout pipeline 79,075 (+9.1, +6.6), derandomizer 65,612 (+30.5, +23.4; hold at WC +0.5), side aligner 23,210 (+310.1, +20.0). Earlier layouts: side merge 23,437 (+626.6, +12.1), object selector 27,417 (+733.2, +15.7), decision engine 95,264 (+743.1, +3.1), jet finder 43,710 (+850.1, +7.7), mapper at 76 positions 79,058 (+1,101.8, +7.3) | `make pnr` |
| minimum input delay of each unit input from its timing startpoints in the synthesized netlist: the driving unit's earliest clock arrival less 30 ps plus 32 ps, or 145 ps where a chip pin reaches it through logic | (port budget of the units) | table generated by `make unit-drivers` from the netlist of `make synth`; five units' inputs got earlier (the link aligner's `timing_resync` and `s_xing_*`, the readout pipeline's `s_xing_*`, the side aligner's `s_bcr_recover` and the control unit's `s_readout_busy` now 145 ps, the receiver's `resync` 100.5 ps); the six units above meet setup and hold at WC and BC with them, with no hold fix beyond the layout's own repair (doc/implementation.rst) | `make synth`, `make pnr` |
| full synthesized netlist | one top-level test, every control output known after reset from unknown state | both pass with every port of the block connected (strip and side inputs unknown in reset and idle after it; every valid, sof, ready and busy output and `m_side_data` checked), 167 result, 167 jet and 166 side frames checked | `make pnr` |
| pulse processor frames | every frame as specified, word 0 of crossing n in P0(n + 3) + 22 | every output cycle of every pulse bench run checked against the pulse model, written from the specification alone: flat tops, a bad crossing at each offset from -4 to +4 of a peak, saturated runs 1 to 4 crossings apart, SAT_HIGH, SAT_LOW and NOISE_CUT one below, at and one above, ET at and above 1023, commits of every table field and of SAMPLE_PHASE, faulty sample words at SAMPLE_PHASE 0 and 9, masked channels, a resync in every phase, playback, spy, reset in mid-traffic, and resets of one cycle on every slot cycle at every SAMPLE_PHASE and at random points, with the bound checkers of every pulse unit on; 26 of 26 runs pass under both simulators | `make test` (`pulse/*`) |
| pulse processor output cycle | fixed for every crossing and setting; at most 16 cycles from the last sample word of n + 3 | proved: word 0 in P0(m) + 22 of every sent slot and the ten words after it, for every SAMPLE_PHASE, table, playback setting, commit and resync, against the harness's own record of the crossings. The last sample word of n + 3 comes 15 - SAMPLE_PHASE cycles before, so 6 to 15 cycles | `make formal` (`latency/pulse`) |
| twelve pulse processors feeding Burnisher-CP | every result frame as Burnisher-CP's model gives it from the pulse model's frames | 7 of 7 system runs pass under both simulators: random pulses, a missing sample word on each pulse processor in turn reaching Burnisher-CP as a CRC error that zeroes that link for that crossing only, and a resync of both blocks in every phase | `make test` (`system/*`) |
| pulse processor layout | as for the units | 74,322 cells, laid out whole, setup +457.7 ps at WC, hold +9.0 ps at BC, 0 router DRC violations, both equivalence checks pass, and the synthesized netlist passes its bench from an unknown state with 37 frames checked | `make synth`, `make pnr` |

`doc/implementation.rst` has the synthesis and layout tables, and
`formal/README.rst` the proofs.

## Known issues

- The side aligner's active SIDE_ENABLE output is unread in the top level,
  because control masks the side errors by the lanes' keep flags. The side
  playback drop decision in control is 224 ps short by synthesis with ideal
  clocks and meets setup in the unit's layout, and its side spy's
  sequence-number compare is not behind a register stage.
- The fixed output cycle S(B) + 16 is proved from the side release S on:
  the side aligner's lane words in S + 2 + w and the side merge's word 0 in
  S + 16. Both proofs assume releases at least ten cycles apart, and that S
  is S(B) of each crossing for every SIDE_DELAY with drops is stated in the
  harness but stayed undecided after ten minutes, so it rests on the
  top-level runs and the side aligner's bound checker.
- The top-level model records nothing for a crossing that a restarting strobe
  in phase 6 ends after its close, so it counts no timing error and makes no
  `bcr` resync there, where the interface specification (section Collisions)
  counts both. No top-level run combines such a restart with a missing strobe
  or a moving `bcr` in the ended crossing. The control bench runs
  `resync_phase6` and `resync_phase6_b` check the rule against their own
  model, and the system runs `system_resync` and `pulse_system_resync` read
  neither design's TIMING_ERRORS.
- The side lane flush at Fs changes a side frame only where frames of the
  first crossings after a restart arrive before Fs - 2. Of the resync runs
  only `side_resync_phases_slack` has such frames, and a model without the
  flush still passes `pb_side_resync_max_frames`, `side_resync_phases` and
  `side_resync_phases_511`. In `pb_side_resync_max_frames` input B, whose
  slot samples reach the queue depth, plays too late to be used, so a side
  play queue one or two samples short would be shown by the bound checkers
  rather than by the frames. A model that keeps only 112 samples of input A
  does fail the run.
- An empty side slice and the side frame of a crossing with bunch number 0,
  no flag and no object are both nine zero words. The event format tells
  them apart only through the result slice of the same index and header bit
  44.
- The minimum input delay of each unit input comes from its timing startpoints
  in the full synthesized netlist (`make unit-drivers`): the earliest clock
  arrival of the unit that holds the starting register, less 30 ps, plus
  32 ps clock to output, or 145 ps where a chip pin reaches the input through
  logic. An input that synthesis dropped or merged takes the smallest value of
  its unit's other inputs. The receiver, link aligner, control unit, readout
  pipeline, derandomizer and side aligner were laid out with these values.
  The output formatter, the energy unit, the shape unit and the strip mapper
  were laid out with 145 ps on every input, and the inputs of the formatter,
  the energy unit and the strip mapper now get less, so no layout shows
  their hold at those inputs. The clock arrivals in the constraint file are
  those of the earlier layouts. The reduced mapper and the side aligner now
  start 10.3 ps and 3.6 ps sooner at BC, so the inputs that they drive are
  timed later than the rule asks (the receiver's `resync` and the control
  unit's side inputs keep 79.1 ps and 69.5 ps of hold slack at BC). The
  derandomizer, the readout pipeline, the control unit and the link aligner
  meet hold at their inputs only with the PDK's hold buffers, which the
  layout hooks take off the don't-use list, and the derandomizer meets hold
  at WC by 0.5 ps (`s_tcopy_data` into a memory).
- The readout pipeline's result and jet frame inputs reach their staging
  registers through long chains of hold buffers, so its setup repair aims at
  150 ps, and the unit meets setup at WC by 9.1 ps only.
  Registering these ports at the unit's input would remove the chains, at the
  cost of a cycle in the row writes.
- The requirement that accepts are never dropped is not met. An accept that
  finds the 64-entry event queue full is lost: LOST counts it and the header
  of the next accepted event flags it, but it leaves no event. The queue fills
  only when 64 events wait, which needs the readout port held off while the
  accept source goes on past `readout_busy` (`ro_queue_full` holds
  `m_readout_tready` low with an accept every fourth crossing, and the 65th
  and later accepts are lost). A source that stops within BUSY_EVENTS
  accepts after busy rises never meets it.
- A timing resync that ends an accepted crossing after seven cycles lets the
  strobe of the next accept come before the first is decided, so busy does not
  yet count the first accept's entries. An accept source that obeys busy can
  then send one accept more than BUSY_EVENTS and see it truncated. Busy still
  rises before any truncation. No test covers it.
- With one strip slice an event at the acceptance load is about 359 words,
  more than the port carries at 80% ready, so that load truncates some
  accepts, each with busy high at its strobe. Strip slices are for runs at
  lower accept rates.
- Hold at BC is met by 6.6 ps in the readout pipeline, 3.1 ps in the
  decision engine, 7.3 ps in the reduced mapper, 7.7 ps in the jet finder
  and 8.0 ps in the sum engine, below the margin that hold repair aims at.
  The pile-up unit meets setup at WC by 6.1 ps.
- The whole mapper (283,154 cells) has no layout. Its detailed routing still
  had 155,759 violations when the run was stopped after 40 minutes. It is
  laid out at 76 of its 418 positions, which holds every RTL line but not the
  full fan-out of its shared nets.
- The full-design synthesis meets the clock by 9 ps by its estimate. With
  ideal clocks and before repair, paths into several units are negative by
  that synthesis (the new record decision from `s_timing_valid` into the
  control unit's side playback queue by 454 ps), and each of these units
  meets them in its own layout. No layout times a path across two units.
- Stage 3 of the pile-up unit takes the selected table entries on the token
  crossing and the active ones otherwise. Under the commit rule both hold the
  same values then, so reading the active entries alone would be simpler.
- The netlist simulation writes no PU_TABLE entry, so the subtraction with a
  table in use has not run on a netlist. The cover bin of a clamped tower
  counts a tower above CEIL even where the clamp leaves S unchanged.
- No top-level run makes a bcr recovery while strip links are enabled, and
  the case table of `rt_bcr_commit` was not worked out again for the commit
  completion six cycles later than in release 1.1, two cycles for the shape
  codes and four for the pile-up subtraction. Only its check of the
  completion cycle follows the new schedule.
- With five jet slices an event at the acceptance load is 307 words, 96% of
  what the readout port carries at 80% ready, so busy rises more often and
  an accept source that keeps accepting after busy can see truncated
  events. The derandomizer bench's load run without busy control truncated
  12 of 1,037 accepts with five jet slices and 1 of 1,049 without them.
- The derandomizer bench sends the result and jet frames in the cycles of
  release 1.1, six cycles before the block does. The readout pipeline bench
  and the top-level runs use the block's schedule.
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
  locked giving no RESTART. For the strip map, the masked position's link
  error was settled the same way, before its RTL was written. The rule that a
  CRC-bad frame ends a row of bunch-number errors was settled the same way
  later: the receivers always followed it, and the top-level model did not.
- The order proofs hold at small sizes only. The derandomizer's cuts the
  store contents to zero, so tower and strip packing and the data words are
  checked only in simulation, and its progress proof is bounded. The
  aligner's keeps one of the ten strip lanes and does not prove MISSING and
  RESTART at the release that opens a strip lane.
- The netlist simulation runs no playback, spy or readout traffic, so the
  strip readout and the strip playback are not run on a netlist.
- Mutants M19 and M56 are waived as equivalent in the block, each with its
  reason in the table. M45 and M62 are proved equivalent only from reset,
  because each changes the reset value of a register that is loaded before
  it is read. Rows M10, M23, M44, M65, M70 and M176 no longer apply, because
  their lines changed. An equivalent row is first tried by Yosys's own
  equivalence passes, with every register of the unit cut into a state input
  and a next-state output matched by name, and with undefined values kept
  undefined. That proof holds from any common start state. Rows whose proof
  needs start values (M45, M62 and M152) go straight to eqy, and eqy also
  proves a row whose registers differ in name or whose first proof does not
  end within three minutes. The report line names the method. An eqy run
  that crashes, is killed or leaves a partition in error is reported as
  ERROR. M152 is proved from its start state in about 13 minutes. M167,
  M169, M171 and M177 are proved with the shared ring entries and the loop
  counters left unmatched and each net proved whole. M177 takes about 17
  minutes of process time.
  M183 and M185, extra passes of two loops of the side merge, take about
  10 minutes of process time each. M185 reads past the end of two vectors,
  and its proof holds for the way Yosys reads those unknown bits, which drops
  the extra term.
- The side merge was laid out with the link receiver's clock arrival on its
  inputs from the side aligner (44.8 ps), before the aligner had a layout.
  The aligner's layout gives 100.5 ps, so the side merge's layout has more
  hold delay there than the rule asks. The side merge's own arrival is in the
  constraint file, but no unit input takes it yet.
- M194, a wider drop subtraction in the side aligner, is proved equivalent
  from reset with the distance to the drop limit left unmatched, after that
  distance was made to stop at zero. M197, an extra pass of the side
  aligner's probation loop, is proved with the loop's temporaries left
  unmatched. M221, the reset value of the side capture's word index, is
  proved from reset on the side capture alone.
- The pulse processor is 74,322 cells and is laid out whole, past the
  40,000 cells above which the other units are laid out at reduced size,
  because it has no size parameter. It meets hold at BC by 9.0 ps, below
  the margin that hold repair aims at.
- Pulse processor cases that no run makes: playback across a resync that
  ends a crossing whose slot had begun, ARM between the first strobe and the
  first record, dropped frame slots among the first three crossings, and a
  register write and read accepted in the same cycle (the shared bus master
  makes one transfer at a time). The pulse control bench does not reach
  counter saturation at 65,535, and its bound checkers were not shown to
  fire on a planted bug. The gate-level pulse bench runs no register write,
  playback, spy, commit, resync or bad crossing.
- Mutant M249 of the pulse control unit no longer applies, because its line
  changed when the control began to take a commit only at the record of its
  target; M255 and M256 were drawn over the changed lines.
- M256, a wider zero pad of the pulse control's table rows, is proved
  equivalent by eqy over 7,187 one-bit partitions, which took about 55
  minutes of wall clock on a loaded machine; the register-cut proof that is
  tried first does not end within its three minutes on that unit.
