Implementation
==============

The design is synthesized whole for ASAP7 at 400.8 MHz, with the SRAM macros
behind the memory wrappers and the hierarchy kept at every unit. Every unit
under 40,000 cells and the larger control unit, link aligner, derandomizer,
readout pipeline, decision engine, jet finder, strip mapper, shape unit and
pile-up unit are then synthesized alone and placed and routed whole, and the tower mapper
is laid out at a reduced size (below). Each
layout uses one layout configuration (``syn/config.mk``) and one constraint
file (``syn/bcp.sdc``), and both its synthesized and its routed netlist are
checked against the RTL by the equivalence check. The synthesized full netlist
also runs one top-level test and a reset check in the simulator.

The pulse processor (``bcp_pulse_top``), a block of its own beside
Burnisher-CP, is synthesized by ``make synth`` as well and laid out whole by
``make pnr`` as one more unit, with a constraint file of its own
(``syn/bcp_pulse.sdc``). Its synthesized netlist runs a netlist bench of its
own in the simulator (Pulse processor, below).

``make synth`` runs the full synthesis of both blocks. ``make pnr`` runs the
unit layouts, the equivalence checks and the three netlist simulations, and
prints one PASS or FAIL line for each. A missing report, figure or exit code is a failure. Build
output goes to ``build/impl/``. The figures below were taken by running the
steps of ``make pnr`` one unit at a time, each by its own target
(``make build/impl/unit/UNIT/result.txt``, with ``BUILD_DIR`` set to a folder
of its own). ``make pnr`` itself was not run in one call.

Constraints
-----------

Every port has a maximum and a minimum delay. There are no false paths,
multicycle paths or other timing exceptions. This section covers the units of
Burnisher-CP. The pulse processor's constraints are given with its layout
(Pulse processor, below).

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 2,495 ps
   * - clock uncertainty
     - 50 ps setup, 20 ps hold
   * - input delay
     - 748.5 ps maximum (30% of the period), minimum by source (below)
   * - output delay
     - 748.5 ps maximum, -20 ps minimum
   * - output load
     - 2 fF

A unit input cannot change before the earliest of the registers, macros and
chip pins that start a timing path into it. A register or macro of a unit
cannot change its output before its own clock arrives, so it counts with the
earliest clock arrival in the layout of that unit, less a margin of 30 ps for
the skew between the units' clock pins on the chip tree, plus 32 ps from
``CLK`` to ``QN`` of the PDK's ``DFFHQNx1`` register at BC (the falling
output at the least slew and load of its table, 5 ps and 0.72 fF). Logic
between the register and the input only adds delay, so the same figure holds
behind it. A chip pin keeps 145 ps, the value that every input had before,
also where it reaches a unit input through logic, because chip pins have no
layout to take a figure from. An input with several sources takes the
smallest of their values. One value serves both corners, so hold at WC is
timed against the arrival at BC, although the driving tree is later at WC
too.

The sources come from the full netlist of ``make synth``, in which every unit
is a module of its own. ``make unit-drivers`` reads that netlist in the
static timing analyzer, finds the timing startpoints of every input pin of
every unit instance (register and macro clock pins, and chip input ports)
and rewrites the driver table in the constraint file, which says that it is
generated (``syn/unit_drivers.tcl``). A startpoint counts for the unit that
holds it, and the instances of one unit, such as the 24 receivers, share one
entry. The table also names the chip pins behind every input that a chip pin
reaches through logic. Synthesis keeps the units' borders but drops an input
that nothing reads and merges inputs that carry the same value, into one of
them or into a port of its own (``_port0_`` and on), which the table leaves
out. An input that the table lacks therefore has no source in the netlist and
takes the smallest value of its unit's other inputs. A listed input that the
unit lacks stops the layout. The arrivals are rise edges at a register or
macro clock pin, from the route report of the unit's layout target
(``make build/impl/unit/UNIT/result.txt``) named in the last column.

.. list-table::
   :header-rows: 1

   * - driving unit
     - clock arrival, WC
     - clock arrival, BC
     - minimum input delay
     - layout (RTL, minimum input delay)
   * - chip pins
     - 
     - 
     - 145.0 ps
     - 
   * - ``bcp_link_rx``
     - 81.5 to 91.9 ps
     - 42.8 to 48.0 ps
     - 44.8 ps
     - strip links, laid out again for its tree
   * - ``bcp_side_merge``
     - 130.2 to 157.5 ps
     - 77.0 to 96.9 ps
     - 79.0 ps
     - side merge, by driving unit
   * - ``bcp_out_format``
     - 79.9 to 95.5 ps
     - 47.6 to 57.8 ps
     - 49.6 ps
     - strip links, 145 ps
   * - ``bcp_energy``
     - 124.3 to 152.5 ps
     - 78.1 to 96.0 ps
     - 80.1 ps
     - strip links, 145 ps
   * - ``bcp_object_sel``
     - 136.2 to 164.3 ps
     - 84.7 to 104.8 ps
     - 86.7 ps
     - strip links, 145 ps
   * - ``bcp_side_align``
     - 167.4 to 193.5 ps
     - 98.5 to 122.4 ps
     - 100.5 ps
     - side links, by driving unit
   * - ``bcp_jet``
     - 176.3 to 204.6 ps
     - 103.6 to 124.7 ps
     - 105.6 ps
     - strip links, 145 ps
   * - ``bcp_decision``
     - 177.0 to 342.2 ps
     - 117.2 to 214.6 ps
     - 119.2 ps
     - strip links, 145 ps
   * - ``bcp_link_align``
     - 207.3 to 237.1 ps
     - 118.9 to 144.7 ps
     - 120.9 ps
     - strip links, 145 ps
   * - ``bcp_tower_map``, 76 of 418 positions
     - 223.4 to 264.0 ps
     - 128.5 to 158.8 ps
     - 130.5 ps
     - strip links, 145 ps
   * - ``bcp_shape``
     - 237.6 to 280.0 ps
     - 144.0 to 175.0 ps
     - 146.0 ps
     - strip links, 145 ps
   * - ``bcp_sum_engine``
     - 290.4 to 341.8 ps
     - 167.2 to 201.2 ps
     - 169.2 ps
     - pile-up subtraction, by driving unit
   * - ``bcp_strip_map``
     - 276.6 to 316.0 ps
     - 169.6 to 197.5 ps
     - 171.6 ps
     - strip links, 145 ps
   * - ``bcp_control``
     - 323.4 to 377.6 ps
     - 184.0 to 224.7 ps
     - 186.0 ps
     - strip playback, by driving unit
   * - ``bcp_derand``
     - 386.2 to 450.7 ps
     - 225.7 to 254.4 ps
     - 227.7 ps
     - side slices, by driving unit, with the readout pipeline's latest
       arrival
   * - ``bcp_pileup``
     - 407.9 to 469.2 ps
     - 230.9 to 277.3 ps
     - 232.9 ps
     - pile-up subtraction, by driving unit
   * - ``bcp_readout_pipe``
     - 476.6 to 573.0 ps
     - 299.9 to 358.0 ps
     - 301.9 ps
     - side rows, by driving unit

The figures of the receiver and the units from the output formatter to the
strip mapper come from layouts on the RTL with the strip links, made with
145 ps on every input. The receiver had no figure, because its layout dated
from release 1.0, so it was laid out again with 145 ps to measure its tree
(Unit layouts, below). The
control unit, the readout pipeline and the derandomizer were laid out in that
order on the RTL with the strip readout and strip playback, and each figure
went into the constraint file before the next unit was laid out. The control
unit was therefore laid out with the derandomizer's figure from before the
strip readout (188.7 ps), which is 33.6 ps earlier than its latest tree, so
its inputs from the derandomizer were given more hold delay than the rule
asks, which errs on the safe side. The readout pipeline was laid out again
with the oldest-crossing-first copy order, with the derandomizer's figure of
that time (224.3 ps). Its tree then started at 290.7 ps at BC, 25.4 ps
earlier than the 316.1 ps with which the derandomizer had been laid out, so
the derandomizer was laid out again with 290.7 ps, on the same RTL (Unit
layouts, below). Its tree now starts at 222.3 ps, 2.0 ps earlier than
before.

With the side rows and side slices the readout pipeline was laid out first,
with the derandomizer's 222.3 ps, and its tree now starts at 299.9 ps at BC.
The derandomizer was laid out next with that figure, and its tree starts at
225.7 ps. This raised the minimum input delay of the readout pipeline's
inputs from the derandomizer (``s_acc_resp_*``) from 224.3 ps to 227.7 ps,
and that of the control unit's ``s_readout_error`` and
``s_readout_margin_short`` to the same 227.7 ps. Both units have since been
laid out with these values (Layouts with the derived input drivers, below).
The tower mapper's figure comes
from its reduced build, whose tree is smaller than that of the whole mapper
would be, so it errs early.

The side aligner drives every input of the side merge but ``rst_n``. The
side merge was laid out before the aligner had a layout, with the receiver's
arrival for the aligner (44.8 ps). The aligner's layout now gives 98.5 ps at
BC, so those inputs take 100.5 ps, and the side merge's layout gave them more
hold delay than the rule asks, which errs on the safe side. No unit in the
constraint file takes an input from the side merge yet. Its arrival is listed for the
side rows of the readout pipeline.

The pile-up unit sits between the tower mapper and the sum engine, the shape
unit and the energy unit, which take their image inputs from it, as the
driver table finds in the netlist. The
pile-up unit was laid out first, with its inputs from the tower mapper, the
strip mapper, the decision engine and the control unit, and its arrival of
230.9 ps at BC went into the constraint file before the sum engine was laid
out. The sum engine with the raw image then gave 173.7 ps, against 112.9 ps
before. It was laid out again without the corrected 2x1x2 sums of column 0,
with the same constraints, and its tree now starts at 167.2 ps. The pile-up
unit takes no input from the sum engine, so its layout was not repeated. The
image inputs of the shape unit and the energy unit now take 232.9 ps, and
the inputs of the decision engine and the jet finder from the sum engine
169.2 ps. Both are later than the 145 ps with which those units were laid
out, so their layouts show less hold slack at those inputs than the
constraint file now gives.

The units below were laid out again after their figures went into the
constraint file, and their new arrivals were not put into it (Unit layouts,
below). Seven of these trees start later at BC than the file's figure, which
gives the inputs that they drive more hold delay than the rule asks. The
reduced mapper and the side aligner start 10.3 ps and 3.6 ps earlier, so the
layouts of the control unit, the readout pipeline, the pile-up unit and the
strip mapper time their inputs from the mapper, and those of the control unit
and the receiver their inputs from the side aligner, later than the rule
asks. In the latest layouts the hold slack at BC of the receiver's ``resync``
is 79.1 ps and that of the control unit's side inputs 69.5 ps or more, both more
than 3.6 ps (read in the timing analyzer on the routed netlists).

.. list-table::
   :header-rows: 1

   * - driving unit
     - clock arrival at BC, constraint file
     - clock arrival at BC, latest layout
   * - ``bcp_readout_pipe``
     - 299.9 ps
     - 329.4 ps
   * - ``bcp_derand``
     - 225.7 ps
     - 237.0 ps
   * - ``bcp_control``
     - 184.0 ps
     - 193.2 ps
   * - ``bcp_decision``
     - 117.2 ps
     - 159.4 ps
   * - ``bcp_link_align``
     - 118.9 ps
     - 121.9 ps
   * - ``bcp_object_sel``
     - 84.7 ps
     - 87.3 ps
   * - ``bcp_jet``
     - 103.6 ps
     - 105.7 ps
   * - ``bcp_tower_map``, 76 of 418 positions
     - 128.5 ps
     - 118.2 ps
   * - ``bcp_side_align``
     - 98.5 ps
     - 94.9 ps

The inputs of the three units with the most hold repair take these values.

