Implementation
==============

The design is synthesized whole for ASAP7 at 400.8 MHz, with the SRAM macros
behind the memory wrappers and the hierarchy kept at every unit. Every unit
under 40,000 cells and the larger control unit, link aligner, derandomizer,
readout pipeline, decision engine, jet finder, strip mapper and shape unit
are then synthesized alone and placed and routed whole, and the tower mapper
is laid out at a reduced size (below). Each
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
earlier than 143 ps at BC, and the layouts of this release show that most
units have one (table below). The chip inputs that reach a unit without a
register (the AXI4-Lite and timing inputs of the control unit,
``m_readout_tready`` and ``rst_n``) come from outside the chip tree. The link
receiver and the sum engine were laid out with 100 ps and were not laid out
again, nor were the derandomizer and the readout pipeline (Unit layouts,
below). Every other unit was laid out with 145 ps.

The trees of the units laid out in this release are given below, rise edges
from the route report of each unit's target. Of these, only the shape unit,
the strip mapper and the control unit stay at or above 143 ps at BC. The
aligner, which drives the mapper, the strip mapper and the readout pipeline,
starts at 119 ps, and the output formatter, which drives the readout
pipeline, at 48 ps. A register behind such a tree can send data up to about
95 ps before the 145 ps minimum input delay, so hold at the inputs that these
units drive is not covered by the unit layouts. The constraint was kept
as it is for these layouts.

.. list-table::
   :header-rows: 1

   * - unit
     - clock arrival, WC
     - clock arrival, BC
   * - ``bcp_control``
     - 270.1 to 314.7 ps
     - 161.7 to 186.5 ps
   * - ``bcp_strip_map``
     - 276.6 to 316.0 ps
     - 169.6 to 197.5 ps
   * - ``bcp_shape``
     - 237.6 to 280.0 ps
     - 144.0 to 175.0 ps
   * - ``bcp_tower_map``, 76 of 418 positions
     - 223.4 to 264.0 ps
     - 128.5 to 158.8 ps
   * - ``bcp_link_align``
     - 207.3 to 237.1 ps
     - 118.9 to 144.7 ps
   * - ``bcp_decision``
     - 177.0 to 342.2 ps
     - 117.2 to 214.6 ps
   * - ``bcp_jet``
     - 176.3 to 204.6 ps
     - 103.6 to 124.7 ps
   * - ``bcp_object_sel``
     - 136.2 to 164.3 ps
     - 84.7 to 104.8 ps
   * - ``bcp_energy``
     - 124.3 to 152.5 ps
     - 78.1 to 96.0 ps
   * - ``bcp_out_format``
     - 79.9 to 95.5 ps
     - 47.6 to 57.8 ps

The layout runs at the slow corner (WC) for repair and reports both WC and the
fast corner (BC). The link aligner and the decision engine are laid out at
25% core utilization, the readout pipeline at 40% and the derandomizer at
42%, where macros take most of the area. The sum engine is laid out at 12%,
because its 6,807 port bits need a die perimeter of about 650 um, and the
energy unit at 17% for its 4,369 port bits. The shape unit is laid out at
20%, because its 9,672 port bits need a die perimeter of about 930 um, and
the reduced tower mapper at 30% (below). The other units, the strip mapper
among them, use 40%.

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

