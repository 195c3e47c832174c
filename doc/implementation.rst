Implementation
==============

The design is synthesized whole for ASAP7 at 400.8 MHz, with the SRAM macros
behind the memory wrappers and the hierarchy kept at every unit. Every unit
under 40,000 cells, the control unit, the derandomizer, the readout pipeline,
the decision engine and the jet finder are then synthesized alone and placed
and routed whole, and the mapper is laid out at a reduced size (below). Each
layout uses one layout configuration (``syn/config.mk``) and one constraint
file (``syn/bcp.sdc``), and both its synthesized and its routed netlist are
checked against the RTL by the equivalence check. The synthesized full netlist
also runs one top-level test and a reset check in the simulator.

``make synth`` runs the full synthesis. ``make pnr`` runs the unit layouts,
the equivalence checks and the two netlist simulations, and prints one PASS or
FAIL line for each. A missing report, figure or exit code is a failure. Build
output goes to ``build/impl/``. The figures below were taken by running the
steps of ``make pnr`` one unit at a time, each by its own target
(``make build/impl/unit/UNIT/result.txt``, with ``BUILD_DIR`` set to a folder
of its own). ``make pnr`` itself was not run in one call.

Constraints
-----------

Every port has a maximum and a minimum delay. There are no false paths,
multicycle paths or other timing exceptions.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 2,495 ps
   * - clock uncertainty
     - 50 ps setup, 20 ps hold
   * - input delay
     - 748.5 ps maximum (30% of the period), 145 ps minimum
   * - output delay
     - 748.5 ps maximum, -20 ps minimum
   * - output load
     - 2 fF

The minimum input delay stands for a register of a neighbouring unit on the
same chip clock tree, whose clock arrives after that unit's own insertion
delay. It is taken from the earliest clock arrival at a register or macro
clock pin in the layouts of the control unit, the derandomizer and the
readout pipeline, which is 143.1 ps at BC in the control unit. Less a margin
of 30 ps, the skew to which the trees of these units are balanced, for the
difference between the units' clock pins on the chip tree, and plus 32 ps
from ``CLK`` to ``QN`` of the PDK's ``DFFHQNx1`` register at BC (the falling
output at the least slew and load of its table, 5 ps and 0.72 fF), this gives
145 ps. Release 1.1 was laid out with 100 ps. The arrivals below come from the
route report of each unit's target (``make build/impl/unit/UNIT/result.txt``)
in the layouts made with 100 ps, and rise edges are given.

.. list-table::
   :header-rows: 1

   * - unit
     - clock arrival, WC
     - clock arrival, BC
   * - ``bcp_control``
     - 240.4 to 277.8 ps
     - 143.1 to 169.2 ps
   * - ``bcp_derand``
     - 307.5 to 373.2 ps
     - 191.6 to 241.5 ps
   * - ``bcp_readout_pipe``
     - 372.0 to 429.2 ps
     - 212.6 to 266.7 ps

One minimum input delay serves both corners, so hold at WC is timed against
the arrival at BC, although the neighbouring tree is later at WC too. Before
hold repair the worst hold path of each of the three units starts at an input
at WC, and the 45 ps more of input delay moved it by exactly that much. The
inputs of the derandomizer and the readout pipeline still need about 270 ps
and 370 ps of delay at WC. The value assumes that no driving unit has a tree
earlier than 143 ps at BC. The trees of the link aligner, the mapper and the
output formatter, which drive inputs of the readout pipeline, were not
measured at BC, and the chip inputs that reach a unit without a register
(the AXI4-Lite and timing inputs of the control unit, ``m_readout_tready``
and ``rst_n``) come from outside the chip tree. The other units were laid out
with 100 ps and were not laid out again.

The layout runs at the slow corner (WC) for repair and reports both WC and the
fast corner (BC). The link aligner and the decision engine are laid out at
25% core utilization, the readout pipeline at 40% and the derandomizer at
42%, where macros take most of the area. The sum engine is laid out at 12%,
because its 6,807 port bits need a die perimeter of about 650 um, and the
energy unit at 17% for its 4,369 port bits. The other units use 40%.