.. list-table::
   :header-rows: 1

   * - unit
     - inputs
     - sources in the netlist
     - minimum input delay
   * - ``bcp_control``
     - ``rst_n``, register bus (AXI4-Lite), timing inputs
     - chip pins
     - 145.0 ps
   * - 
     - ``s_readout_busy``
     - chip pin ``rst_n``, ``bcp_derand``
     - 145.0 ps
   * - 
     - ``s_reg_rdata``, ``s_reg_ack``, ``s_reg_err``
     - eleven units, the receivers earliest
     - 44.8 ps
   * - 
     - ``s_rx_error``
     - ``bcp_link_rx``
     - 44.8 ps
   * - 
     - ``s_commit_done``
     - ``bcp_out_format``
     - 49.6 ps
   * - 
     - ``s_side_commit_done``
     - ``bcp_side_merge``
     - 79.0 ps
   * - 
     - ``s_side_aligned_*``, ``s_side_delay*``, ``s_side_keep``, ``s_side_error``
     - ``bcp_side_align``
     - 100.5 ps
   * - 
     - ``s_release``
     - chip pin ``s_timing_valid``, ``bcp_control``, ``bcp_link_align``
     - 120.9 ps
   * - 
     - ``s_release_seq``, ``s_aligned_*``, ``s_align_*``, ``s_strip_enable``
     - ``bcp_link_align``
     - 120.9 ps
   * - 
     - ``s_row_map_version``, ``s_row_zeroed``
     - ``bcp_tower_map``
     - 130.5 ps
   * - 
     - ``s_strip_row_map_version``, ``s_strip_row_zeroed``
     - ``bcp_strip_map``
     - 171.6 ps
   * - 
     - ``s_readout_error``, ``s_readout_margin_short``
     - ``bcp_derand``
     - 227.7 ps
   * - 
     - ``s_readout_side_too_many``
     - ``bcp_readout_pipe``
     - 301.9 ps
   * - 
     - ``s_rx_locked``, ``s_row_valid``, ``s_strip_row_valid``, ``s_side_release``, ``s_axil_wstrb``
     - none, unread
     - 44.8 ps
   * - ``bcp_readout_pipe``
     - ``rst_n``
     - chip pin
     - 145.0 ps
   * - 
     - ``s_result_*``, ``s_jet_data``
     - ``bcp_out_format``
     - 49.6 ps
   * - 
     - ``s_jet_valid``, ``s_jet_sof``
     - none, merged with ``s_result_valid`` and ``s_result_sof``
     - 49.6 ps
   * - 
     - ``s_side_*``
     - ``bcp_side_merge``
     - 79.0 ps
   * - 
     - ``s_aligned_*``
     - ``bcp_link_align``
     - 120.9 ps
   * - 
     - ``s_row_*``
     - ``bcp_tower_map``
     - 130.5 ps
   * - 
     - ``s_strip_row_*``
     - ``bcp_strip_map``
     - 171.6 ps
   * - 
     - ``s_xing_valid``, ``s_xing_bunch``, ``s_xing_seq``, ``s_xing_commit``
     - chip pin ``s_timing_valid``, ``bcp_control``
     - 145.0 ps
   * - 
     - ``s_xing_accept``, ``s_xing_event``, ``s_reg_*``
     - ``bcp_control``
     - 186.0 ps
   * - 
     - ``s_acc_resp_*``
     - ``bcp_derand``
     - 227.7 ps
   * - ``bcp_derand``
     - ``rst_n``, ``m_axis_tready``
     - chip pins
     - 145.0 ps
   * - 
     - ``s_tcopy_slot``, ``s_tcopy_index``, ``s_tcopy_empty``, ``s_rcopy_slot``, ``s_rcopy_index``, ``s_rcopy_empty``
     - none, merged into three added ports from ``bcp_readout_pipe``
     - 145.0 ps
   * - 
     - ``commit_armed``, ``s_reg_*``
     - ``bcp_control``
     - 186.0 ps
   * - 
     - ``s_acc_*``, the other ``s_tcopy_*`` and ``s_rcopy_*``, ``s_jcopy_*``, ``s_scopy_*``, ``s_xcopy_*``, ``s_cfg_*``
     - ``bcp_readout_pipe``
     - 301.9 ps

The table of the constraint file before it was derived from the netlist took
every unit input as a register output of the unit that the top level
connects to it. Against that table the derived one changes these inputs. The
chip pins reach the control unit's record and resync outputs through its
timing logic and the derandomizer's ``busy`` through the OR with ``rst_n``,
and the side aligner's ``m_side_resync`` joins the control unit's resync of
links 22 and 23. The other changes are inputs that synthesis drops or merges
(above).

.. list-table::
   :header-rows: 1

   * - unit and input
     - sources in the netlist
     - before
     - now
   * - ``bcp_link_align``, ``timing_resync``, ``s_xing_valid``,
       ``s_xing_bunch``, ``s_xing_seq``, ``s_xing_commit``
     - chip pin ``s_timing_valid``, ``bcp_control``
     - 186.0 ps
     - 145.0 ps
   * - ``bcp_readout_pipe``, ``s_xing_valid``, ``s_xing_bunch``,
       ``s_xing_seq``, ``s_xing_commit``
     - chip pin ``s_timing_valid``, ``bcp_control``
     - 186.0 ps
     - 145.0 ps
   * - ``bcp_side_align``, ``s_bcr_recover``
     - chip pins ``s_timing_valid`` and ``s_timing_bcr``, ``bcp_control``
     - 186.0 ps
     - 145.0 ps
   * - ``bcp_control``, ``s_readout_busy``
     - chip pin ``rst_n``, ``bcp_derand``
     - 227.7 ps
     - 145.0 ps
   * - ``bcp_link_rx``, ``resync``
     - ``bcp_control``, ``bcp_side_align`` (links 22 and 23)
     - 186.0 ps
     - 100.5 ps
   * - ``bcp_derand``, ``s_tcopy_slot``, ``s_tcopy_index``,
       ``s_tcopy_empty``, ``s_rcopy_slot``, ``s_rcopy_index``,
       ``s_rcopy_empty``
     - none, merged into ports from ``bcp_readout_pipe``
     - 301.9 ps
     - 145.0 ps
   * - ``bcp_control``, ``s_row_valid``, ``s_strip_row_valid``,
       ``s_side_release``, ``s_axil_wstrb``
     - none, unread in the unit
     - 130.5, 171.6, 100.5 and 145.0 ps
     - 44.8 ps
   * - ``bcp_link_rx``, ``s_reg_wdata``
     - none, unread in the unit
     - 186.0 ps
     - 100.5 ps

The side aligner's ``s_flush`` and the control unit's ``s_release`` are
reached from ``s_timing_valid`` too, through the link aligner's gates, but
keep the link aligner's 120.9 ps, which is earlier. The control unit's
``s_side_release`` follows the object selector's ``s_list_valid`` through
the side scheduler's bypass, but the control unit does not read it, so no
path runs through it. The six units whose values changed were laid out again (Layouts with
the derived input drivers, below).

Earlier releases gave every input one value. Release 1.1 was laid out with
100 ps, and the next layouts with 145 ps, from the earliest arrival in the
control unit (143.1 ps at BC) with the same margin and clock-to-output
delay. That value was optimistic by up to 100 ps for every input whose
driving unit starts its tree earlier, among them the receivers, the output
formatter and the aligner.

The layout runs at the slow corner (WC) for repair and reports both WC and the
fast corner (BC). The link aligner and the decision engine are laid out at
25% core utilization, the readout pipeline at 40% and the derandomizer at
42%, where macros take most of the area. The sum engine is laid out at 5%,
because its 11,211 port bits with the raw image and the corrected RoI cores
need a die perimeter of about 1,080 um at one pin every second track, and the
energy unit at 17% for its 4,369 port bits. The shape unit is laid out at
20%, because its 9,672 port bits need a die perimeter of about 930 um, and
the reduced tower mapper at 30% (below). The pile-up unit's 24,111 port bits
would need about 2,320 um at that spacing, so its pins take every track of
M4 and M5 and it is laid out at 13%. The other units, the strip mapper among
them, use 40%.

The macros of the aligner, the derandomizer, the readout pipeline and the
control unit are placed in columns, one at each core edge and pairs back to
back between them, so that every pin edge faces a channel of standard cells.
The rows keep 4 um from a pin edge. In these four units the clock port sits in
the middle of the left die edge and the clock tree is balanced to a skew of
30 ps. The pile-up unit has no macros but takes the same clock port and
tree. The
decision engine's macros are placed by the automatic placer with a 10 um halo.

The trees of the derandomizer and the readout pipeline reach 410 to 468 ps and
459 to 530 ps at WC in their latest layouts, so their inputs
need a few hundred picoseconds of delay to meet a minimum input delay of 45
to 320 ps. In release 1.0 they reached 399 to 549 ps. Other tree settings were tried in the
router on the placement of an earlier derandomizer layout, where the tree as
set reached 374 to 396 ps. Tree buffers of ``BUFx16f`` with a ``BUFx24`` root
gave 342 to 385 ps, a slew aim of 100 ps gave 361 to 396 ps, and a skew limit
of 60 ps with that slew aim and clusters of at most 80 um gave 367 to 403 ps.
None came near 150 ps, so the tree settings were kept. On the same placement,
hold repair with ``BUFx2`` cells and the buffer limit at 100% added 69,753
buffers and still left -280 ps at WC, while the PDK's hold buffers closed hold
at the placement estimate with 36,492.

In these two units, in the control unit and in the pile-up unit, the hold repair after the clock
tree and after global routing runs from layout hooks (``syn/hold_cts.tcl``, ``syn/hold_grt.tcl``)
in place of the flow's own. It may use the PDK's hold buffers (``HB1xp67``
to ``HB4xp67``), which stay on the don't-use list for every other step, and
aims at a hold margin of 25 ps instead of 10 ps. It keeps 60 ps of setup
slack in hand after the tree and 80 ps after global routing. In the layouts
with the strip readout and strip playback the worst hold slack after the
tree, before repair, is -344 ps in the control unit, -289 ps in the
derandomizer and -499 ps in the readout pipeline (with the
oldest-crossing-first copy order), so the hooks were kept for all three. A trial layout of the
control unit with the flow's own hold repair and ``BUFx2`` cells, run outside
``make pnr`` and without the equivalence checks, met setup and hold at both
corners and routed clean, but with 9,751 hold buffers against 6,602 with the
hooks. The derandomizer and the readout pipeline were not tried without them.
The pile-up unit took the hooks after the flow's own hold repair had stopped
at its buffer limit in its first layout (Pile-up unit, below).

Full-design synthesis
---------------------

