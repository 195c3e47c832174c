Pile-up subtraction
-------------------

The pile-up unit (``bcp_pileup``) sits between the tower mapper and every
reader of the processing image. When the mapper's image arrives, the unit
forms the 22 ring estimates of the crossing at once, subtracts each estimate
from the towers of its ring and holds the corrected image, with a copy of the
raw image for the local-maximum test, until the next image. It delays the
strip image and every signal that travels with the image by the same four
stages, so the sum engine, the shape unit and the energy unit see their
inputs four cycles later than the mapper supplies them and in the same
relation to each other. A new image can arrive every ten cycles, and the
pipeline never holds two crossings. There is no stall.

The strip mapper's image valid pulses in the same cycle as the tower
mapper's for every crossing (section Strip mapper), because both mappers work
on the words of one release. The unit therefore has no strip valid of its
own, and ``m_image_valid`` marks the delayed strip image as well.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
   * - ``clk``, ``rst_n``
     - 1
     - clock and synchronous reset
   * - ``s_image_valid``
     - 1
     - processing image ready, in ``R + 14``
   * - ``s_image_towers``
     - 4180
     - the raw image, position pos in bits 10pos+9:10pos, held until the
       next image
   * - ``s_image_live``
     - 418
     - position pos is live (fed by an enabled slot, unmasked, its link not
       zeroed), held with the image
   * - ``s_image_link_err``, ``s_image_bunch``, ``s_image_seq``,
       ``s_image_token``, ``s_image_zeroed``
     - 418, 12, 10, 1, 12
     - as from the tower mapper, held with the image
   * - ``s_strip_strips``, ``s_strip_link_error``, ``s_strip_zeroed``
     - 4896, 153, 10
     - as from the strip mapper, held with the strip image
   * - ``s_col_bin_shadow``
     - 40
     - shadow COL_BIN c in bits 5c+4:5c, from the decision engine
   * - ``m_image_valid``
     - 1
     - corrected image and delayed strip image ready, in ``R + 18``
   * - ``m_image_towers``
     - 4180
     - the corrected image
   * - ``m_image_raw``
     - 4180
     - the raw image of the same crossing
   * - ``m_image_link_err``, ``m_image_bunch``, ``m_image_seq``,
       ``m_image_token``, ``m_image_zeroed``
     - 418, 12, 10, 1, 12
     - the inputs of the same crossing
   * - ``m_strip_strips``, ``m_strip_link_error``, ``m_strip_zeroed``
     - 4896, 153, 10
     - the strip image of the same crossing
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus slave on ``reg_sel[9]``

Every output holds its value from one ``m_image_valid`` to the next.

Pipeline
~~~~~~~~

Cycles are counted from the cycle ``I`` in which ``s_image_valid`` pulses
(``R + 14``). The ring of layer l and environment column c is ring
``r = 11 l + c``, and its tower in environment row y is position
``(19 l + y) 11 + c``.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - cycle
     - stage
     - work
   * - I
     - 1
     - Each core tower of every ring (rows 1 to 16) is masked with its live
       flag and clamped to the ring's CEIL. The 16 clamped towers are summed
       into 14 bits, and the live flags are counted. K(n) comes from a table
       of 17 constants. The sum and K(n) are registered.
   * - I + 1
     - 2
     - sum * K(n) for each ring, 14 by 17 bits, of which 27 bits are kept.
   * - I + 2
     - 3
     - The product times SCALE (27 by 8 bits) is shifted right by 23,
       OFFSET is added in 13 bits, and the result is limited to 1023, which
       gives S of each ring.
   * - I + 3
     - 4
     - Every tower of the ring, rows 0 to 18, is corrected (1023 stays
       1023, any other tower t becomes max(0, t - S)). The corrected image,
       the raw image, the strip image and the signals that travel with them
       are loaded into the output registers.
   * - I + 4
     -
     - ``m_image_valid``

Only the valid pulse and the token travel through the stages. The mapper
holds its image from I until the next image at I + 10 or later, so stages 1
and 4 read it straight from the ports, and the raw image, the strip image
and the held signals are single register copies loaded in I + 3 from the
mappers' outputs. The token is the one that stages 2 and 3 carried. The
stage registers have neither an enable nor a reset, because a crossing
overwrites them before it uses them.

A tower that is not live already reads zero in the raw image. The clamp masks
it again, so the ring sum is at most n * 1023 for any input, and sum * K(n)
stays below 2^27, which the 27-bit product relies on. The product times
SCALE is below 2^35, its bits 34:23 are the floor of the division by 2^23,
and with OFFSET added the estimate fits 13 bits before the limit.