The macros of the aligner, the derandomizer, the readout pipeline and the
control unit are placed in columns, one at each core edge and pairs back to
back between them, so that every pin edge faces a channel of standard cells.
The rows keep 4 um from a pin edge. In these four units the clock port sits in
the middle of the left die edge and the clock tree is balanced to a skew of
30 ps. The
decision engine's macros are placed by the automatic placer with a 10 um halo.

The trees of the derandomizer and the readout pipeline reach 309 to 376 ps and
372 to 428 ps at WC in their current layouts, so their inputs need a few
hundred picoseconds of delay to meet the 145 ps minimum input delay. In
release 1.0 they reached 399 to 549 ps. Other tree settings were tried in the
router on the placement of an earlier derandomizer layout, where the tree as
set reached 374 to 396 ps. Tree buffers of ``BUFx16f`` with a ``BUFx24`` root
gave 342 to 385 ps, a slew aim of 100 ps gave 361 to 396 ps, and a skew limit
of 60 ps with that slew aim and clusters of at most 80 um gave 367 to 403 ps.
None came near 150 ps, so the tree settings were kept. On the same placement,
hold repair with ``BUFx2`` cells and the buffer limit at 100% added 69,753
buffers and still left -280 ps at WC, while the PDK's hold buffers closed hold
at the placement estimate with 36,492.

In these two units and in the control unit the hold repair after the clock
tree and after global routing runs from layout hooks (``syn/hold_cts.tcl``, ``syn/hold_grt.tcl``)
in place of the flow's own. It may use the PDK's hold buffers (``HB1xp67``
to ``HB4xp67``), which stay on the don't-use list for every other step, and
aims at a hold margin of 25 ps instead of 10 ps. It keeps 60 ps of setup
slack in hand after the tree and 80 ps after global routing. With the 145 ps
minimum input delay the inputs of the three units still miss hold at WC by
180 ps (control unit), 270 ps (derandomizer) and 368 ps (readout pipeline)
after the tree, so the hooks were kept for all three. A trial layout of the
control unit with the flow's own hold repair and ``BUFx2`` cells, run outside
``make pnr`` and without the equivalence checks, met setup and hold at both
corners and routed clean, but with 9,751 hold buffers against 6,602 with the
hooks. The derandomizer and the readout pipeline were not tried without them.

Full-design synthesis
---------------------

Measured by ``make synth`` on the RTL with the jet finder, the energy unit
and the jet frame and slices of the readout units. The slack is the synthesis
estimate of the layout (wires, clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - cells
     - registers
     - area (um\ :sup:`2`)
     - worst setup slack, WC
     - latest path
   * - 646,790
     - 111,943
     - 284,159
     - +48 ps
     - ``rst_n`` to ``s_axil_awready`` (control unit)

The latest path is the reset gating of the AXI4-Lite valid and ready outputs,
which runs from one input port to an output port through the reset net.
Against release 1.0 (584,314 cells, +45 ps) the design grew by 62,476 cells,
most of them in the jet finder and the energy unit.

The per-unit figures below come from the same run. The last column is the
worst path ending at a register or macro pin of the unit, timed with ideal
clocks and wires by fan-out alone, before any buffering. It is pessimistic on
nets of high fan-out, which synthesis buffers later.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um\ :sup:`2`)
     - worst path into the unit, unbuffered
   * - ``bcp_tower_map``
     - 285,599
     - 40,432
     - +727 ps
   * - ``bcp_control``
     - 57,246
     - 24,555
     - +8 ps
   * - ``bcp_decision``
     - 55,377
     - 13,355
     - +848 ps
   * - ``bcp_derand``
     - 47,069
     - 60,297
     - +174 ps
   * - ``bcp_readout_pipe``
     - 44,040
     - 119,232
     - -461 ps
   * - ``bcp_jet``
     - 40,486
     - 5,986
     - +409 ps
   * - ``bcp_link_align``
     - 27,773
     - 7,103
     - +85 ps
   * - ``bcp_object_sel``
     - 27,202
     - 3,830
     - +537 ps
   * - ``bcp_sum_engine``
     - 21,643
     - 3,510
     - +1,139 ps
   * - ``bcp_energy``
     - 14,220
     - 2,067
     - +109 ps
   * - ``bcp_out_format``
     - 4,624
     - 692
     - +170 ps
   * - ``bcp_link_rx`` (each of 12)
     - 1,677 to 1,746
     - 244 to 254
     - -59 ps (link 1), -26 ps (link 7), +3 to +242 ps (others)
   * - top-level logic
     - 937
     - 110
     -