Measured by ``make synth`` on the RTL in which a restarting strobe in phase 6
drops the record of the crossing closed in phase 5 (Control, section Local
timing), with the side aligner and the side merge in the top level. It was run
with ``IMPL_CORES=3`` and ``BUILD_DIR`` set to a folder of its own, and took
9 min 51 s on a machine shared with other jobs. The slack is the synthesis
estimate of the layout (wires, clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - cells
     - registers
     - area (um\ :sup:`2`)
     - worst setup slack, WC
     - latest path
   * - 1,235,222
     - 221,960
     - 489,488
     - +9 ps
     - ``word_index_reg`` to ``crc_reg`` of playback lane 6 (control unit)

``make synth`` with ``IMPL_CORES=4`` on the same RTL gave these figures to
the cell. On the RTL that empties the side lanes at every pending Fs it gives
1,235,168 cells, 222,464 registers, 489,838 um\ :sup:`2` and +10 ps, in
3 min 14 s. Its latest path stays within the pile-up unit, from the token
register (``token2_reg``) to a ring estimate register
(``g_ring[3].estimate3_reg``), and the side aligner has 23,375 cells, against
19,793. The driver table of the constraint file and the netlist simulations
(below) come from that run. The other figures of this section are those of
the run before.

The latest path stays within the control unit, from the word index register
of playback lane 6 (``u_playspy.u_play.g_lane[6].u_lane.word_index_reg``) to
the CRC register of the same lane, with 9 ps to spare. The path from the tower
mapper's token register to the ring sum registers of the pile-up unit, the
latest of the run before at +2 ps, is no longer among the four latest paths
between registers.

The record issue decision passes ``s_timing_valid`` through logic to
``m_xing_valid``, ``m_xing_bunch``, ``m_xing_seq`` and ``m_xing_commit``, and
from there to the playback lanes, the ARM check, the link aligner and the
readout pipeline. The estimate does not put it on the latest path. The four
latest paths from an input run from ``s_timing_valid`` to the timing error
counter (``timing_errors_reg``), with 48 to 63 ps to spare, through the
restart decode, which does not include the record issue. Every path through
the record issue therefore has 63 ps or more by the estimate.

Against the run on the RTL with pile-up subtraction (1,109,737 cells,
198,425 registers, 452,236 um\ :sup:`2`, +2 ps) the design grew by 125,485
cells, 23,535 registers and 37,252 um\ :sup:`2`. The control unit with the
side links adds 59,701 cells, the side merge 23,179, the side aligner 19,793,
the readout pipeline with the side capture 13,291, the derandomizer with the
side slices 4,889 and the receivers, two more of them, 3,691. The other units
moved by -527 cells (link aligner) to +2,072 cells (tower mapper).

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
     - 296,680
     - 40,985
     - +618 ps
   * - ``bcp_control``
     - 158,682
     - 54,875
     - -454 ps
   * - ``bcp_strip_map``
     - 106,782
     - 16,721
     - +618 ps
   * - ``bcp_pileup``
     - 101,292
     - 14,257
     - -347 ps
   * - ``bcp_decision``
     - 94,767
     - 21,852
     - +101 ps
   * - ``bcp_shape``
     - 83,340
     - 11,572
     - -388 ps
   * - ``bcp_readout_pipe``
     - 78,865
     - 215,085
     - -393 ps
   * - ``bcp_derand``
     - 66,600
     - 68,960
     - -449 ps
   * - ``bcp_link_align``
     - 46,132
     - 12,365
     - -13 ps
   * - ``bcp_jet``
     - 42,693
     - 6,417
     - +458 ps
   * - ``bcp_object_sel``
     - 27,589
     - 3,884
     - +474 ps
   * - ``bcp_sum_engine``
     - 26,754
     - 4,366
     - +1,145 ps
   * - ``bcp_side_merge``
     - 23,179
     - 3,447
     - +320 ps
   * - ``bcp_side_align``
     - 19,793
     - 5,681
     - -32 ps
   * - ``bcp_energy``
     - 14,297
     - 2,107
     - +215 ps
   * - ``bcp_out_format``
     - 4,638
     - 694
     - +222 ps
   * - ``bcp_link_rx`` (each of 24)
     - 1,673 to 1,749
     - 242 to 254
     - -71 to +309 ps
   * - top-level logic
     - 1,911
     - 223
     -

Nine unbuffered paths show negative slack, as in the run before. The latest
is the new path of the control unit, at -454 ps. It runs from
``s_timing_valid`` through the record issue to ``m_xing_valid`` and
``m_xing_commit``, and in side playback lane 22 through the drop flags of the
side queue's 128 entries, their count and the tail pointer to a queue entry's
enable flag (``u_playspy.u_play.g_lane[22].g_side.queue_enable``). The same
start reaches the bunch of a queue entry in lane 23 at -437 ps. Before the
change the side queue took ``m_xing_valid`` from a register. The run before
predates the side links, and its latest control unit path, from the write
data register of the register port to the timing error counter, had -341 ps.
The estimate above buffers the new path to 63 ps or more, and the layout of
the control unit meets setup on it (Control unit with the record drop in
phase 6, below).

The path of the link aligner (-13 ps) also starts at ``s_timing_valid``, but
reaches the aligner through ``m_timing_resync``, not through the record
issue, and ends at a lane's underflow counter (``underflows_reg``). The side
aligner's path (-32 ps) runs from its table read register (``table_rd_reg``)
to a lane's ``head_tag_reg``. Receivers 3 and 9 came out negative (-48 and
-71 ps), and receivers 2, 5, 12 and 17, negative in the run before, came out
positive, so this figure moves by tens of picoseconds between runs. The
paths of the pile-up unit, the shape unit, the readout pipeline and the
derandomizer are of the same kind as in the run before. Those of the pile-up
unit and the derandomizer cross two units and are timed in the layouts only
against the port budgets.

Unit layouts
------------

Measured by the unit targets of ``make pnr`` (above), each by
``make build/impl/unit/UNIT/result.txt`` with ``IMPL_CORES=4``. Each unit is
synthesized alone, so its cell count differs a little from the full-design
figure. Slack is in ps after routing. The rows of the control unit, the
receiver, the link aligner, the readout pipeline, the derandomizer and the
side aligner were measured with the driver table derived from the netlist,
one target at a time, the side aligner on the RTL that empties the side lanes
at every pending Fs and the others on the RTL with the record drop in phase
6 (Layouts with the derived input drivers, below). The rows of the object
selector, the jet finder, the decision engine and the tower mapper were
measured on the RTL with the side capture in a unit of its own, with
``IMPL_CORES=3``, one target at a time and the delays by driving unit
(sections of these units, below). The row of
the pile-up unit was measured on the RTL with pile-up subtraction and the
raw image, and the row of the sum engine on that RTL without the
corrected 2x1x2 sums of column 0, with ``IMPL_CORES=3``, both with the
delays by driving unit. The row of the side merge was measured on the RTL
with the side merge, with ``IMPL_CORES=2`` and its inputs from the side
aligner at 44.8 ps (Side merge, below). The row of the pulse
processor was measured on the RTL with the phase-6 record rule, with its own
constraint file and ``IMPL_CORES=3`` (Pulse processor, below).
Every other row was measured on the RTL of the strip
links, with 145 ps on every input and at most two targets at a time, and was
not laid out again with the delays by driving unit (Not run, below). Routed
nets counts signal nets with two or more pins, and every one of them has a
wire. The equivalence columns give the check's exit code, where only 0 is a
pass.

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
     - 157,678
     - 54,733
     - +2
     - +47
     - +64
     - +578
     - +11
     - 0
     - 209,237
     - 0
     - 0
   * - ``bcp_link_rx``
     - 1,630
     - 240
     - +8
     - +306
     - +33
     - +1,025
     - +11
     - 0
     - 1,948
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
     - 27,104
     - 4,376
     - +1,080
     - +908
     - +35
     - +1,355
     - +8.0
     - 0
     - 62,323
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
     - 27,417
     - 3,922
     - +153
     - +733
     - +35
     - +1,250
     - +16
     - 0
     - 33,932
     - 0
     - 0
   * - ``bcp_link_align``
     - 45,219
     - 12,326
     - +12
     - +93
     - +51
     - +788
     - +16
     - 0
     - 72,136
     - 0
     - 0
   * - ``bcp_jet``
     - 43,710
     - 6,479
     - +214
     - +850
     - +42
     - +1,288
     - +7.7
     - 0
     - 52,390
     - 0
     - 0
   * - ``bcp_readout_pipe``
     - 79,075
     - 215,057
     - +137
     - +9.1
     - +29
     - +823
     - +6.6
     - 0
     - 220,227
     - 0
     - 0
   * - ``bcp_derand``
     - 65,612
     - 68,892
     - +91
     - +31
     - +0.5
     - +577
     - +23
     - 0
     - 145,148
     - 0
     - 0
   * - ``bcp_decision``
     - 95,264
     - 22,006
     - +128
     - +743
     - +37
     - +1,274
     - +3.1
     - 0
     - 132,126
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
     - 79,058
     - 11,158
     - +353
     - +1,102
     - +43
     - +1,354
     - +7.3
     - 0
     - 95,676
     - 0
     - 0
   * - ``bcp_pileup``
     - 99,878
     - 14,194
     - +20
     - +6.1
     - +69
     - +916
     - +24
     - 0
     - 234,605
     - 0
     - 0
   * - ``bcp_side_merge``
     - 23,437
     - 3,431
     - +215
     - +627
     - +36
     - +1,210
     - +12
     - 0
     - 32,338
     - 0
     - 0
   * - ``bcp_side_align``
     - 23,210
     - 6,107
     - +106
     - +310
     - +35
     - +792
     - +20
     - 0
     - 32,950
     - 0
     - 0
   * - ``bcp_pulse_top``
     - 74,322
     - 13,257
     - +41
     - +458
     - +35
     - +741
     - +9.0
     - 0
     - 82,095
     - 0
     - 0

The link receiver is laid out with its default parameters. Its 22
instances in the top level differ only in parameters.

The port hold budget was measured on the control unit, the derandomizer and
the readout pipeline, each laid out with the minimum input delay of 100 ps,
of 145 ps and by driving unit (Constraints, above), with the RTL and settings
otherwise the same. Every figure below was measured by
``make build/impl/unit/UNIT/result.txt``, one target per unit and layout,
with ``BUILD_DIR`` set to a folder of its own for each set. The RTL is that
of release 1.1 for the 100 ps and 145 ps rows of the derandomizer and the
readout pipeline, whose RTL did not change until the strip readout, and for
the first two rows of the control unit. The control unit's third and fourth
rows are on the RTL with the strip links, before the strip playback. The
layouts with 100 ps were made from a copy of the tree with the earlier
constraint file, with ``IMPL_CORES=2`` and two targets at a time, and they
gave the figures of release 1.1 to the decimal. The layouts by driving unit
were made with ``IMPL_CORES=4``, one at a time, with the arrivals of the 145
ps layouts for the three units themselves (161.7, 190.4 and 212.5 ps). Hold
buffers counts the buffers that hold repair inserted and that are left in
the routed netlist, whatever cell a later repair gave them. Hold cells counts
the cells of the PDK's hold buffer types (``HB1xp67`` to ``HB4xp67``),
including buffers that hold repair resized to one. Both come from the route
report.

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
   * - ``bcp_control``, strip links
     - 145 ps
     - 7,671
     - 7,547
     - +132.3
     - +57.4
     - +664.7
     - +7.8
   * - ``bcp_control``, strip links
     - by driving unit
     - 9,049
     - 8,991
     - +316.1
     - +58.9
     - +697.5
     - +17.5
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
   * - ``bcp_readout_pipe``, first run
     - by driving unit
     - 40,050
     - 40,173
     - -5.3
     - +70.1
     - +969.4
     - +12.4
   * - ``bcp_readout_pipe``, setup aim 80 ps
     - by driving unit
     - 44,833
     - 45,294
     - +25.3
     - +72.6
     - +925.8
     - +9.8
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
   * - ``bcp_derand``
     - by driving unit
     - 34,024
     - 29,525
     - +208.8
     - +69.6
     - +692.9
     - +24.0

Against 145 ps, the delays by driving unit took 34% of the hold buffers and
36% of the hold cells from the derandomizer, whose inputs from the readout
pipeline then started at 214.5 ps. Hold repair inserted 22,065 buffers there
after the tree and 7,237 after global routing, against 31,795 and 19,614. In
the control unit the hold buffers rose by 18% and the hold cells by 19%,
because its inputs from the receivers (44.8 ps), the output formatter
(49.6 ps), the aligner (120.9 ps) and the mapper (130.5 ps) are now timed
earlier than 145 ps. Its worst hold slack after the tree fell from -180 ps to
-274 ps, at ``error_status_reg``, behind the receivers' error flags. Both
layouts pass.