Tables
~~~~~~

The shadow PU_TABLE is a set of 50 flop entries of 26 bits (CEIL 9:0, SCALE
17:10, OFFSET 25:18), written over the register bus. Each ring keeps two
entries of its own. The selected entry is taken in every cycle from the
shadow through the shadow column bin of the ring, that is COL_BIN of core
column min(max(c - 1, 0), 7), and registered. The active entry is loaded
from the selected one in cycle I of the token crossing. Stages 1 and 3 read
the selected entries for the token crossing and the active entries for every
other crossing, through one two-input select each (``s_image_token`` in
stage 1, the token of stage 2 in stage 3). No stage has a bin select in its
path. The token crossing therefore uses the new CEIL, SCALE, OFFSET and bins
in both stages, and the crossing before it the old ones, which had left the
stages before the token crossing arrived.

The selected entries follow a shadow or COL_BIN write one cycle later, so
such a write must come at least two cycles before the token crossing's image,
and none may fall in cycles I to I + 2 of it. Control refuses every PU_TABLE
and COL_BIN write from ARM until the commit completes, which gives both.
Under that rule the active entries that stage 3 of the token crossing would
find hold the same values, loaded two cycles earlier, so the select of stage
3 changes no result. A write that broke the rule in cycle I + 1 or I + 2
would reach stage 3 through the select but not stage 1, and the unit's
checker flags any change of the selected entries in those cycles.

Registers
~~~~~~~~~

The table is that of the interface specification (region 0x07000). It is 0
after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - offset
     - name
     - fields
   * - 0x000 + 0x80 l + 4 b
     - PU_TABLE, layer l 0 to 1, bin b 0 to 24
     - 9:0 CEIL, 17:10 SCALE, 25:18 OFFSET

Every request is answered in the next cycle. Bits 31:26 are ignored on
writes and read as zero, and every value of a field is accepted. Bins 25 to
31 of either layer and every offset from 0x100 on answer with an error, and
so does any address outside the region, because the unit decodes the whole
word address. The unit has no ``commit_pending`` input. Control already
refuses writes to the region while a commit is pending.

Reset
~~~~~

Reset clears the valid and token tags of the stages, ``m_image_valid`` and
``m_image_token``, the shadow, selected and active entries and the register
response. A crossing in the stages when reset begins produces nothing. The
other outputs are not reset, and they are undefined from reset until the
first ``m_image_valid`` after it. A token crossing cut by reset leaves the
reset entries active, so S is 0 in every ring until the next commit.

Checker
~~~~~~~

``bcp_pileup_sva`` is bound to the unit. The first four properties check the
input contract.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - rule
   * - ``a_one_crossing``, ``a_image_spacing``
     - no image while a crossing is in the stages, and images at least ten
       cycles apart
   * - ``a_image_held``
     - every image and strip input unchanged in cycles I + 1 to I + 3
   * - ``a_selected_stable_for_token``
     - the selected entries unchanged while the token crossing is in stages
       2 and 3
   * - ``a_latency``, ``a_no_stray_valid``
     - ``m_image_valid`` exactly four cycles after every image and at no
       other time
   * - ``a_token``
     - ``m_image_token`` equal to the image's token
   * - ``a_raw_copy``, ``a_travelling_copy``, ``a_strip_copy``
     - the raw image, the link errors, bunch, sequence and zeroed masks and
       the strip image equal to the inputs four cycles before
   * - ``a_rings_consistent``
     - in every ring, 1023 stays 1023 and every other tower is lowered by
       the same estimate and floored at 0, never reaching 1023
   * - ``a_outputs_hold``
     - every output unchanged from one ``m_image_valid`` to the next
   * - ``a_reset_quiet``, ``a_reset_clears_tables``
     - no ``m_image_valid`` and zero selected and active entries in the
       cycle after a reset cycle
   * - ``a_active_with_token``
     - the active entries change only after a token image
   * - ``a_single_request``, ``a_ack_in_time``, ``a_ack_requested``,
       ``a_ack_pulse``
     - one request at a time, answered by one acknowledge one to eight
       cycles later, and no acknowledge without a request
   * - ``a_rdata_idle_zero``, ``a_err_with_ack``, ``a_err_no_data``
     - read data zero outside an acknowledge and with an error, and no
       error outside an acknowledge

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/pileup`` drives images, tokens, column bins and
register accesses as the mappers, the decision engine and control would. Its
model (``pileup_model_pkg``) is written from the specification. It keeps the
shadow table, the column bins and the active ring entries, forms each ring's
sum, n, K(n) as ceil(65536 / n) and S in 64-bit integers, and corrects every
tower. Before the directed crossings the model itself is checked against the
K(n) list and the example table of the specification and against the rule
that a uniform ring at SCALE 128 gives its value plus OFFSET for every n.