The control unit's 24 memories of 256x64 take 16,854 um\ :sup:`2` of its
area, and the written flags of the twelve playback buffers add 3,072
registers. Its worst unbuffered path runs from a playback lane's word counter
(``word_index_reg``) through the bunch-number and CRC insertion and the CRC
step to ``crc_reg``. The top-level logic holds the playback selects in front
of the twelve receivers.

The mapper's worst path runs between two of its selector tables
(``u_tables.self_sel_reg`` to ``u_tables.shadow_sel_reg``), with 727 ps to
spare before buffering.

The jet finder's worst unbuffered path starts at the decision engine's local
maxima (``local_max_reg``) and ends in the ranking
(``u_rank_sort.new_beats_reg``). The energy unit's runs from a weight register
(``sin_active_reg``) through a multiplier to ``sin_even_product_reg``.

Two units show negative slack before buffering. In the link receivers 1 and
7 the path runs from ``hunt_count_reg`` to ``crc_reg``, and the routed layout
of the receiver meets setup with margin (below). In the readout pipeline, the
tower copy's queue register (``u_imm_fifo.fresh_reg``) reaches the ``ce_in``
pins of the tower copy memories through fan-outs of 21 and 20 and a last gate
driving 36 pins. The layout of the unit meets setup at these pins. The
derandomizer's worst path, which was negative in release 1.0, now runs from
the readout pipeline's jet slice count (``acc_njet_reg``) to ``busy_reg``
with 174 ps to spare.

Unit layouts
------------

Measured by the unit targets of ``make pnr`` (above). Each unit is
synthesized alone, so its cell count differs a little from the full-design
figure. Slack is in ps after routing. Every row is on the RTL of the
full-design synthesis above. The rows of the link receiver, the sum engine
and the reduced mapper come from the release 1.0 runs, because the RTL of
these units has not changed since, and they were not run again. Every other
row was measured on the current RTL. The rows of the control unit, the
derandomizer and the readout pipeline were laid out with the minimum input
delay of 145 ps, every other row with 100 ps. Routed nets counts signal nets
with two or more pins, and every one of them has a wire. The equivalence
columns give the check's exit code, where only 0 is a pass.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um\ :sup:`2`)
     - synthesis slack, WC
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - router DRC
     - routed nets
     - equivalence, synthesized
     - equivalence, routed
   * - ``bcp_control``
     - 57,878
     - 24,542
     - +25
     - +333
     - +62
     - +714
     - +11
     - 0
     - 73,803
     - 0
     - 0
   * - ``bcp_link_rx``
     - 1,630
     - 240
     - +8
     - +271
     - +28
     - +1,009
     - +13
     - 0
     - 2,012
     - 0
     - 0
   * - ``bcp_out_format``
     - 4,617
     - 689
     - +56
     - +594
     - +18
     - +1,319
     - +15
     - 0
     - 6,825
     - 0
     - 0
   * - ``bcp_sum_engine``
     - 21,566
     - 3,500
     - +1,104
     - +1,159
     - +31
     - +1,453
     - +7
     - 0
     - 43,439
     - 0
     - 0
   * - ``bcp_energy``
     - 13,886
     - 2,034
     - +134
     - +650
     - +33
     - +1,341
     - +13
     - 0
     - 21,527
     - 0
     - 0
   * - ``bcp_object_sel``
     - 27,111
     - 3,878
     - +83
     - +735
     - +31
     - +1,248
     - +16
     - 0
     - 33,998
     - 0
     - 0
   * - ``bcp_link_align``
     - 27,430
     - 7,080
     - +38
     - +600
     - +40
     - +782
     - +9
     - 0
     - 43,725
     - 0
     - 0
   * - ``bcp_jet``
     - 41,303
     - 6,025
     - +104
     - +797
     - +42
     - +1,269
     - +7
     - 0
     - 49,838
     - 0
     - 0
   * - ``bcp_readout_pipe``
     - 43,813
     - 119,208
     - +214
     - +36
     - +75
     - +995
     - +15
     - 0
     - 115,460
     - 0
     - 0
   * - ``bcp_derand``
     - 46,445
     - 60,227
     - +72
     - +115
     - +57
     - +639
     - +24
     - 0
     - 129,907
     - 0
     - 0
   * - ``bcp_decision``
     - 59,542
     - 13,391
     - +647
     - +647
     - +42
     - +1,198
     - +9
     - 0
     - 83,061
     - 0
     - 0
   * - ``bcp_tower_map``, 76 of 418 positions
     - 77,886
     - 11,107
     - +158
     - +1,039
     - +40
     - +1,349
     - +9
     - 0
     - 95,505
     - 0
     - 0