The readout pipeline takes its result and jet frames from the output
formatter, whose tree starts at 47.6 ps, so those inputs now start at
49.6 ps instead of 145 ps. The first run failed setup at WC by 5.3 ps, on the
path from ``s_jet_valid`` through the jet word select to ``jet_stage_reg``.
It carries 16 hold buffers, because ``s_jet_valid`` and the select logic
behind it also reach endpoints that need hold delay, and it lost 82 ps from
the global-route estimate (+76 ps) to the routed wires. Setup repair of this
unit was then set to aim at 80 ps after the tree and after global routing
(``SETUP_SLACK_MARGIN`` in ``syn/config.mk``), and at 150 ps since the
layout with the oldest-crossing-first copy order (below). The second run
passes with 25 ps of setup slack at WC, on the path from ``s_reg_wdata`` to
``tower_slices_reg``, and hold at BC is met by 9.8 ps, from
``stage_link_reg`` to a tower copy memory data pin, just under the 10 ps of
the flow's default margin. Its tree came out later, 403 to 467 ps at WC
against 374 to 430 ps, and it carries 3% more hold buffers than with 145 ps.
Registering the jet frame inputs (``s_jet_valid``, ``s_jet_sof`` and
``s_jet_data``) before the jet word select would take the input hold delay
off the select path. This is an RTL change and was not made.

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

The control unit passes on the RTL with the strip playback and spy
(101,779 cells, against 58,203 before), in a step of about 12 minutes. Its
44 memories of 256x64, 24 for the tower links and 20 for the strip links,
stand in eight columns of six on a core of about 335 um at 40% utilization
(``MACRO_COLUMN_PAIRS = 3``), because six columns would need eight rows of
42 um. It takes the hold repair of the derandomizer and the readout
pipeline (above). With the minimum input delays by driving unit 8,325
endpoints missed hold after the tree, by up to 344 ps at
``error_status_reg``, and the repairs added 15,067 hold buffers there and
4,382 after global routing. Detailed routing cleared the 14,315 violations
of its first pass. Its clock tree reaches 323 to 378 ps at WC and 184 to
225 ps at BC, against 270 to 313 ps and 161 to 186 ps before the strip
playback. Setup is met with 317 ps to spare at WC, on the path from the
input ``s_timing_valid`` to the event counter (``u_timing.event_reg``). Hold
at BC is met by 12.6 ps, from a spy word register (``u_spy.word_data_reg``)
to a data pin of a spy memory.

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

The readout pipeline with the side rows (79,030 cells, 74 macros of
256x256) is laid out whole by
``make build/impl/unit/bcp_readout_pipe/result.txt`` with ``IMPL_CORES=2``.
The side pipeline memory of 256x576 bits takes three macros
(``u_side_ram``), so the macros stand in nine columns of eight and two in
the column at the east core edge, on a core of about 738 um at 40%
utilization. The layout passes at the first run, in 15 min 20 s on a machine
shared with other jobs. Setup is met with 84.3 ps to spare at WC, on the path
from ``s_jet_valid`` to ``jet_stage_reg``, against 93.7 ps before the side
rows, and hold at BC by 12.0 ps, from a link row register
(``stage_link_reg``) to a tower memory, against 6.5 ps. Hold at WC fell from
+69.0 ps to +30.2 ps. The tree reaches 476.6 to 573.0 ps at WC and 299.9 to
358.0 ps at BC, against 458.7 to 529.7 ps and 290.7 to 334.7 ps. The routed
netlist carries 79,093 buffers from hold repair and 78,954 cells of the hold
buffer types, against 71,780 and 75,213. Both equivalence checks end at exit
code 0, with the 74 macros compared at their pins. The side frame inputs take
the receiver's arrival (44.8 ps), because the side merge has no layout yet.
The BC arrival of 299.9 ps went into the constraint file before the
derandomizer was laid out.

The readout pipeline with its ten strip pipeline memories and the
oldest-crossing-first copy order (65,431 cells, 71 macros of 256x256) was
laid out by the same target with ``IMPL_CORES=4``. Each
strip memory of 256x640 bits takes three macros, like each tower link memory,
and the jet row memory of 256x384 bits takes two. The macros stood in nine
columns of eight on a core of about 720 um at 40% utilization
(``MACRO_COLUMN_PAIRS = 4``), because a core of that height holds eight rows
of 84 um. The column at the east core edge stayed empty, since the placement
fills ten columns in name order.

The first run, with setup repair aiming at 80 ps, failed setup at WC by
29.1 ps at one endpoint, on the path from ``s_aligned_index`` through the
strip row select and 30 hold buffers to ``stage_strip_reg``. Every other
figure passed: hold +71.8 ps at WC and +8.5 ps at BC, setup +860.7 ps at BC,
no router violation, every net routed and both equivalence checks at exit
code 0. The global-route estimate had given that path +86 ps, with the clock
at its register 666 ps after the edge at WC. The routed tree reached the
register at 517 ps, so the path lost 148 ps of required time, while its
data arrived 33 ps sooner. Setup repair of this unit therefore aims at
150 ps after the tree and after global routing (``SETUP_SLACK_MARGIN`` in
``syn/config.mk``), while hold repair still keeps 80 ps in hand.

The second run passes. Its tree reaches 459 to 530 ps at WC and 291 to
335 ps at BC, against 513 to 612 ps and 316 to 384 ps in the layout before
the copy order changed, and 491 to 577 ps and 300 to 356 ps in the first
run. With the minimum input delays by driving unit 27,405 endpoints missed
hold after the tree, by up to 499 ps. Hold repair added 57,669 hold buffers
after the tree and 24,690 after global routing, which closed hold and raised
the utilization to 42%. Detailed routing cleared the 10,962 violations of its
first pass. The worst setup path at WC runs from the register bus input
``s_reg_addr`` to ``reg_err_reg``, with 94 ps to spare, and the worst path
between registers from ``result_index_reg`` to the result copy's ready queue
(``u_result_copy.ready_slot_reg``), with 308 ps. Hold at BC is met by
6.5 ps only, from a link row register (``stage_link_reg``) to a data pin of
a tower memory, below the 25 ps that hold repair aims at on the wires of the
global route. The routed netlist carries 71,780 buffers from hold repair and
75,213 cells of the hold buffer types, against 86,916 and 80,357 in the
first run. Each run took about 14 minutes.

The layout on the RTL before the copy order changed (62,112 cells) passed
with setup repair aiming at 80 ps, with 32 ps of setup slack at WC and
3.5 ps of hold slack at BC.

The layout before the strip readout, on the RTL of release 1.1, passed with
the same settings and 41 macros in seven columns of six on a core of 550 um.
Its figures are in the table of the port hold budget (above).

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

The derandomizer with the side slices (65,612 cells, 53 macros) is laid out
whole by ``make build/impl/unit/bcp_derand/result.txt`` with
``IMPL_CORES=2``, after the readout pipeline, with its inputs from there at
301.9 ps. The nine side-word memories of 256x64 bits (``g_side``) join the
28 memories of 64x256, ten result memories and six jet-word memories. Six
columns would need nine rows of up to 46.8 um on a core of about 409 um, so
the macros stand in eight columns of seven (``MACRO_COLUMN_PAIRS = 3``) at
42% utilization. The layout passes at the first run, in 18 min 30 s on a
machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - figure
     - with side slices
     - before
   * - cells, synthesized alone
     - 65,612
     - 61,212
   * - setup slack, WC and BC
     - +108.4 ps, +584.6 ps
     - +43.0 ps, +528.0 ps
   * - hold slack, WC and BC
     - +24.2 ps, +22.9 ps
     - +54.4 ps, +23.7 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 24,908, 24,602
     - 30,986, 25,408
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 143,751, 0
     - 145,853, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 386.2 to 450.7 ps, 225.7 to 254.4 ps
     - 410.1 to 467.9 ps, 222.3 to 282.2 ps

Setup is met with 108.4 ps to spare at WC, on the path from the input
``s_acc_nresult`` through Ns = Nr + Nj + Nx and the truncation compare to
``truncated_count_reg``. The busy rule's paths through the same sum and the
multiply by BUSY_EVENTS + 1 are not among the worst, so they were left as
they are. Hold at BC is met by 22.9 ps, within the item queue of the
formatter (``u_format.u_item_fifo.hold_reg``). Detailed routing cleared the
17,747 violations of its first pass. The BC arrival of 225.7 ps went into
the constraint file after this layout, which raises the minimum input delay
of the readout pipeline's ``s_acc_resp_*`` from the 224.3 ps of its layout
to 227.7 ps, so that layout gives those inputs more hold delay than the rule
asks.

The derandomizer with the strip slices in its tower store (61,212 cells, 44
macros, against 46,445 cells before) was laid out whole by the same target
with ``IMPL_CORES=4``. The strip slices share the
tower store's tiles, so its 28 memories of 64x256, ten result memories of
256x64 and six jet-word memories of 256x64 are the same as before. They stood
in six columns of eight on a core of about 388 um at 42% utilization. The
64x256 memories of a column were 0.7 um apart, and the layout still routed
clean.

It was laid out again, on the same RTL and settings, once the readout
pipeline's tree had moved from 316.1 to 290.7 ps at BC, so that its inputs
from the readout pipeline take 292.7 ps instead of 318.1 ps. This layout
passes at the first run, and its figures replace those of the layout with
318.1 ps.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, synthesized alone
     - 61,212
   * - setup slack, WC and BC
     - +43.0 ps, +528.0 ps
   * - hold slack, WC and BC
     - +54.4 ps, +23.7 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 30,986, 25,408
   * - router DRC violations
     - 0
   * - signal nets, of them without a wire
     - 145,853, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 410.1 to 467.9 ps, 222.3 to 282.2 ps
   * - run time of the target
     - 19 min 40 s (16 min 49 s of layout), ``IMPL_CORES=4``, with the
       machine shared with another job

With the minimum input delays by driving unit 12,876 endpoints missed hold
after the tree, by up to 289 ps at ``tower_alloc_reg``. Hold repair added
19,374 buffers there and 11,612 after global routing, 4,694 of them in the
hold repair itself and 6,918 in the hold passes of the setup repair before
it, which together are the 30,986 buffers left in the routed netlist. The
core utilization rose to 46%. Global routing left 12% of the die asking for
more tracks than detailed routing can fill, and detailed routing cleared the
26,190 violations of its first pass. Setup is met with 43 ps to spare at WC,
on the path from the input ``s_acc_valid`` through hold buffers and an adder
chain to ``busy_reg``. The worst path between registers, from
``u_format.s1_part_reg`` to the formatter's item queue, has 193 ps. Hold at
BC is met by 23.7 ps, on ``u_format.meta_header_reg``, whose enable loop
holds its own value. The final report lists 267 pins above the slew limit of
320 ps, the worst at 931 ps. Slew is not among the pass figures and is not
repaired beyond the flow's steps.

The layout with 318.1 ps had passed with setup +6.9 ps at WC, on the path
from ``s_reg_addr`` through hold buffers and the increment of
``busy_cycles_reg``, hold +39.4 ps at WC and +23.9 ps at BC, 29,372 buffers
from hold repair and a tree of 414 to 483 ps at WC and 224 to 288 ps at BC.

Before the strip readout, on the RTL of release 1.1, the derandomizer passed
with 145 ps (setup +115 ps at WC on ``lost_count_reg``) and with the delays
by driving unit (+209 ps). With 100 ps it had 14 ps on the same counter, from
``s_reg_sel``, and the setup repair after global routing ended worse than it
began and was undone by the router.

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

The reduced mapper was laid out a third time, on the RTL with the live flag
of every position, by ``make build/impl/unit/bcp_tower_map.pos76/result.txt``
with ``IMPL_CORES=3`` and the minimum input delays by driving unit, against
145 ps on every input before. It has 79,058 cells, against 78,006, and
passes at the first run, in 17 min 36 s with the machine shared with other
jobs.