Every cycle is checked. ``m_image_valid`` must pulse exactly four cycles after
each image, with the corrected image, the raw image, the travelling signals
and the strip image equal to the model, and between pulses every output must
hold the values of the last crossing. A position that is not live carries a
zero tower, as the mapper gives it. The inputs change to random values from
the tenth cycle after an image when the gap allows it, and from the fourth
in ``images_read_early``. Register reads are checked against the model's
shadow after reset, in the first cycle after reset, after writes with stray
bits 31:26, at bins 25 to 31 of both layers and at unlisted offsets.

A commit follows control's rules. The shadow and the column bins do not
change from two cycles before crossing T - 1 until the token crossing T has
left the unit, while reads go on. The model copies the entries when T is
sent, so T - 1 is checked against the old entries and T against the new ones.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - content
   * - ``directed``
     - the rows of the specification's example table in one crossing, as
       the token crossing and again after it, including the towers of 1023,
       1022, 100 and 15 at S = 20; CEIL, SCALE and OFFSET at 0, 1 and their
       maximum in all 27 combinations in both layers, eight random bins per
       commit, with towers of 0, 1, 2, 20, 500, 1021, 1022 and 1023; every
       live count from 0 to 16 in every ring. Rows 0, 17 and 18 carry towers
       next to the ring's S, and environment columns 0, 9 and 10 are rings
       like any other. The run fails unless every ring saw every n, every
       field saw all three values in both layers, and towers of 1023, of
       1022 and below S, estimates of 1023, estimates of OFFSET alone with
       n = 0 and corrected towers in the outer rows and columns occurred.
   * - ``commit``
     - twelve commits, each with new random entries and a new order of bins,
       T - 1 and T ten cycles apart or up to three cycles more. The run fails
       unless every commit changes the corrected images of both crossings.
   * - ``registers``
     - a read and writes in the first cycle after reset, every PU_TABLE
       address written with 0, 1 and the maximum of each field and with
       random values, stray bits, every bin from 25 to 31 and unlisted
       offsets, while crossings run, then a commit
   * - ``reset_mid``
     - reset 1 to 9 cycles after an image, with and without the token, then
       register reads and crossings on the reset tables
   * - ``back_to_back``, ``random_gaps``, ``images_read_early``
     - random images, tables, column bins and unlisted offsets with commits,
       images every ten cycles or with gaps up to 30 or 14 cycles
   * - ``random_start_state``
     - a shorter random run from a random register state before reset under
       the simulator, and from Verilator's own start state

Every run also requires at least one token crossing and one cycle of held
outputs checked.

All eight runs pass under the simulator and under Verilator
(``make unit U=pileup``), and their Verilator coverage misses no line or
branch of ``bcp_pileup`` or ``bcp_pileup_tables``. Lint of both files with
Verilator ``-Wall`` and with slang is clean. The latency proof
``formal/latency/pileup.sby`` (``make formal``) shows, for any inputs that
keep images ten cycles apart and one register request outstanding, that
``m_image_valid`` equals the image history four cycles back, that
``m_image_token`` is the token of the last crossing out, and that every
request is acknowledged in the next cycle with read data zero otherwise.

The synthesis script of ``make synth``, run by hand with ``bcp_pileup`` as
the top, gives 99,878 cells, 17,535 of them flops, and 14,194 um\ :sup:`2`,
and meets 400.8 MHz with 20 ps to spare by the synthesis estimate of the
layout. The run was made before the constraint file listed the unit's input
drivers, with a copy of it that gave the mappers, the decision engine and
control as drivers. The latest path runs from ``s_image_token`` through the
CEIL select and the clamp of stage 1 into a ring sum register. Timed with
ideal clocks and wires by fan-out alone, before buffering, the same path is
278 ps short. It spends about 400 ps in the fan-out of the token to the
selects, 390 ps in the compare and select of the clamp and 1,160 ps in the
adder tree. Synthesis trades spare time for area, and by its own guess a
build for speed would have about 790 ps to spare.

The unit's layout target in ``make pnr`` synthesizes it alone and lays it out
whole. Its figures are in the implementation document, section Pile-up
unit.