The link receiver is laid out with its default parameters. Its twelve
instances in the top level differ only in parameters.

The control unit, the derandomizer and the readout pipeline were laid out
twice on the same RTL and settings, first with the minimum input delay of
100 ps and then with 145 ps (Constraints, above). Every figure below was
measured by ``make build/impl/unit/UNIT/result.txt``, one target per unit and
layout, with ``BUILD_DIR`` set to a folder of its own for each set and
``IMPL_CORES=2``, two targets at a time. The layouts with 100 ps were made
from a copy of the tree with the earlier constraint file, and they gave the
figures of release 1.1 to the decimal. Each set was laid out twice, and the
second run, whose route report also counts the hold buffers, repeated every
figure of the first. Hold buffers counts the buffers that
hold repair inserted and that are left in the routed netlist, whatever cell
a later repair gave them. Hold cells counts the cells of the PDK's hold
buffer types (``HB1xp67`` to ``HB4xp67``), including buffers that hold repair
resized to one. Both come from the route report. Every layout passes.

.. list-table::
   :header-rows: 1

   * - unit
     - minimum input delay
     - hold buffers
     - hold cells
     - setup WC
     - hold WC
     - setup BC
     - hold BC
   * - ``bcp_control``
     - 100 ps
     - 8,335
     - 8,635
     - +102.0
     - +53.7
     - +727.6
     - +14.2
   * - ``bcp_control``
     - 145 ps
     - 6,602
     - 6,578
     - +332.7
     - +62.0
     - +713.6
     - +10.8
   * - ``bcp_readout_pipe``
     - 100 ps
     - 48,312
     - 46,312
     - +239.9
     - +74.5
     - +1,065.3
     - +15.1
   * - ``bcp_readout_pipe``
     - 145 ps
     - 43,544
     - 42,556
     - +35.8
     - +74.8
     - +995.1
     - +15.2
   * - ``bcp_derand``
     - 100 ps
     - 55,004
     - 60,506
     - +14.3
     - +69.8
     - +616.0
     - +23.3
   * - ``bcp_derand``
     - 145 ps
     - 51,409
     - 45,903
     - +115.2
     - +57.1
     - +639.4
     - +24.2

The 45 ps of input delay took 21% of the hold buffers from the control
unit, 10% from the readout pipeline and 7% from the derandomizer. The rest
stays because hold at WC is timed against the arrival at BC (Constraints,
above). In the derandomizer the hooks' hold repair inserted 21% fewer
buffers after the tree and 17% fewer after global routing. The setup repair
after global routing also inserts hold buffers, from ``BUFx2`` cells because
the hold buffer types are excluded there. With 100 ps it was taken back
together with its 6,262 hold buffers. With 145 ps it was kept with 7,196, and
6,956 of the hold buffers in the routed netlist are ``BUFx2`` to ``BUFx6f``
cells (34 with 100 ps). The hold cells therefore fell by 24% and the hold
buffers by 7%.

The output formatter with its jet frame has grown from 2,731 to 4,617 cells
and passes, in a step of about a minute. Its worst setup path at WC stays
within the jet frame's data register (``jet_data_reg``), with 594 ps to
spare.

The object selector ranks its objects through ``bcp_rank_sort``, the module
it now shares with the jet finder. It synthesizes to the same 27,111 cells
as before and passes again, in a step of three minutes, with its worst setup
path at WC from the input ``s_hits`` into the ranking
(``u_rank_sort.pair_beats_reg``).