.. list-table::
   :header-rows: 1

   * - figure
     - em mask output, 145 ps
     - live flags, by driving unit
   * - cells, synthesized alone
     - 78,006
     - 79,058
   * - synthesis slack, WC
     - +545 ps
     - +353 ps
   * - setup slack, WC and BC
     - +1,103.1 ps, +1,392.8 ps
     - +1,101.8 ps, +1,354.1 ps
   * - hold slack, WC and BC
     - +40.7 ps, +9.4 ps
     - +42.6 ps, +7.3 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 6,043, 0
     - 6,341, 0
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 93,977, 0
     - 95,676, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 223.4 to 264.0 ps, 128.5 to 158.8 ps
     - 198.3 to 243.0 ps, 118.2 to 149.1 ps

After the tree 1,651 endpoints missed hold, by up to 151 ps at
``lane_reg``, and hold repair added 5,434 buffers there and 907 after global
routing. Global routing left 85 tracks of overflow, and detailed routing
cleared the 14,992 violations of its first pass. The worst setup path at WC
runs from ``row_zeroed_reg`` to the output ``m_row_zeroed``, with 1,102 ps
to spare. Hold at BC is met by 7.3 ps, from the select stage's
``pick_reg`` to ``assembled_reg``, below the 10 ps that hold repair aims at
on the wires of the global route.

The tree now starts at 118.2 ps at BC, 10.3 ps earlier than the 128.5 ps of
the constraint file, which was not changed. By the rule the inputs driven by
the mapper would take 120.2 ps instead of 130.5 ps, so the layouts of the
units that it drives (the control unit, the readout pipeline, the pile-up
unit and the strip mapper) time those inputs 10.3 ps later than the rule
asks, and their hold there is not shown to that figure. The tree of the
whole mapper, which has no layout, would be larger.

Control unit with the side links
--------------------------------

The control unit with the side links (side playback lanes, side spy buffers
and their table, side error bits and the commit completion on
``s_side_commit_done``) passes at the first run of
``make build/impl/unit/bcp_control/result.txt`` with ``IMPL_CORES=2`` and
``BUILD_DIR`` set to a folder of its own, in 22 minutes with the machine
shared with other jobs. The side inputs from the side aligner and the side
merge take the receiver's clock arrival, because neither unit had a layout
(Constraints, above). The figures before are those of the layout with the
strip playback and spy.

.. list-table::
   :header-rows: 1

   * - figure
     - strip playback and spy
     - side links
   * - cells, synthesized alone
     - 101,779
     - 157,013
   * - synthesis slack, WC
     - +14 ps
     - +17 ps
   * - setup slack, WC and BC
     - +316.9 ps, +690.1 ps
     - +49.0 ps, +539.3 ps
   * - hold slack, WC and BC
     - +72.6 ps, +12.6 ps
     - +66.2 ps, +9.4 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 19,733, 20,028
     - 30,487, 29,958
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 138,543, 0
     - 211,810, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 323.4 to 377.6 ps, 184.0 to 224.7 ps
     - 474.1 to 534.1 ps, 254.6 to 311.8 ps

Its 48 memories of 256x64 are the 24 playback and 24 spy buffers. Each side
playback lane drops pending samples when a commit changes SIDE_DELAY, and
that decision over its 128 queued samples was the latest new path of the
netlist before this change, at -200 ps with ideal clocks and unbuffered
wires (``report_checks`` on the netlist of the synthesis step). Each sample
is now compared with the new slot one cycle ahead (Control, section Playback
and spy). On the netlist of this target the side queue's latest path by the
same measure is still -224 ps. It runs from control's copy of SIDE_DELAY
(``side_delay_shadow_reg``) through the record's drop condition, the count
of the flags and the tail pointer to a resync flag of the queue
(``queue_resync``), and the layout meets setup on it. Counting the flags
apart from the record's drop condition would take that compare off the
path, and was not done. The side spy's compare of the side sequence number
with its 64 entries was left as it was. By the same measure it has -5 ps,
with the full input budget of 748.5 ps.

After the tree, hold repair added 24,881 buffers and took the worst setup
slack from +316 ps to +60 ps, and added 301 after global routing. Setup at
WC is met by 49.0 ps, on the path from the input ``s_side_aligned_index``
through eight hold buffers and the side spy's compare to
``u_spy.side_addr_reg``. Those hold buffers come from the input's minimum
delay of 44.8 ps. Hold at BC is met by 9.4 ps, below the 10 ps that hold
repair aims at, from a spy word register (``u_spy.word_data_reg``) to a data
pin of a spy memory, as before. The clock tree starts 70.6 ps later at BC
than the figure of 184.0 ps in the constraint file, which the units driven by
control take, so their inputs from control are given more hold delay than
the rule asks. The constraint file was not changed for it.

Control unit with the record drop in phase 6
--------------------------------------------

The control unit was laid out again after the record of a crossing became
subject to a restarting strobe in its phase 6 (Control, section Local
timing). The issue decision is decoded from ``s_timing_valid`` without a
register, so a new path runs from that input through ``m_xing_valid``,
``m_xing_bunch``, ``m_xing_seq`` and ``m_xing_commit`` to the playback and
spy lanes, the ARM check and the register read data (BUNCH, EVENT,
ACCEPT_COUNT). The layout passes at the first run of
``make build/impl/unit/bcp_control/result.txt`` with ``IMPL_CORES=3`` and
``BUILD_DIR`` set to a folder of its own, in 18 min 38 s (9 min 26 s of
layout) with the machine shared with other jobs. Its constraints are those
of the current constraint file, so the inputs from the derandomizer take its
arrival of 225.7 ps and the side inputs those of the side aligner and the
side merge. The figures before are those of the layout with the side lane
mask, the second down counter of SPY_STATUS bit 3 and the one-hot side spy
select.

.. list-table::
   :header-rows: 1

   * - figure
     - side lane mask
     - record drop in phase 6
   * - cells, synthesized alone
     - 156,890
     - 157,678
   * - synthesis slack, WC
     - +40 ps
     - +2 ps
   * - setup slack, WC and BC
     - +57.9 ps, +562.3 ps
     - +141.4 ps, +599.4 ps
   * - hold slack, WC and BC
     - +61.0 ps, +14.6 ps
     - +54.7 ps, +10.7 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 28,241, 25,885
     - 25,698, 24,235
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 209,117, 0
     - 208,694, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 390.8 to 454.5 ps, 221.6 to 262.6 ps
     - 342.3 to 404.9 ps, 193.1 to 244.9 ps

The synthesis estimate leaves 2 ps, on a path of the register port from the
address register (``u_axil.addr_reg``) to a pending count of playback lane 23
(``pending_reg``). Unbuffered and with ideal clocks, the unit's latest path
is the new one, at -274 ps, from ``s_timing_valid`` through the record issue
and the side queue's drop count to an entry of the side queue of lane 23.
Setup repair after the tree took the worst slack from -3.9 ps to +289 ps,
and while it worked the ``m_xing_bunch`` outputs were for a time its worst
endpoints.

After the tree 10,080 endpoints missed hold, by up to 345 ps at
``strip_error_status_reg``. Of the 25,698 buffers of hold repair, 18,428
were added after the tree and 7,270 after global routing. Detailed routing
cleared the 18,815 violations of its first pass, and the routed core is at
43% utilization.

Setup at WC is met by 141.4 ps, on the new path, from the input
``s_timing_valid`` through eight hold buffers at its end to bit 1 of
ERROR_STATUS (``error_status_reg``), where the clock arrives at 367.0 ps.
By the RTL every path from that input to this register runs through the
record issue and the refusal of a register write, which blocks the clear of
ERROR_STATUS. The refusal depends on the ARM check's compare of
COMMIT_TARGET with ``m_xing_bunch`` and on the CANCEL check, which reads
``m_xing_valid`` and ``m_xing_commit``. The path of the layout before, from
``s_timing_valid`` to the accept counter (``u_timing.accept_count_reg``),
had 57.9 ps. Hold at BC is met by 10.7 ps, from a spy word register
(``u_spy.word_data_reg``) to a data pin of a spy memory, as before. The
tree starts at 193.1 ps at BC, later than the 184.0 ps of the constraint
file, which was not changed.

The new path leaves the unit on ``m_xing_valid``, ``m_xing_bunch``,
``m_xing_seq`` and ``m_xing_commit``, which the link aligner and the readout
pipeline take. The signals follow the chip pin ``s_timing_valid`` through
the control unit's gates, so those inputs now take the chip pins' 145 ps for
hold, and both units were laid out again with it (Layouts with the derived
input drivers, below). For setup their layouts time them against the
748.5 ps input budget, which does not cover the path through the control
unit. The full synthesis estimate times the path across the units, with
63 ps or more (Full-design synthesis, above).

Decision engine with the corrected cores
----------------------------------------

The decision engine takes the object RoI field from the corrected RoI cores
(``s_roi_core``) and keeps the local maxima on the raw cores. It was laid
out again by ``make build/impl/unit/bcp_decision/result.txt`` with
``IMPL_CORES=3``, ``BUILD_DIR`` set to a folder of its own and the minimum
input delays by driving unit, against 145 ps on every input before. It has
95,264 cells and passes at the first run, in 14 min 11 s with the machine
shared with other jobs.

.. list-table::
   :header-rows: 1

   * - figure
     - shape tests, 145 ps
     - corrected cores, by driving unit
   * - cells, synthesized alone
     - 94,341
     - 95,264
   * - synthesis slack, WC
     - +62 ps
     - +128 ps
   * - setup slack, WC and BC
     - +221.1 ps, +1,014.2 ps
     - +743.1 ps, +1,273.9 ps
   * - hold slack, WC and BC
     - +31.9 ps, +6.3 ps
     - +36.8 ps, +3.1 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 24,124, 0
     - 22,327, 0
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 133,532, 0
     - 132,126, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 177.0 to 342.2 ps, 117.2 to 214.6 ps
     - 253.8 to 308.9 ps, 159.4 to 197.5 ps

After the tree 5,652 endpoints missed hold, by up to 199 ps at
``strip_zeroed_reg``, which registers the shape unit's
``s_strip_zeroed``. Hold repair added 20,210 buffers there and 2,117 after
global routing, and detailed routing cleared the 10,374 violations of its
first pass. The worst setup path at WC runs from the register bus input
``s_reg_addr`` through eight hold buffers to the table read data
(``u_tables.rdata_reg``), with 743 ps to spare, against 221 ps before. Hold at BC is met by 3.1 ps only, from the pending
threshold rows of the tables (``u_tables.pending_rows_reg``) to
``active_rows_reg``, below the 10 ps that hold repair aims at on the wires
of the global route.

The tree spreads less than before and starts later, at 159.4 ps at BC
against the 117.2 ps of the constraint file, which was not changed. The
inputs that the decision engine drives therefore keep 119.2 ps, which gives
them more hold delay than the rule asks.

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

The jet finder was laid out again on the RTL that takes the jet ET and the
size-bit compare from the corrected RoI cores (``s_roi_core``), by the same
target with ``IMPL_CORES=3`` and the minimum input delays by driving unit
(Constraints, above). It has 43,710 cells and passes at the first run, in
7 min 13 s with the machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - figure
     - column delay, 145 ps
     - corrected cores, by driving unit
   * - cells, synthesized alone
     - 43,730
     - 43,710
   * - synthesis slack, WC
     - +116 ps
     - +214 ps
   * - setup slack, WC and BC
     - +870.7 ps, +1,308.9 ps
     - +850.1 ps, +1,287.8 ps
   * - hold slack, WC and BC
     - +40.7 ps, +8.5 ps
     - +41.6 ps, +7.7 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 4,780, 0
     - 3,508, 0
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 53,708, 0
     - 52,390, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 176.3 to 204.6 ps, 103.6 to 124.7 ps
     - 178.2 to 207.2 ps, 105.7 to 124.5 ps

