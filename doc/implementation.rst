Implementation
==============

The design is synthesized whole for ASAP7 at 400.8 MHz, with the SRAM macros
behind the memory wrappers and the hierarchy kept at every unit. Every unit
under 40,000 cells, the derandomizer and the decision engine are then
synthesized alone and placed and routed whole, and the mapper is laid out at a
reduced size (below). Each layout uses one layout configuration
(``syn/config.mk``) and one constraint file (``syn/bcp.sdc``), and both its
synthesized and its routed netlist are checked against the RTL by the
equivalence check. The synthesized full netlist also
runs one top-level test and a reset check in the simulator.

``make synth`` runs the full synthesis. ``make pnr`` runs the unit layouts,
the equivalence checks and the two netlist simulations, and prints one PASS or
FAIL line for each. A missing report, figure or exit code is a failure. Build
output goes to ``build/impl/``.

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
     - 748.5 ps maximum (30% of the period), 100 ps minimum
   * - output delay
     - 748.5 ps maximum, -20 ps minimum
   * - output load
     - 2 fF

The minimum input delay stands for a register in a neighbouring unit on the
same clock tree, whose data leaves after that tree's insertion delay and its
own clock-to-output delay. With 20 ps the output formatter took 753 hold
buffers at its inputs and still missed hold by 86 ps.

The layout runs at the slow corner (WC) for repair and reports both WC and the
fast corner (BC). Units with macros are laid out at 25% core utilization and
the sum engine at 12%, because its 6,807 port bits need a die perimeter of
about 650 um. The other units use 40%. Macros are placed with a 10 um halo.

Full-design synthesis
---------------------