The control unit passes, on the RTL with the bunch-counter recovery from
the active latency and the PLAY_ACTIVE changes, in a step of under five
minutes. Its 24 memories of 256x64 take two thirds of its area and stand in
six columns of four on a core of about 250 um at 40% utilization. It takes
the hold repair of the derandomizer and the readout pipeline (above). With
the 145 ps minimum input delay 2,610 endpoints missed hold after the tree,
and the repair added 4,557 hold buffers there and 2,045 after global routing
(5,503 and 2,832 with 100 ps). Setup is met with 333 ps to spare at WC, on
the path from the input ``s_timing_valid`` through hold buffers to the accept
counter (``u_timing.accept_count_reg``), against 102 ps with 100 ps. Hold at
BC is met by 11 ps, from a spy word register (``u_spy.word_data_reg``) to a
data pin of a spy memory.

In the release 1.0 layout the clock tree reached 200 to 329 ps at WC against
the 100 ps minimum input delay. With the flow's own hold repair that layout
missed by 12 ps of setup at WC, on the path from ``s_timing_valid`` to the
event counter (``u_timing.event_reg[23]``) through 28 hold buffers, and by
3 ps of hold at BC at the data pins of a spy memory, which led to the hold
repair hooks. The RTL of the playback and spy modules was not changed for
timing.

The link aligner passes. Its twelve 128x64 register files stand in four
columns of three with every pin edge toward the core. When the automatic
placer turned pin edges to the die edge or to a neighbouring macro, detailed
routing left 574 to 2,874 violations on M4 at those edges. A first run of
the column placement still left 1,046 at the east column. Where an M5 track
passes over the pins, the router dropped a via onto each pin, and its M4
enclosure touched the power straps 24 nm beyond the pin. With the west
pin edges set midway between M5 tracks the layout routes clean. On the
current RTL, which adds the active latency as an output, the step took under
three minutes and hold repair added 10,684 buffers, 6,892 after the tree and
3,792 after global routing.

The readout pipeline (43,813 cells, 41 macros of 256x256 that take 96% of
its area) is laid out whole by ``make build/impl/unit/bcp_readout_pipe/result.txt``
and passes. The step took seven and a half minutes. The jet row memory of
256x384 bits takes two of the macros. It shares the result memory's row
address and is read in the same cycle. The column placement fills eight
columns of six in name order, so the 41 macros stand in seven columns and the
column at the east core edge stays empty. The core is 550 um wide at 40%
utilization. With the 145 ps minimum input delay 18,450 endpoints missed hold
after the tree (18,730 with 100 ps). Hold repair added 30,602 hold buffers
after the tree and 12,942 after global routing (34,089 and 14,223 with
100 ps), which closed hold and raised the utilization to 42%. Detailed
routing cleared the 4,876 violations of its first pass. The worst setup path
at WC runs from the register bus input ``s_reg_wdata`` to ``jet_slices_reg``
through 13 hold buffers, five of them behind the input and eight on
internal nets of the path. It has 36 ps to spare,
where the layout with 100 ps had 240 ps on the path from ``s_reg_addr`` to
``reg_rdata_reg``. Hold at BC is met by 15 ps, on a path from a register
(``stage_link_reg``) to a tower copy memory data pin.

Before its release 1.0 layout the tower copy's memory enable went through the
slice choice, whose select depends on the row write, so the late row valid
crossed the 256-row lookup of the written flags before the fan-out to 36
enables. The enable and address are formed from the queue heads alone, and
the row write only overrides them. In that layout (40,312 cells, 39 macros)
the clock tree reached 521 to 549 ps at WC on a core of 535 um. The flow's
hold repair with ``BUFx2`` cells had stopped at its buffer limit in both
passes (37,115 buffers) and left -357 ps at WC and -195 ps at BC, while the
hold buffers closed hold with 38,451 cells after the tree and 10,550 after
global routing. Hold at BC was met there by 1.8 ps only, and a run with a hold
margin of 10 ps had ended at -2.9 ps at BC on the neighbouring bit of that
path, hence the margin of 25 ps.

An earlier run timed the ports against a virtual clock that the router keeps
at the unit's own clock arrival, as a neighbour on the same tree would see
it. It was stopped after the tree and not adopted. The router gives that
clock one latency for both corners, the soonest arrival (298 ps, which only
the BC tree reaches), so at WC the inputs still missed hold by up to 219 ps
against a tree of 491 to 534 ps.