After the tree 1,381 endpoints missed hold, by up to 68.7 ps, and hold
repair added 2,823 buffers there and 685 after global routing. Detailed
routing cleared the 4,353 violations of its first pass. The worst setup path
at WC again runs from ``s_local_max`` into the ranking
(``u_rank_sort.new_beats_reg``), with 850 ps to spare. Hold at BC is met by
7.7 ps within the column delay (``delay_reg``), below the 10 ps that hold
repair aims at on the wires of the global route.

Link aligner with the flush output
----------------------------------

The link aligner now drives its flush pulse on ``m_flush`` for the side
aligner (45,219 cells, against 45,194). It was laid out by
``make build/impl/unit/bcp_link_align/result.txt`` with ``IMPL_CORES=3`` and
``BUILD_DIR`` set to a folder of its own, for the first time with the minimum
input delays by driving unit. Its inputs from the receivers take 44.8 ps and
those from the control unit 186.0 ps, against 145 ps on every input before.

The first run kept the flow's own hold repair. After the tree 7,998
endpoints missed hold, by up to 256 ps at the write data of a lane's
register file, and hold repair stopped at its buffer limit after the tree
(11,477 buffers) and after global routing (13,769). Hold at BC was missed by
23.8 ps, from a lane's read pointer (``rd_ptr_reg``) to the read address of
its register file, and hold at WC was met by 0.4 ps. Setup was met by
213.9 ps at WC and 814.1 ps at BC, the router left no violation and both
netlists were equivalent (exit code 0).

The aligner therefore takes the hold repair hooks of the large units
(Constraints, above), with the PDK's hold buffers and a hold margin of
25 ps, and the second run passes in 7 min 42 s.

.. list-table::
   :header-rows: 1

   * - figure
     - strip links, 145 ps
     - flush output, by driving unit
   * - cells, synthesized alone
     - 45,194
     - 45,219
   * - synthesis slack, WC
     - +0 ps
     - +12 ps
   * - setup slack, WC and BC
     - +609.8 ps, +775.7 ps
     - +153.1 ps, +803.0 ps
   * - hold slack, WC and BC
     - +28.2 ps, +4.3 ps
     - +55.7 ps, +16.8 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 17,900, 0
     - 16,444, 15,766
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 73,125, 0
     - 71,766, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 207.3 to 237.1 ps, 118.9 to 144.7 ps
     - 207.6 to 239.1 ps, 122.1 to 144.4 ps

Hold repair added 13,865 buffers after the tree and 2,579 after global
routing, and detailed routing cleared the 3,492 violations of its first
pass. Setup at WC is met by 153.1 ps on the path from the input
``s_rx_first`` through 13 hold buffers to a lane's ``desc_crc_ok``, and the
worst path between registers, from ``due_bunch_reg`` to a lane's
``desc_count_reg``, has 173.2 ps. Hold at BC is met by 16.8 ps, from a
lane's ``active_reg`` to its register file.

Like ``m_release``, ``m_flush`` is formed by gates from the input
``timing_resync``. The driver table finds the chip pin ``s_timing_valid``,
the control unit and the aligner behind the side aligner's ``s_flush``, so
it takes the aligner's 120.9 ps, the earliest of the three (Constraints,
above).

Object selector with the key flags
----------------------------------

The object selector carries the key flag of each object through its ranking
as one bit more of the sorted word and drives the ranked flags on
``m_keys`` for the side aligner (27,417 cells, against 27,357). It passes at
the first run of ``make build/impl/unit/bcp_object_sel/result.txt`` with
``IMPL_CORES=3``, in 6 min 11 s with the machine shared with other jobs. Its
inputs take the decision engine's 119.2 ps, against 145 ps before.

.. list-table::
   :header-rows: 1

   * - figure
     - strip links, 145 ps
     - key flags, by driving unit
   * - cells, synthesized alone
     - 27,357
     - 27,417
   * - synthesis slack, WC
     - +30 ps
     - +153 ps
   * - setup slack, WC and BC
     - +805.1 ps, +1,282.2 ps
     - +733.2 ps, +1,250.3 ps
   * - hold slack, WC and BC
     - +28.2 ps, +15.7 ps
     - +35.0 ps, +15.7 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 457, 0
     - 1,198, 0
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 33,165, 0
     - 33,932, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 136.2 to 164.3 ps, 84.7 to 104.8 ps
     - 144.2 to 174.3 ps, 87.3 to 107.8 ps

After the tree 496 endpoints missed hold, by up to 56.6 ps, and hold repair
added 888 buffers there and 310 after global routing. The worst setup path
at WC runs from the input ``s_hits`` into the ranking
(``u_rank_sort.new_beats_reg``), with 733 ps to spare. Hold at BC is met by
15.7 ps on ``objects_reg``, whose enable holds its own value.

Pile-up unit
------------

The pile-up unit (99,878 cells, 17,535 registers, no macros) is laid out
whole by ``make build/impl/unit/bcp_pileup/result.txt`` and passes at the
second run. Both runs were made before the chip's file list held the unit,
so the target synthesized it from its own sources. Synthesis meets the clock
with 20 ps to spare by its estimate, on the path from ``s_image_token`` to a
ring sum register (``sum1_reg``).

Its die is set by its 24,111 port bits: the tower image in, the corrected
and raw tower images out, and the strip image in and out. The first run
placed one pin every second track at 3.5% utilization, on a die of 641 um.
Its clock tree reached 561 to 653 ps at WC and 348 to 416 ps at BC, so
16,650 endpoints missed hold after the tree, by up to 617 ps at
``image_link_err_reg``. The flow's hold repair stopped at its buffer limit
after the tree (33,944 buffers) and after global routing (40,744). The run
routed clean and both netlists were equivalent (exit code 0), but hold was
missed by 448.7 ps at WC, from ``s_image_towers`` to ``image_raw_reg``, and
by 232.5 ps at BC. Setup at WC was met by 1.1 ps only, on a path from
``s_image_token`` through 17 hold buffers.

The second run places the pins on every track of M4 and M5, at 13%
utilization on a die of 334 um, with the clock port and tree of the large
units and their hold repair hooks (Constraints, above). Setup repair aims at
50 ps. The figures below were measured by this run, with ``BUILD_DIR`` set
to a folder of its own.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, synthesized alone
     - 99,878
   * - setup slack, WC and BC
     - +6.1 ps, +916.1 ps
   * - hold slack, WC and BC
     - +68.7 ps, +23.7 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 83,330, 82,863
   * - router DRC violations
     - 0
   * - signal nets, of them without a wire
     - 234,605, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 407.9 to 469.2 ps, 230.9 to 277.3 ps
   * - run time of the target
     - 12 min 26 s (8 min 14 s of layout), ``IMPL_CORES=4``, with the
       machine shared with other jobs

After the tree 16,711 endpoints missed hold, by up to 391 ps at
``image_link_err_reg``. Hold repair added 78,561 buffers there and 4,487
after global routing, and the hold passes of the setup repair 368 more. The
utilization rose from 13% at placement to 23% after routing. Global
routing left 57 tracks of overflow, and detailed routing cleared the 11,137
violations of its first pass. Setup is met with 6.1 ps to spare at WC, on the path from
``s_image_towers`` through the ring adder of ring 11 and seven hold buffers
to ``sum1_reg``. By the estimate after global routing the setup repair had
left 92.5 ps at WC, before the hold repair that follows it, which keeps
80 ps in hand. The worst path between registers, from ``sum1_reg`` to
``product2_reg`` in ring 10, has 317 ps. Hold at BC is met by 23.7 ps, from
``u_tables.g_ring[11].selected_reg`` to ``active_reg`` of the same ring.

Readout pipeline with the side capture unit
-------------------------------------------

The side capture of the readout pipeline ignores words outside a side frame
and stands in a module of its own, ``bcp_readout_pipe_side`` (instance
``u_side``). The unit target synthesizes ``bcp_readout_pipe`` with its
submodules flattened, so the side capture is laid out inside the readout
pipeline and has no layout of its own. The pipeline (79,075 cells, 74 macros
of 256x256 in the columns of its last layout) passes at the first run of
``make build/impl/unit/bcp_readout_pipe/result.txt`` with ``IMPL_CORES=3``
and ``BUILD_DIR`` set to a folder of its own, in 14 min 58 s with the
machine shared with other jobs. Its side frame inputs now take the side
merge's 79.0 ps instead of the receiver's 44.8 ps.

.. list-table::
   :header-rows: 1

   * - figure
     - side rows
     - side capture unit
   * - cells, synthesized alone
     - 79,030
     - 79,075
   * - synthesis slack, WC
     - +5 ps
     - +137 ps
   * - setup slack, WC and BC
     - +84.3 ps, +827.9 ps
     - +4.2 ps, +742.3 ps
   * - hold slack, WC and BC
     - +30.2 ps, +12.0 ps
     - +19.2 ps, +2.6 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 79,093, 78,954
     - 98,283, 93,638
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 217,124, 0
     - 236,739, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 476.6 to 573.0 ps, 299.9 to 358.0 ps
     - 522.7 to 614.4 ps, 333.7 to 386.0 ps

The tree came out 28 to 46 ps later than in the layout with the side rows.
After it 29,592 endpoints missed hold, by up to 598 ps at a data pin of a
result memory. Hold repair added 76,517 buffers after the tree and 29,104
after global routing, and 98,283 of them are left in the routed netlist, 24%
more than before. While it made room for them in the rows, the setup slack
of the estimate fell from +353 ps to +41 ps. Detailed routing cleared the
12,234 violations of its first pass, and the routed core is at 42%
utilization.

Setup at WC is met by 4.2 ps only, on the path from the input
``s_result_sof`` (49.6 ps minimum input delay) through 22 hold buffers to
``result_stage_reg``. The worst path between registers, from
``result_index_reg`` to ``result_stage_reg``, has 196 ps.
Hold at BC is met by 2.6 ps, from a link row register (``stage_link_reg``)
to a data pin of a tower memory, below the 25 ps that hold repair aims at on
the wires of the global route. Registering the result frame inputs at the
unit's ports would take the hold buffers off the setup path. This is an RTL
change and was not made.

The BC arrival of 333.7 ps is later than the 299.9 ps of the constraint
file, which was not changed. The derandomizer's inputs from the readout
pipeline therefore keep 301.9 ps, which gives them more hold delay than the
rule asks.

Side aligner
------------

The side aligner (19,630 cells, 4,808 registers) is laid out whole by
``make build/impl/unit/bcp_side_align/result.txt`` and passes, with the
figures in the table above. Its macros are the two ``fakeregfile_128x64`` of
the side lanes and the ten ``fakeregfile_64x64`` of the local list buffer,
placed in the aligner's columns at 25% utilization, on a core of
22,886 um\ :sup:`2` (151 um). Synthesis meets the clock with 23 ps to spare
by its estimate (4 ps before the fourth run). The drop compare is made a
cycle ahead and the release select and lane tag match come from registers. Before that change the estimate left
0 ps, and the path from ``s_list_valid`` through the drop compare, the
release and the tag match of a lane to its ``occupancy_reg`` missed by 12 ps
with ideal clocks.

The first run used the flow's clock tree and hold repair. The tree reached
151 to 385 ps at WC, and the hold repair stopped at its buffer limit after
the tree and after global routing, with 11,437 buffers in all. The run
routed clean (36,248 nets) and both netlists were equivalent (exit code 0),
but hold was missed by 192.0 ps at WC, from ``s_rx_data`` to the write data
of a lane's register file, and by 123.9 ps at BC. Setup was met by 210.2 ps
at WC and 633.4 ps at BC.