Measured by ``make synth`` on the RTL with the strip links, the strip mapper
and the shape unit. The slack is the synthesis estimate of the layout (wires,
clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - cells
     - registers
     - area (um\ :sup:`2`)
     - worst setup slack, WC
     - latest path
   * - 906,856
     - 164,894
     - 329,026
     - +28 ps
     - ``written_d_reg`` to ``crc_reg`` in a playback lane (control unit)

The latest path runs in the first playback lane from its written flag
(``u_play.g_lane[0].u_lane.written_d_reg``) through the CRC insertion to
``crc_reg``. Against release 1.1 (646,790 cells, +48 ps) the design grew by
260,066 cells. The strip mapper and the shape unit add 188,497 of them, the
ten strip link receivers about 17,000 and the decision engine with its wider
threshold rows 33,339.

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
     - 285,424
     - 40,557
     - +876 ps
   * - ``bcp_strip_map``
     - 105,496
     - 16,603
     - +684 ps
   * - ``bcp_decision``
     - 88,716
     - 21,643
     - +713 ps
   * - ``bcp_shape``
     - 83,001
     - 11,496
     - -342 ps
   * - ``bcp_control``
     - 58,024
     - 24,617
     - -84 ps
   * - ``bcp_derand``
     - 46,808
     - 60,291
     - -469 ps
   * - ``bcp_link_align``
     - 45,787
     - 12,352
     - +116 ps
   * - ``bcp_readout_pipe``
     - 43,981
     - 119,241
     - -429 ps
   * - ``bcp_jet``
     - 42,896
     - 6,444
     - +469 ps
   * - ``bcp_object_sel``
     - 27,289
     - 3,848
     - +540 ps
   * - ``bcp_sum_engine``
     - 21,712
     - 3,514
     - +1,091 ps
   * - ``bcp_energy``
     - 14,276
     - 2,103
     - +26 ps
   * - ``bcp_out_format``
     - 4,645
     - 696
     - +179 ps
   * - ``bcp_link_rx`` (each of 22)
     - 1,642 to 1,756
     - 240 to 254
     - -65 ps (link 16), -24 ps (link 3), +15 to +215 ps (others)
   * - top-level logic
     - 1,068
     - 127
     -

The strip mapper's worst path runs from ``rst_n`` into its active selector
table (``u_tables.active_sel_reg``), with 684 ps to spare before buffering.
The tower mapper's runs between two registers of its tables
(``u_tables.addr_reg`` to ``u_tables.old_row_reg``). The decision engine's
starts at the register bus address of the control unit
(``u_axil.addr_reg``) and ends at the read data of the threshold tables
(``u_tables.rdata_reg``).

The jet finder's worst unbuffered path starts at the decision engine's local
maxima (``local_max_reg``) and ends in the ranking
(``u_rank_sort.pair_beats_reg``), as does the object selector's from the
hit flags (``hits_reg``). The energy unit's runs from a weight register
(``sin_active_reg``) through a multiplier to ``sin_even_product_reg``, with
26 ps to spare.

Five units show negative slack before buffering. In the shape unit the path
of window 3 runs from its profile register (``profile_reg``) to
``e3_s2_reg`` through 30 cells, most of them the full adders of two carry
chains. The register and the inverter behind it each drive 25 pins, and the
two take 512 ps of the path at slews of 385 and 305 ps. The unit layout meets
setup on the same path of window 12 with 630 ps to spare (below). In the
control unit the path runs from the input ``s_timing_valid`` to the accept
counter (``u_timing.accept_count_reg``), which the unit layout meets with
132 ps to spare. In the link receivers 16 and 3 the path ends at ``crc_reg``,
in link 16 from the control unit's resync flag (``link_resync_reg``) and in
link 3 from ``hunt_count_reg``, and the routed layout of the receiver meets
setup with margin (below). In the readout pipeline, the tower copy's queue
register (``u_imm_fifo.fresh_reg``) reaches the ``ce_in`` pins of the tower
copy memories through fan-outs of 21 and 20 and a last gate driving 36 pins.
In the derandomizer the path starts in the readout pipeline
(``u_tower_copy.copy_lanes_reg``) and reaches an address pin of a tile memory
through three gates, which drive 37, 38 and 28 pins unbuffered. Neither RTL
has changed since release 1.1, and the layouts of both units meet setup at
their memory pins, but a path that crosses from the readout pipeline into
the derandomizer is timed in the layouts only against the port budgets.

Unit layouts
------------

Measured by the unit targets of ``make pnr`` (above). Each unit is
synthesized alone, so its cell count differs a little from the full-design
figure. Slack is in ps after routing. The rows of the link receiver and the
sum engine come from the release 1.0 runs, with the minimum input delay of
100 ps, and those of the derandomizer and the readout pipeline from their
runs with 145 ps (below). The RTL of these four units has not changed since,
and they were not run again. Every other row was measured on the RTL of the
full-design synthesis above, with the minimum input delay of 145 ps, by
``make build/impl/unit/UNIT/result.txt`` with ``IMPL_CORES=4`` and at most
two targets at a time. Routed nets counts signal nets with two or more pins,
and every one of them has a wire. The equivalence columns give the check's
exit code, where only 0 is a pass.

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
     - 58,203
     - 24,592
     - +42
     - +132
     - +57
     - +665
     - +8
     - 0
     - 74,844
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
     - 4,696
     - 698
     - +49
     - +588
     - +51
     - +1,318
     - +12
     - 0
     - 6,912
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
     - 14,222
     - 2,086
     - +92
     - +689
     - +48
     - +1,321
     - +13
     - 0
     - 21,291
     - 0
     - 0
   * - ``bcp_object_sel``
     - 27,357
     - 3,893
     - +30
     - +805
     - +28
     - +1,282
     - +16
     - 0
     - 33,165
     - 0
     - 0
   * - ``bcp_link_align``
     - 45,194
     - 12,325
     - +0
     - +610
     - +28
     - +776
     - +4
     - 0
     - 73,125
     - 0
     - 0
   * - ``bcp_jet``
     - 43,730
     - 6,482
     - +116
     - +871
     - +41
     - +1,309
     - +8
     - 0
     - 53,708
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
     - 94,341
     - 21,856
     - +62
     - +221
     - +32
     - +1,014
     - +6
     - 0
     - 133,532
     - 0
     - 0
   * - ``bcp_shape``
     - 81,823
     - 11,075
     - +1
     - +618
     - +38
     - +1,148
     - +8
     - 0
     - 127,683
     - 0
     - 0
   * - ``bcp_strip_map``
     - 105,729
     - 16,854
     - +246
     - +1,028
     - +40
     - +1,392
     - +9
     - 0
     - 135,208
     - 0
     - 0
   * - ``bcp_tower_map``, 76 of 418 positions
     - 78,006
     - 11,119
     - +545
     - +1,103
     - +41
     - +1,393
     - +9
     - 0
     - 93,977
     - 0
     - 0

The link receiver is laid out with its default parameters. Its 22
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
resized to one. Both come from the route report. Every layout passes. The
control unit has since been laid out again on the current RTL (above and
below), and the table keeps the figures of these six layouts.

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

The output formatter, which now carries the 22-bit zeroed-link mask, has
4,696 cells and passes, in a step of about a minute. Its worst setup path at
WC stays within the jet frame's data register (``jet_data_reg``), with 588 ps
to spare. Its clock tree is the shortest of all units, 48 to 58 ps at BC
(Constraints, above).

The object selector ranks its objects through ``bcp_rank_sort``, the module
it shares with the jet finder. On the RTL with the 22-bit zeroed-link mask
it synthesizes to 27,357 cells and passes, in a step of about two minutes,
with its worst setup path at WC from the input ``s_hits`` into the ranking
(``u_rank_sort.pair_beats_reg``) and 805 ps to spare.

The control unit passes, on the RTL with the resync, errors and registers of
the strip links (58,203 cells), in a step of under four minutes. Its 24
memories of 256x64 take two thirds of its area and stand in six columns of
four on a core of about 250 um at 40% utilization. It takes the hold repair
of the derandomizer and the readout pipeline (above). With the 145 ps
minimum input delay 3,251 endpoints missed hold after the tree, and the
repairs added 5,639 hold buffers there and 2,032 after global routing. Its
clock tree reaches 270 to 315 ps at WC, against 239 to 278 ps before the
strip links. Setup is met with 132 ps to spare at WC, on the path from the
input ``s_timing_valid`` through hold buffers to the accept counter
(``u_timing.accept_count_reg``), against 333 ps in the layout of release
1.1 with 145 ps. Hold at BC is met by 8 ps, from a spy word register
(``u_spy.word_data_reg``) to a data pin of a spy memory.

In the release 1.0 layout the clock tree reached 200 to 329 ps at WC against
the 100 ps minimum input delay. With the flow's own hold repair that layout
missed by 12 ps of setup at WC, on the path from ``s_timing_valid`` to the
event counter (``u_timing.event_reg[23]``) through 28 hold buffers, and by
3 ps of hold at BC at the data pins of a spy memory, which led to the hold
repair hooks. The RTL of the playback and spy modules was not changed for
timing.

The link aligner passes. Its 22 register files of 128x64, one for each of
the twelve tower links and ten strip links, stand in four columns with every
pin edge toward the core, six at the west core edge, two back-to-back
columns of six in the middle and four at the east edge, on a core of about
223 um at 25% utilization. When the automatic
placer turned pin edges to the die edge or to a neighbouring macro, detailed
routing left 574 to 2,874 violations on M4 at those edges. A first run of
the column placement still left 1,046 at the east column. Where an M5 track
passes over the pins, the router dropped a via onto each pin, and its M4
enclosure touched the power straps 24 nm beyond the pin. With the west
pin edges set midway between M5 tracks the layout routes clean. With the
22 lanes the unit has grown from 27,430 to 45,194 cells, above the 40,000
under which a unit is laid out whole by rule. It has no size parameter for a
reduced build, so it is laid out whole. The step took under four minutes.
Hold repair added 17,900 buffers, 11,457 after the tree and 6,443 after
global routing, and detailed routing cleared the 3,672 violations of its
first pass. The worst setup path at WC runs from the input
``timing_resync`` to a lane's head tag (``head_tag_reg``), with 610 ps to
spare. Hold at BC is met by 4 ps only, from a lane's active flag
(``active_reg``) to its register file, below the 10 ps margin that hold
repair aims at on the wires of the global route.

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

The decision engine is laid out whole, at 25% utilization, and passes in a
step of about five minutes. With the shape tests, the threshold rows of
1,056 bits in five 64x256 memories (``u_tables``) and the two-cycle delay in
front of its first stage it has grown from 59,542 to 94,341 cells. The
memories are placed by the automatic placer with a 10 um halo on a core of
about 297 um. Hold repair added 21,322 buffers after the clock tree and 2,802
after global routing, and detailed routing cleared the 10,724 violations of
its first pass. The worst setup path at WC runs from the register bus input
``s_reg_addr`` to the table read data (``u_tables.rdata_reg``), with 221 ps
to spare, against 647 ps into a threshold memory before. Hold at BC is met
by 6 ps between two stages of the core isolation sums (``core_iso_s1_reg``
to ``core_iso_s2_reg``). The clock tree reaches 177 to 342 ps at WC. In the
release 1.0 layout it had 132 to 264 ps of insertion delay at WC, and the
worst hold path before repair (-184 ps) ran from an input to a first-stage
register.

The shape unit (81,823 cells, no macros) is laid out whole by
``make build/impl/unit/bcp_shape/result.txt`` and passes, in a step of about
four minutes. It has no size parameter for a reduced build. Its first run at
the default 40% utilization stopped at pin placement, because its 9,672 port
bits, most of them the strip image and the tower image, need a die perimeter
of about 930 um at one pin every second track, against 682 um at 40%. It is
therefore laid out at 20% utilization (``syn/config.mk``), on a core of
about 235 um. Global routing left no overflow, and detailed routing cleared
the 7,278 violations of its first pass. Hold repair added 15,165 buffers
after the clock tree and 1,096 after global routing. The worst setup path at
WC runs from the input ``s_image_valid`` to the hadronic column register
(``had_left_reg``), with 618 ps to spare. The worst path between registers
is the one that the full-design synthesis shows at -342 ps before buffering
(above), here in window 12 from ``profile_reg`` to ``e3_s2_reg``, with
630 ps to spare. Hold at BC is met by 8 ps, from the concentration quotient
to ``concentration_reg`` in window 13.

The strip mapper (105,729 cells, no macros) is laid out whole at the default
40% utilization by ``make build/impl/unit/bcp_strip_map/result.txt`` and
passes, in a step of about five minutes. It has no size parameter for a
reduced build. Global routing left 76 tracks of overflow, and detailed
routing cleared the 22,077 violations of its first pass. Hold repair added
8,085 buffers after the clock tree and 2,098 after global routing. The worst
setup path at WC runs from ``rst_n`` to the commit copy flag
(``commit_copy_reg``), with 1,028 ps to spare, and hold at BC is met by 9 ps
from the select stage's pick register to its assembled row
(``u_select.pick_reg`` to ``u_select.assembled_reg``).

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
placed at 30% utilization because of the congestion of the whole run. Its
em mask output for the strip mapper reads the core positions that the build
lacks as unmasked.

The reduced mapper was laid out again by
``make build/impl/unit/bcp_tower_map.pos76/result.txt`` on the RTL with that
output (78,006 cells) and passes. Global routing left 91 tracks of overflow,
and detailed routing cleared the 14,947 violations of its first pass. Its
clock tree has 223 to 264 ps of insertion delay at WC, and hold repair added
5,124 buffers after the clock tree and 919 after global routing. The worst
setup path at WC runs between two registers of the tables
(``u_tables.addr_reg`` to ``u_tables.old_row_reg``), with 1,103 ps to
spare.

Energy unit
-----------

The energy unit has no macros and is laid out whole by
``make build/impl/unit/bcp_energy/result.txt``, one step of ``make pnr``. On
the RTL with the sums held in two output stages (14,222 cells) it passes,
with the figures in the table above, in a step of about two minutes.

Its die is set by its 4,369 port bits, 4,180 of them the tower image. At 40%
utilization its 2,034 um\ :sup:`2` of cells would give a die perimeter of
about 285 um, while the pins need about 420 um at the spacing of the sum
engine. The unit is therefore laid out at 17% utilization, on a core of
111 um. Hold repair added one buffer after the clock tree and 193 after
global routing, against 617 and 202 with the 100 ps minimum input delay.

The worst setup path at WC runs from a weight register (``sin_active_reg``)
through one of the four multipliers to ``sin_even_product_reg``, with 689 ps
to spare. The thinnest hold margin is 13 ps at BC, between two weight
registers (``cos_active_reg``).

Jet finder
----------

The jet finder, with its ranking (``bcp_rank_sort``), is laid out whole by
``make build/impl/unit/bcp_jet/result.txt`` and passes, with the figures in
the table above. On the RTL that delays the sum columns by two cycles it has
43,730 cells, and the step took under three minutes. The unit is above the
40,000 cells under which a unit is laid out whole by rule. It has no size
parameter for a reduced build such as the mapper's, so it is laid out whole
like the larger control unit and decision engine.

It has no macros and uses the default 40% utilization, on a core of 127 um.
Hold repair added 4,084 buffers after the clock tree and 696 after global
routing. Global routing left no overflow, and detailed routing cleared its
4,447 violations of the first pass by the sixth.

The worst setup path at WC runs from the local maxima input
(``s_local_max``) into the ranking (``u_rank_sort.pair_beats_reg``), with
871 ps to spare. The thinnest hold margin is 9 ps at BC, from the column
delay (``delay_reg``) to ``roi_a_reg``.

Units not laid out
------------------

The whole mapper is synthesized alone by ``make pnr`` and its netlist is
checked against its RTL. On the RTL with the em mask output for the strip
mapper it synthesizes to 283,154 cells, against 282,853 before, and the
netlist is equivalent (exit code 0), measured by
``make build/impl/equiv/bcp_tower_map/result.txt``. The step took about three
minutes.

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
     - passes, 167 result and 167 jet frames checked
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

A first run of the top-level test failed with 334 errors of one kind:
result word 0 and jet word 0 of each crossing left in R + 36, where the bench
then still expected R + 34. The bench now follows the interface
specification's R + 36, and the same netlist passes the test, by
``make build/impl/gate/top.txt``.

Not run
-------

- A layout of the whole mapper (above).
- ``make pnr`` in one call. Its steps were run one target at a time.
- New layouts of the link receiver and the sum engine, whose RTL has not
  changed since release 1.0, and of the derandomizer and the readout
  pipeline, whose RTL has not changed since their layouts with the 145 ps
  minimum input delay.
- Hold at the inputs driven by units whose clock tree is earlier than 143 ps
  at BC (Constraints, above).
- A reduced build of the jet finder, the link aligner, the decision engine,
  the shape unit and the strip mapper, which have no size parameter (above).
- An equivalence check of the full netlist. Only unit netlists are checked.
- Simulation of routed netlists, and simulation with timing.
- DRC and LVS with KLayout. The router's own DRC count is the only layout
  check.