The derandomizer (46,445 cells, 44 macros) is laid out whole by
``make build/impl/unit/bcp_derand/result.txt`` and passes. The step took 14
minutes. Its 28 memories of 64x256, ten result memories of 256x64 and six
jet-word memories of 256x64 stand in six columns of eight on a core of
383 um at 42% utilization. The 64x256 memories of a column are 0.7 um apart,
and the layout still routes clean. With the 145 ps minimum input delay
12,025 endpoints missed hold after the tree (12,538 with 100 ps). Hold repair
added 31,795 hold buffers after the tree and 19,614 after global routing
(40,308 and 21,242 with 100 ps), and the core utilization rose to 46% (47%
with 100 ps). Detailed routing cleared the 16,942 violations of its first
pass. Setup is met with 115 ps to spare at WC, on the path from the input
``s_reg_addr`` through hold buffers and the increment of ``lost_count_reg``,
where a counter's low bits need hold delay and its carry to bit 31 needs
setup. With 100 ps it had 14 ps on the same counter, from ``s_reg_sel``, and
the setup repair after global routing ended worse than it began and was
undone by the router. Hold at BC is met by 24 ps.

In the release 1.0 layout (42,478 cells, 38 macros in six columns of seven
on a core of 367 um) the clock tree reached 399 to 422 ps at WC, against
about 860 ps on a core of 476 um with the macros placed automatically. The
flow's hold repair with ``BUFx2`` cells had stopped at its buffer limit in both
passes (30,398 buffers) and left -292 ps at WC and -172 ps at BC. A run whose
hold repair after global routing kept 20 ps of setup in hand ended at
-49.5 ps on the counter path above. The paths into the macro address, enable
and write pins met setup after routing, so the derandomizer's RTL was left
unchanged for timing. Its equivalence check gave no
answer in 30 minutes from any power-up and from reset alone. It answers in
about two minutes with the reset ``rst_n`` low for two cycles and with the
RTL's x as don't-care. The formatter reads past the end of the tile and
result data and of the slot enables, where simulation gives x and the netlist
any value. The derandomizer is synthesized with provable rewrites only, which
the check turned out not to need (an earlier netlist without them also
passed).

The decision engine is laid out whole, at 25% utilization for its three
64x256 threshold memories, and passes in a step of four and a half minutes.
It now also sends the shadow eta bins (``COL_BIN``) to the jet finder and the
energy unit. Hold repair added 11,064 buffers after the clock tree and 1,800
after global routing. The worst setup path at WC runs from the register bus
input ``s_reg_addr`` to a threshold memory (``u_shadow``), with 647 ps to
spare, and hold at BC is met by 9 ps between two stages of the RoI sums
(``roi_s1_reg`` to ``roi_s2_reg``). In the release 1.0 layout its clock tree
had 132 to 264 ps of insertion delay at WC, and the worst hold path before
repair (-184 ps) ran from an input to a first-stage register.

The whole mapper was tried first by the same ``make pnr`` rule, at 40%
utilization. Its 282,853 cells placed, and setup and hold were met by the
estimate after the clock tree, with 17,657 hold buffers there and 9,767 more
after global routing. The estimate after global routing gave +620 ps of setup
slack at WC, on the select path from ``lane_reg`` to ``pick_reg``, and +10 ps
of hold slack. Global routing left 2,572 tracks of overflow, with 9.3% of the
die above capacity in the wiring of the 72-to-1 selects. The first
pass of detailed routing took ten minutes and left 106,117 violations, and the
run was stopped 40 minutes after it started, in its second pass with 155,759
violations. The router peaked at 6.3 GB. There is no layout of the whole
mapper.

The mapper is therefore laid out at a reduced size. Its parameter
``NUM_POS`` (418 by default) is set to 76 for this build (``syn/reduced.mk``),
which keeps two of the eleven released-word copies and their 38 positions
each. Every RTL line of the mapper and its tables is in this layout. It leaves
out positions 76 to 417, which are nine released-word copies and the select,
capture, keep and image registers of 342 positions, with their entries in
the shadow and active selector tables and masks. The slot entry table keeps
all 576 slots. The nets that fan out over every position or copy (the commit
copy, the row and keep valid flags, the zeroed flags and the released word)
carry the load of 76 positions and two copies instead of 418 and eleven, so
their full load is timed only by the estimate of the whole run above. The reduced build does not
refuse a slot write to a position past 75, and it is never simulated. It is
placed at 30% utilization because of the congestion of the whole run.
Global routing left 48 tracks of overflow there, and detailed routing ended
with no violation. Its clock tree has 281 to 289 ps of insertion delay at WC,
and hold repair added 7,115 buffers after the clock tree.