The second run took the clock port and tree of the large units and their
hold repair hooks (Constraints, above) and passed, with setup at +314.0 ps
(WC) and +659.4 ps (BC), hold at +55.6 ps and +17.0 ps, no router violation
and both netlists equivalent. The side aligner then moved pending flushes to
S(T) for a token that lowers SIDE_DELAY, which added 196 cells, and a third
run with the same settings gave setup at +425.3 ps (WC) and +779.1 ps (BC),
hold at +63.9 ps and +18.7 ps, 5,148 hold buffers, 30,113 signal nets, no
router violation and both netlists equivalent. Its clock arrival of 167.4 to
193.5 ps at WC and 98.5 to 122.4 ps at BC is the one in the arrival table
above.

The fourth run, with the same settings, is on the RTL that keeps the head
record through a token's drop and stops the distance to the drop limit at
zero. It measured the figures below, with 109 s of layout.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, synthesized alone
     - 19,630
   * - setup slack, WC and BC
     - +404.7 ps, +752.0 ps
   * - hold slack, WC and BC
     - +55.9 ps, +20.0 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 4,405, 4,757
   * - router DRC violations
     - 0
   * - signal nets, of them without a wire
     - 29,392, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
   * - clock arrival at the rising edge, WC and BC
     - 158.9 to 187.7 ps, 92.0 to 113.0 ps

Hold repair inserted 3,466 buffers after the tree and 939 after global
routing. The worst setup path at WC runs from the scheduler's time
(``u_sched.now_reg``) through the release to a lane's ``head_tag_reg``, with
405 ps to spare. Hold at BC is met by 20.0 ps, from a lane's ``active_reg``
to its register file.

The fifth run, with the same settings, is on the RTL that drives the lanes'
keep flags on ``m_side_keep`` for the control unit. It was made by the same
target with ``IMPL_CORES=3`` and ``BUILD_DIR`` set to a folder of its own,
and passes in 4 min 7 s.

.. list-table::
   :header-rows: 1

   * - figure
     - head kept through a drop
     - keep flags
   * - cells, synthesized alone
     - 19,630
     - 19,601
   * - setup slack, WC and BC
     - +404.7 ps, +752.0 ps
     - +162.7 ps, +767.5 ps
   * - hold slack, WC and BC
     - +55.9 ps, +20.0 ps
     - +45.8 ps, +24.3 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 4,405, 4,757
     - 4,396, 4,676
   * - router DRC violations
     - 0
     - 0
   * - signal nets, of them without a wire
     - 29,392, 0
     - 29,370, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
     - exit code 0, exit code 0
   * - clock arrival at the rising edge, WC and BC
     - 158.9 to 187.7 ps, 92.0 to 113.0 ps
     - 140.3 to 178.1 ps, 87.3 to 109.2 ps

Hold repair inserted 3,229 buffers after the tree and 1,167 after global
routing. The worst setup path at WC now runs from the input
``s_list_valid`` through ten hold buffers to a lane's ``head_tag_reg``, with
163 ps to spare, against 405 ps from the scheduler's time before. Hold at BC is met by
24.3 ps within the scheduler's record store (``u_sched.rec_bunch``).

The tree of this run starts at 87.3 ps at BC, and that of the layout with
the new flush queue at 94.9 ps (Layouts with the derived input drivers,
below), 3.6 ps earlier than the 98.5 ps of the constraint file, which was
not changed. By the rule the inputs driven by the side aligner would take
96.9 ps instead of 100.5 ps. The side merge was laid out with 44.8 ps for
them, which covers that figure, and the control unit and the receiver time
them 3.6 ps later than the rule asks (Constraints, above).

Side merge
----------

The side merge (23,437 cells, 4,597 registers, no macros) is laid out whole
by ``make build/impl/unit/bcp_side_merge/result.txt`` and passes at the
first run, in a step of 4 min 9 s with ``IMPL_CORES=2``, on a machine shared
with other jobs. Synthesis meets the clock with 215 ps to spare by its
estimate, on a path of the CRC step from ``data_reg`` to ``crc_reg``. Its
802 port bits fit the default 40% utilization, on a die of 96.6 um.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, synthesized alone
     - 23,437
   * - setup slack, WC and BC
     - +626.6 ps, +1,210.4 ps
   * - hold slack, WC and BC
     - +35.9 ps, +12.1 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 5,304, 0
   * - router DRC violations
     - 0
   * - signal nets, of them without a wire
     - 32,338, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 130.2 to 157.5 ps, 77.0 to 96.9 ps

The tree has 183 buffers in four levels over 4,597 sinks. After the tree
1,923 endpoints missed hold, by up to 112.6 ps at ``candidate_reg``, which
copies the stored lane words with no logic between. Hold repair added 4,669
buffers there and 635 after global routing, and the cell area rose from
3,431 to 4,056 um\ :sup:`2`. Global routing left one track of overflow, on
one edge, and detailed routing cleared the 3,273 violations of its first
pass. The worst setup path at WC runs through the CRC step, from
``crc_reg`` back to ``crc_reg``, with 627 ps to spare. Hold at BC is met by
12.1 ps, from the stored lane word 1 of input A
(``g_store[8].g_lane.word_reg``) to ``candidate_reg``.

Sum engine
----------

The sum engine with the raw image and the corrected RoI cores, without the
corrected 2x1x2 sums of column 0 (27,104 cells, 8,153 registers), is laid
out whole by ``make build/impl/unit/bcp_sum_engine/result.txt`` and passes at
the first run, in a step of 4 min 44 s (3 min of layout) with
``IMPL_CORES=3``. Its image inputs take the pile-up unit's 232.9 ps, and the
layout settings are those of its earlier layout with the column 0 sums. Its
11,211 port bits set a die of about 300 um at 5% utilization (Constraints,
above).

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, synthesized alone
     - 27,104
   * - setup slack, WC and BC
     - +908.4 ps, +1,355.3 ps
   * - hold slack, WC and BC
     - +34.6 ps, +8.0 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 8,890, 0
   * - router DRC violations
     - 0
   * - signal nets, of them without a wire
     - 62,323, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 290.4 to 341.8 ps, 167.2 to 201.2 ps

The earlier layout with the column 0 sums had 27,525 cells, 10,479 hold
buffers and a tree of 306.5 to 356.3 ps at WC and 173.7 to 207.5 ps at BC.
Its setup slack was +937.9 ps at WC and its hold slack +8.6 ps at BC.

The tree has eight levels over 8,153 sinks. After the tree 2,606 endpoints
missed hold, by up to 182 ps at ``meta_out_reg``. Hold repair added 8,405
buffers there and reached its 10 ps margin, and 485 after global routing.
Global routing left no overflow, and detailed routing cleared the 1,937
violations of its first pass. The worst setup path at WC runs from
``rst_n`` through 31 hold buffers to ``meta_in_reg``, with 908 ps to spare,
and the worst path between registers from ``col_em_reg`` to ``se_s1_reg``,
with 1,108 ps. Hold at BC is met by 8.0 ps only, from ``hp_s1_reg`` to
``hp_d1_reg``, below the 10 ps that hold repair aims at on the wires of the
global route.

Pulse processor
---------------

The pulse processor (``bcp_pulse_top``, file list ``rtl/bcp_pulse.f``) runs
on Burnisher-CP's clock, and its link output drives one tower link of
Burnisher-CP. Its playback buffer and its two spy buffers are ``bcp_ram_1p``
memories of 256 x 64, one ``fakeram_256x64`` macro each. Synthesized alone it
has 74,322 cells, above the 40,000 under which a unit is laid out whole by
rule. It has no size parameter for a reduced build, so it is laid out whole
like the jet finder and the control unit, by
``make build/impl/unit/bcp_pulse_top/result.txt``.

Every figure in this section was measured on the RTL with the phase-6 record
rule. There the shared timing module issues a crossing's record in phase 6
only when no restarting strobe arrives in the same cycle, the pulse control
takes a commit only when the record of its target is issued, and the control
tables and the spy read through zero-padded copies. The record therefore
depends on ``s_timing_valid`` in the same cycle, which adds a path from that
input through the record to the control's pass line, the spy and the sample
unit. The layout passed at its first run on this RTL, as it did on the RTL
before.

The unit constraint file lists the driving units inside Burnisher-CP for
every input, which the pulse processor lacks, so the block has its own
constraint file with these values.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 2,495 ps, uncertainty 50 ps setup and 20 ps hold
   * - input delay
     - 748.5 ps maximum, 145 ps minimum
   * - output delay
     - 748.5 ps maximum, -145 ps minimum
   * - output load
     - 2 fF

The maximum delays keep the port budget of a Burnisher-CP unit, 30% of the
period, because the link outputs land on Burnisher-CP's link pins, whose
input delay takes that budget. Every input comes from outside the layouts of
both blocks (the timing fan-out that Burnisher-CP shares, the sample source
and the register bus), so it takes the 145 ps of Burnisher-CP's chip pins.
Burnisher-CP times hold at its link pins with that same 145 ps, so the link
outputs must not change earlier. The minimum output delay of -145 ps holds
every output until 145 ps after the clock edge, with the hold uncertainty on
top. The register bus outputs take the same value, which errs on the safe
side.

The block is laid out at the default 40% utilization, on a die of 186 um. The
three macros stand in the two edge columns of the aligner's placement, pin
edges toward the core, and the 20,047 registers take the clock port and tree
of the large units. Hold repair is the flow's own. The run took 8 min 6 s
(5 min 0 s of layout) with ``IMPL_CORES=3``, on a machine shared with other
jobs.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, synthesized alone
     - 74,322 (20,047 registers)
   * - area (um\ :sup:`2`), synthesized and routed
     - 13,257 and 13,909, macros included
   * - setup slack, WC and BC
     - +457.7 ps, +741.3 ps
   * - hold slack, WC and BC
     - +34.8 ps, +9.0 ps
   * - buffers from hold repair, cells of the hold buffer types
     - 2,201, 0
   * - router DRC violations
     - 0
   * - signal nets, of them without a wire
     - 82,095, 0
   * - equivalence, synthesized and routed netlist
     - exit code 0, exit code 0
   * - clock arrival, WC and BC
     - 208.0 to 238.1 ps, 120.8 to 143.2 ps

The tree has 416 buffers in four levels over 20,050 sinks. After the tree 510
endpoints missed hold, by up to 131.9 ps at the sample input register
(``u_sample.in_data_reg``), which takes the port with no logic between. Hold
repair added 1,146 buffers there and 1,055 after global routing. Global
routing left 3 tracks of overflow on 3 edges, and detailed routing cleared the
4,205 violations of its first pass. The worst setup path at WC runs from
``s_timing_valid`` to the timing error counter
(``u_control.timing_errors_reg``), with 458 ps to spare. On the RTL before,
the worst ran from ``rst_n`` to the same counter, with 517 ps. The worst path
between registers is the CRC step of the frame builder (``u_frame.crc_reg``
to ``crc_reg``), with 526 ps. Hold at BC is met by 9.0 ps, between two registers of a filter lane's
ring (``u_filter.g_lane[1].ring_reg``), below the 10 ps that hold repair aims
at on the wires of the global route. A timing report of the routed netlist,
read outside ``make pnr``, gives the earliest change of any output at BC as
188.3 ps, at a link output (``m_link_sof``), against the 165 ps that the
constraint asks. The earliest register bus output is ``s_axil_arready``, at
194.9 ps.