Measured by ``make synth``. The slack is the synthesis estimate of the layout
(wires, clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - cells
     - registers
     - area (um\ :sup:`2`)
     - worst setup slack, WC
     - latest path
   * - 535,351
     - 88,703
     - 240,764
     - +32 ps
     - link receiver 6, ``locked_reg`` to ``crc_reg``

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
     - 290,284
     - 40,568
     - +840 ps
   * - ``bcp_decision``
     - 60,807
     - 13,413
     - +947 ps
   * - ``bcp_derand``
     - 42,887
     - 55,559
     - -627 ps
   * - ``bcp_readout_pipe``
     - 40,040
     - 113,138
     - -432 ps
   * - ``bcp_object_sel``
     - 27,270
     - 3,838
     - +577 ps
   * - ``bcp_link_align``
     - 27,055
     - 7,071
     - +237 ps
   * - ``bcp_sum_engine``
     - 21,725
     - 3,514
     - +986 ps
   * - ``bcp_out_format``
     - 2,747
     - 405
     - +263 ps
   * - ``bcp_control``
     - 1,716
     - 231
     - -88 ps
   * - ``bcp_link_rx`` (each of 12)
     - 1,678 to 1,752
     - 245 to 255
     - -60 ps (link 6), -10 ps (link 7), +89 to +271 ps (others)
   * - top-level logic
     - 133
     - 17
     -

The mapper (``bcp_tower_map``) has 290,284 cells, nearly twice the 150,000
that the design review expected. Its worst path runs from the table address
register (``u_tables.addr_reg``) through a fan-out of 40 and 23 further gates
to ``u_tables.old_row_reg``, with 840 ps to spare before buffering. The
decision engine has an area of 13,413 um\ :sup:`2` (60,807 cells).

Five units show negative slack before buffering. The synthesis estimate meets
the clock for the whole design, and the routed layouts of the control unit
and the link receiver meet it with margin (below), so those are fan-out
effects. The derandomizer's layout (below) meets setup inside the unit, and
its worst setup path is a port path. The readout pipeline's path is not
confirmed by a layout. Both end at macro pins. In the readout pipeline, the
tower copy's queue register reaches the ``ce_in`` pins of the tower copy
memories through fan-outs of 23, 22, 18, 16 and 36. In the derandomizer, the
tower copy's valid register reaches the ``addr_in`` pins of the tile memories
through fan-outs of 39, 32 and 28. These are the paths to watch when those
units are laid out.

Unit layouts
------------

Measured by ``make pnr``. Each unit is synthesized alone, so its cell count
differs a little from the full-design figure. The runs of the decision engine
and the mapper are on the current RTL. The others predate the last RTL
changes that moved the full-design figures above, and were not repeated. Slack is in ps after routing.
Routed nets counts signal nets with two or more pins, and every one of them
has a wire. The equivalence columns give the check's exit code, where only 0
is a pass.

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
     - 1,607
     - 221
     - +111
     - +486
     - +28
     - +808
     - +13
     - 0
     - 2,399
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
     - 2,731
     - 405
     - +6
     - +609
     - +23
     - +1,375
     - +12
     - 0
     - 4,104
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
   * - ``bcp_object_sel``
     - 27,111
     - 3,878
     - +83
     - +757
     - +28
     - +1,254
     - +16
     - 0
     - 33,878
     - 0
     - 0
   * - ``bcp_link_align``
     - 27,342
     - 7,078
     - +42
     - none
     - none
     - none
     - none
     - 574
     - none
     - 0
     - 0
   * - ``bcp_derand``
     - 43,631
     - 55,590
     - +17
     - -36
     - -535
     - +506
     - -295
     - 0
     - 105,573
     - 2
     - not finished
   * - ``bcp_decision``
     - 59,564
     - 13,392
     - +632
     - +780
     - +43
     - +1,250
     - +8
     - 0
     - 81,205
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

The link aligner fails. Detailed routing leaves 574 violations, nearly all on
M4 at the pin edges of its twelve 128x64 register-file macros (metal spacing,
end-of-line and shorts against the power nets). The macro placer puts the
macros with their pin edges facing the die edge or a neighbouring macro, and
the count falls with the room left there: 2,634 at 40% utilization with a
2 um halo, 2,874 at 25% with 5 um, and 574 at 25% with 10 um. Extraction then
refuses the layout, so the final timing report and the net count are missing.
The routed netlist is still written and is equivalent to the RTL, but the
layout is not clean. Placing the macros with their pins toward the core is
the next step.

The derandomizer is just over 40,000 cells and is laid out whole. Its figures
were taken with a 5 um macro halo, before the halo was raised to 10 um for
the link aligner. It routes with no violation,
but it fails timing. Its 25 macros need a core of 227,000 um\ :sup:`2`, and
the clock tree reaches about 860 ps of insertion delay at WC. The 100 ps
minimum input budget does not cover that, so 13,048 endpoints missed hold.
Hold repair stopped at its limit of 16,000 buffers, which left -535 ps of
hold slack at its inputs (``s_tcopy_index`` to ``tc1_addr_reg``) and took
setup slack from the input path of ``s_tcopy_empty`` to ``tc1_counts_reg``
(-36 ps). These are failures of the unit's port budget against its own clock
tree, not paths inside the RTL, and they must be settled in a layout of the
readout units together. The equivalence check of its synthesized netlist
ended with no answer (exit code 2), finding no relation between the
registers, so it counts as a failure. The check suggests naming the reset
(``rst_n`` low) in the job, which has not been tried. The check of its routed
netlist was stopped unfinished.

The decision engine is laid out whole, at 25% utilization for its three
64x256 threshold memories. Its clock tree has 132 to 264 ps of insertion
delay at WC, and hold repair added 10,092 buffers after the clock tree. The
worst hold path before repair (-184 ps) ran from an input to a first-stage
register.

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

Units not laid out
------------------

The readout pipeline (40,040 cells) is over 40,000 cells. Its RTL has no size
parameters for a reduced build, and no split below it was made, so it has no
layout or post-route timing. ``make pnr`` synthesizes it alone, and the whole
mapper too, and checks each netlist against its RTL. The pipeline was
equivalent (exit code 0) on the same earlier RTL as the older unit layouts.
The whole mapper is equivalent (exit code 0) on the current RTL, and its
check took eight minutes. With ``NUM_POS`` at its default it synthesizes to
the same 282,853 cells as before the parameter was added.

Netlist simulation
------------------

``make pnr`` simulates the full netlist of ``make synth`` with the standard
cell models of the PDK and behavioral models of the four macro types
(``syn/bcp_macros_model.v``), without timing.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - top-level test ``rt_one_crossing``, seed 1
     - passes, 167 result frames checked against the reference model
   * - reset from unknown state (``syn/bcp_gate_reset_tb.sv``)
     - passes

The reset check holds ``rst_n`` low for four cycles with every other input
unknown, checks the reset values of the Burnisher-CP interface specification
(Reset section) from the second edge on, then releases reset with idle inputs
and checks that every control output is known for 40 cycles. A netlist
synthesized before the readout ``tlast`` change failed it, because
``m_readout_tlast`` was read from the head of the derandomizer's output queue,
which has no reset, and stayed unknown while ``m_readout_tvalid`` was low.

Not run
-------

- Layouts of the whole mapper (above) and of the readout pipeline.
- An equivalence check of the full netlist. Only unit netlists are checked.
- A passing equivalence check of the derandomizer (above).
- Simulation of routed netlists, and simulation with timing.
- DRC and LVS with KLayout. The router's own DRC count is the only layout
  check.