Energy unit
-----------

The energy unit has no macros and is laid out whole by
``make build/impl/unit/bcp_energy/result.txt``, one step of ``make pnr``. It
passes, with the figures in the table above, and the whole step took three
minutes.

Its die is set by its 4,369 port bits, 4,180 of them the tower image. At 40%
utilization its 2,034 um\ :sup:`2` of cells would give a die perimeter of
about 285 um, while the pins need about 420 um at the spacing of the sum
engine. The unit is therefore laid out at 17% utilization, on a core of
109 um. Hold repair added 617 buffers after the clock tree and 202 after
global routing.

The worst setup path at WC runs from a weight register (``sin_active_reg``)
through one of the four multipliers to ``sin_even_product_reg``, with 650 ps
to spare. The thinnest hold margin is 13 ps at BC, between two weight
registers (``cos_active_reg``).

Jet finder
----------

The jet finder, with its ranking (``bcp_rank_sort``), is laid out whole by
``make build/impl/unit/bcp_jet/result.txt`` and passes, with the figures in
the table above. The step took six minutes. At 41,303 cells the unit is just
above the 40,000 cells under which a unit is laid out whole by rule. It has
no size parameter for a reduced build such as the mapper's, so it is laid
out whole like the larger control unit and decision engine.

It has no macros and uses the default 40% utilization, on a core of 122 um.
Hold repair added 2,884 buffers after the clock tree and 453 after global
routing. Global routing left 4 tracks of overflow, and detailed routing
cleared its 4,557 violations of the first pass by the sixth.

The worst setup path at WC runs from the local maxima input
(``s_local_max``) into the ranking (``u_rank_sort.new_beats_reg``), with
797 ps to spare. The thinnest hold margin is 7 ps at BC, between two stages
of the link error flags (``err_b_reg`` to ``err_c_reg``).

Units not laid out
------------------

The whole mapper is synthesized alone by ``make pnr`` and its netlist is
checked against its RTL. It was equivalent (exit code 0) in release 1.0,
and the check took eight minutes. The mapper's RTL has not changed since,
and the check was not run again. With ``NUM_POS`` at its default it
synthesizes to the same 282,853 cells as before the parameter was added.

Netlist simulation
------------------

``make pnr`` (target ``impl-gate``) simulates the full netlist of
``make synth`` above with the standard cell models of the PDK and behavioral
models of the four macro types (``syn/bcp_macros_model.v``), without timing.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - top-level test ``rt_one_crossing``, seed 1
     - passes, 167 result frames and 167 jet frames checked against the
       reference model
   * - reset from unknown state (``syn/bcp_gate_reset_tb.sv``)
     - passes

The reset check holds ``rst_n`` low for four cycles with every other input
unknown, checks the reset values of the Burnisher-CP interface specification
(Reset section) from the second edge on, then releases reset with idle inputs
and checks that every control output is known for 40 cycles. The top-level
test sends no playback or spy traffic, so those paths of the full netlist are
not exercised. The test reads out no event, so the jet readout slices of the
netlist are not checked either. Both runs were made on the full netlist
of the synthesis above, by ``make build/impl/gate/reset.txt`` and
``make build/impl/gate/top.txt``.

Not run
-------

- A layout of the whole mapper (above).
- ``make pnr`` in one call. Its steps were run one target at a time.
- New layouts of the link receiver, the sum engine and the reduced mapper,
  and a new equivalence check of the whole mapper, whose RTL has not changed
  since release 1.0.
- A reduced build of the jet finder, which has no size parameter (above).
- An equivalence check of the full netlist. Only unit netlists are checked.
- Simulation of routed netlists, and simulation with timing.
- DRC and LVS with KLayout. The router's own DRC count is the only layout
  check.