``make synth`` synthesizes the block with the hierarchy kept at its six
units. Measured by its step ``make impl-synth-pulse`` with ``IMPL_CORES=2``
(24 s), it has 74,530 cells, 20,060 registers and 13,243 um\ :sup:`2`, and
meets the clock with 49 ps to spare by the synthesis estimate, on the path
from ``s_timing_valid`` to the slot flag register (``u_sample.flag_reg``).
The last column is the worst path ending in the unit, with ideal clocks and
before any buffering, as in Full-design synthesis above.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um\ :sup:`2`)
     - worst path into the unit, unbuffered
   * - ``bcp_pulse_control``
     - 44,183
     - 7,706
     - -183 ps
   * - ``bcp_pulse_filter``
     - 20,403
     - 3,426
     - +720 ps
   * - ``bcp_pulse_calib``
     - 4,196
     - 599
     - +220 ps
   * - ``bcp_pulse_sample``
     - 3,406
     - 1,203
     - -137 ps
   * - ``bcp_pulse_peak``
     - 1,364
     - 158
     - +1,006 ps
   * - ``bcp_pulse_frame``
     - 967
     - 150
     - +267 ps
   * - top-level logic
     - 11
     - 1
     -

Both negative paths start at ``s_timing_valid``, with the full input budget.
The control unit's ends at the timing error counter
(``u_control.timing_errors_reg``). The sample unit's runs through the
restart and sample phase outputs of the control unit to the slot flag
register (``u_sample.flag_reg``), and stood at -55 ps on the RTL before.
Synthesis meets both once they are buffered, and the layout meets them with
458 ps or more to spare at WC.

Layouts with the derived input drivers
--------------------------------------

The six units whose minimum input delays changed with the derived driver
table (Constraints, above) were laid out again, one at a time, by
``make build/impl/unit/UNIT/result.txt`` with ``IMPL_CORES=4``, with their
layout settings unchanged. The receiver, the link aligner, the control unit,
the readout pipeline and the derandomizer were laid out on the RTL with the
record drop in phase 6, with the table from the netlist of that RTL. The
side aligner was laid out on the RTL that empties the side lanes at every
pending Fs (Burnisher-CP interface specification, Side schedule changes
section), with the table from
that RTL's netlist, which gives every unit input the same value. All six
pass, with setup and hold met at both corners, every net routed, no router
violation and both netlists equivalent (exit code 0).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - hold buffers
     - clock arrival at BC
     - time
   * - ``bcp_link_rx``
     - 1,630
     - +305.7
     - +33.4
     - +1,024.9
     - +11.2
     - 0
     - 42.8 to 48.0 ps
     - 28 s
   * - ``bcp_link_align``
     - 45,219
     - +93.0
     - +50.5
     - +788.1
     - +16.4
     - 16,799
     - 121.9 to 145.2 ps
     - 1 min 39 s
   * - ``bcp_control``
     - 157,678
     - +46.9
     - +64.4
     - +578.0
     - +11.1
     - 26,211
     - 193.2 to 243.2 ps
     - 6 min 12 s
   * - ``bcp_readout_pipe``
     - 79,075
     - +9.1
     - +29.2
     - +823.4
     - +6.6
     - 81,410
     - 329.4 to 385.5 ps
     - 6 min 46 s
   * - ``bcp_derand``
     - 65,612
     - +30.5
     - +0.5
     - +576.8
     - +23.4
     - 26,893
     - 237.0 to 275.1 ps
     - 7 min 12 s
   * - ``bcp_side_align``
     - 23,210
     - +310.1
     - +35.3
     - +791.7
     - +20.0
     - 4,283
     - 94.9 to 116.4 ps
     - 1 min 15 s

The worst hold paths of the layouts lie away from the changed inputs. The
timing analyzer, run by hand on each routed netlist with its parasitics and
propagated clocks, gives these worst hold slacks from the changed inputs, at
BC and WC: ``timing_resync`` of the link aligner +90.4 ps and +114.3 ps and
its ``s_xing_*`` +51.2 ps or more, the readout pipeline's ``s_xing_*``
+163.5 ps or more, the control unit's ``s_readout_busy`` +212.4 ps and
+383.5 ps, the receiver's ``resync`` +79.1 ps and +83.5 ps, the
derandomizer's merged copy inputs +69.6 ps or more and the side aligner's
``s_bcr_recover`` +76.2 ps and +62.6 ps. The unread inputs reach no
endpoint.

Setup at WC moved more than hold. The link aligner's worst path, from
``s_rx_first`` through hold buffers to a lane's ``head_tag_reg``, has
93.0 ps against 153.1 ps before, and the control unit's, from
``s_timing_valid`` to the timing error counter (``timing_errors_reg``),
46.9 ps against 141.4 ps on its path to ``error_status_reg``. The readout
pipeline meets setup at WC by 9.1 ps, from ``s_reg_wdata`` to
``fine_slices_reg``, and the derandomizer by 30.5 ps, from ``s_reg_addr``
to ``busy_cycles_reg``. The derandomizer meets hold at WC by 0.5 ps, from
``s_tcopy_data``, whose value did not change, to a tower store memory, and
at BC by 23.4 ps. The final reports list 36 pins above the slew limit of
320 ps in the readout pipeline, the worst at 394 ps, and 20 in the
derandomizer. Slew is not among the pass figures.

The side aligner with the new flush queue has 23,210 cells, against 19,601,
and 5,312 registers, against 4,808. Its worst setup path at WC runs from the
scheduler's time (``u_sched.now_reg``) to a lane's ``head_tag_reg``, with
310.1 ps to spare, and hold at BC is met by 20.0 ps within its list bypass
(``bypass_entry_reg`` to ``out_list_reg``).

Units not laid out
------------------

The whole mapper is synthesized alone by ``make pnr`` and its netlist is
checked against its RTL. On the RTL with the em mask output for the strip
mapper it synthesized to 283,154 cells, against 282,853 before, and the
netlist was equivalent (exit code 0), measured by
``make build/impl/equiv/bcp_tower_map/result.txt``. The step took about three
minutes. On the RTL with the live flags the same target, with
``IMPL_CORES=3``, gives 285,317 cells and an equivalent netlist (exit code
0), in 9 min 34 s with the machine shared with other jobs.

Netlist simulation
------------------

``make pnr`` (target ``impl-gate``) simulates the full netlists of
``make synth`` above with the standard cell models of the PDK and behavioral
models of the four macro types (``syn/bcp_macros_model.v``), without timing.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - top-level test ``rt_one_crossing``, seed 1
     - passes, 167 result, 167 jet and 166 side frames checked
   * - reset from unknown state (``syn/bcp_gate_reset_tb.sv``)
     - passes
   * - pulse processor, reset from unknown state and frames
       (``dv/gate/bcp_pulse_gate_tb.sv``), seed 1
     - passes, 37 frames checked, 4 of them marked, 41 towers above zero

The reset check connects every port of ``bcp_top``. It holds ``rst_n`` low
for four cycles with every other input unknown, the strip and side inputs
among them, and from the second edge on checks that every control output is
known (the result, jet and side valid and start flags, the readout valid and
last flags, ``readout_busy``, the AXI4-Lite ready and valid outputs and
``irq``) and that the outputs take the reset values of the Burnisher-CP
interface specification (Reset section): the result, jet, side and readout
valid flags, the side start flag and the AXI4-Lite ready and valid outputs
low, ``readout_busy`` high and ``m_side_data`` zero. It then releases reset
with idle inputs and checks for 40 cycles that every control output is known
and that ``m_side_data`` is zero while ``m_side_valid`` is low. The top-level
test sends no playback or spy traffic, so those paths of the full netlist are
not exercised, the strip playback and spy among them. The test reads out no
event, so the jet and strip readout slices of the netlist are not checked
either, nor the copy order. It writes no PU_TABLE entry, so the pile-up
unit's subtraction is not exercised with a table of its own. The test bench
writes no resync request, so no restarting strobe meets a record in its
phase 6 and the record drop is not exercised either. Both runs were made on
the full netlist of ``make synth`` on the RTL that empties the side lanes at
every pending Fs (Full-design synthesis, above), by
``make build/impl/gate/reset.txt`` (9 s) and
``make build/impl/gate/top.txt`` (21 s). A copy of the reset check that
expects the side start flag high in reset, run by hand on the same netlist,
fails in each of the three reset cycles checked.

The pulse processor's bench holds ``rst_n`` low for four cycles with every
input unknown and checks the reset values of the pulse processor interface
specification (Reset section) from the cycle after the first reset edge. It
then releases reset with idle inputs and sends a timing strobe every ten
cycles and eight sample words from phase 0, for 40 crossings, with the
default SAMPLE_PHASE and channel tables. Every channel carries a pedestal of
32 counts and pulses of the shape in that specification (The pulse shape
section): its two worked examples (amplitudes 500 and 1200) and up to two
random pulses in each other channel, which may overlap. A reference model in
the bench, written from the specification, gives the ET of every tower and
the words and CRC of every frame. The bench first checks its model against
the check frame of the Burnisher-CP interface specification (CRC-32 section)
and the two worked examples. In every cycle it then checks that the control
outputs and the link data are known, that the link is idle before the first
frame, and that the frame of crossing n begins in cycle P0(n + 3) + 22 with
the expected words, the first four with the CRC complemented. Near the end it
reads ID, TIMING_ERRORS, BAD_CROSSINGS, MARKED_FRAMES and DROPPED_FRAMES. The
run was made by ``make build/impl/gate/pulse.txt`` (9 s), on the netlist of
``make impl-synth-pulse`` from the RTL with the phase-6 record rule (Pulse
processor, above). The same bench passes on that RTL with seeds 1 to 4, run
by hand in the simulator outside ``make``.

Not run
-------

- A layout of the whole mapper (above).
- ``make pnr`` in one call. Its steps were run one target at a time.
- Layouts with the minimum input delay by source of the output formatter,
  the energy unit, the shape unit and the strip mapper. Their rows in the
  table above were laid out with 145 ps on every input. Every one of them
  but the shape unit has inputs that now take less than 145 ps (Constraints,
  above), so its hold at those inputs is not shown by a layout. The inputs of
  the shape unit take 145 ps or more, which its layout covers.
- Timing across units. The layouts time each unit against the port budgets
  alone. Only the full synthesis estimate times paths across units, among
  them the paths from ``s_timing_valid`` through the control unit's record
  issue into the link aligner and the readout pipeline, with 63 ps or more
  (Full-design synthesis, above).
- A layout of the side merge with the side aligner's clock arrival of
  98.5 ps at BC. It was laid out with the receiver's 44.8 ps, which gives its
  inputs from the aligner more hold delay than the rule asks (Constraints,
  above).
- A layout of the control unit with the side spy's sequence-number compare
  behind a register stage, or with the side queue's flags counted apart from
  the record's drop condition.
- Layouts of the control unit, the readout pipeline, the pile-up unit and
  the strip mapper with the earlier clock arrival of the reduced mapper
  (118.2 ps at BC), and of the control unit, the receiver and the side merge
  with that of the side aligner (94.9 ps). The constraint file keeps
  128.5 ps and 98.5 ps (Constraints, above).
- A driver table from a netlist in which every unit keeps the ports of its
  RTL. The full netlist drops unread inputs and merges inputs that carry the
  same value, and those inputs take the smallest value of their unit
  (Constraints, above). Which of two merged inputs keeps its port can change
  between synthesis runs, as the readout pipeline's result and jet flags did.
- A minimum input delay for chip pins from a timed pad ring. They keep
  145 ps.
- A reduced build of the jet finder, the link aligner, the decision engine,
  the shape unit and the strip mapper, which have no size parameter (above).
- An equivalence check of the full netlist. Only unit netlists are checked.
- Timing between the pulse processor and Burnisher-CP's link receiver. The
  pulse processor's layout times its link outputs against the port budget
  and the 145 ps hold bound alone (Pulse processor, above).
- Register writes, playback, spy capture, commits, timing resync,
  ``bcr``, bad crossings and SAMPLE_PHASE other than 0 in the pulse
  processor's netlist bench. Those paths of its netlist are not exercised.
- Simulation of routed netlists, and simulation with timing.
- DRC and LVS with KLayout. The router's own DRC count is the only layout
  check.
