Energy sums
-----------

The energy unit (``bcp_energy``) forms the total ET, the components Ex and Ey
and the energy saturation flag of a crossing from the 256 core towers of the
corrected image that the pile-up unit supplies, as the interface
specification defines them. It sweeps the held image one core column per
cycle into 16 row sums, then weighs the row sums with the cos and sin tables
on four multipliers while the next image is swept. The sums leave in cycle
``R + 39``, together with the sorted objects
and jets, and the output formatter puts them into word 1 of the jet frame.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
   * - ``s_image_valid``
     - 1
     - corrected image ready, in ``R + 18``
   * - ``s_image_towers``
     - 4180
     - the corrected image (``m_image_towers`` of the pile-up unit), position
       pos in bits 10pos+9:10pos, held until the next image
   * - ``s_image_token``
     - 1
     - the crossing carries the commit token, with ``s_image_valid``
   * - ``s_col_bin_shadow``
     - 40
     - shadow COL_BIN c in bits 5c+4:5c, from the decision engine
   * - ``m_valid``
     - 1
     - one pulse in ``R + 39``
   * - ``m_et``
     - 18
     - ET
   * - ``m_ex``, ``m_ey``
     - 20
     - Ex and Ey, two's complement
   * - ``m_sat``
     - 1
     - a core tower of the crossing is 1023
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus slave on ``reg_sel[7]``

The outputs hold their values until the next ``m_valid`` or reset.

Pipeline
~~~~~~~~

Core column e is environment column e + 1, and its towers of phi row p are
environment row p + 1 of each layer.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - cycle
     - stage
     - work
   * - R + 18 + e
     - read
     - Core column e of both layers (32 towers) is selected from the image
       into the column register, and the column's saturation flag is formed
       from the 32 towers. The read rests on column 0, so the cycle of
       ``s_image_valid`` reads column 0.
   * - R + 19 + e
     - gate
     - Each tower of the column is compared with the active cut of its layer
       for that column and is added to the sum of its row when it is at
       least the cut. Column 0 starts the sums afresh. With column 7 the
       final row sums and the crossing's saturation flag move to the row
       bank, in ``R + 26``.
   * - R + 27 + k
     - multiply
     - k = 0 to 7. Rows 2k and 2k + 1, at the head of the bank, are
       multiplied by their cos and sin weights (four products), and the two
       rows are added for ET. The bank then shifts by two rows.
   * - R + 28 + k
     - accumulate
     - Each product is added to the 30-bit sum of its multiplier, and the
       row pair to the ET sum. Product 0 starts the sums afresh.
   * - R + 36
     - final
     - Ex is bits 29:10 of the two cos sums added, and Ey likewise. ET, Ex,
       Ey and the flag are loaded into the output registers.
   * - R + 37 to R + 39
     - output
     - two delay stages, so that ``m_valid`` and the sums leave in R + 39
       with the sorted objects, which the shape codes hold back by two
       cycles

The depth is 21 cycles from the image to the sums, two of them output delay stages. The row sums are 14 bits
(at most 16 x 1023). A new image can arrive in ``R + 28`` and its gate stage
rewrites the row sums from ``R + 29``. The sums of the earlier crossing are
safe in the bank by then, which is loaded again only with column 7 of the new
image, in ``R + 36``, after the last multiply in ``R + 34``. So the unit holds
two crossings at once, one in the sweep and one in the multipliers and
accumulators.

Multipliers
~~~~~~~~~~~

The four multipliers take rows 2k (even) and 2k + 1 (odd) of the bank, each
with its cos and sin weight. A product is a signed 15 by 12 bit multiply of
the row sum, zero-extended to 15 bits, by the weight, with both operands
declared signed. An unsigned row sum times a signed weight would be
evaluated unsigned in Verilog-2005, and a row sum of 8192 or more would read
as negative in a 14-bit signed operand.

The operands come straight from registers, the head of the bank and
positions 0 and 1 of the rotating weights, so no select lies in front of a
multiply. Every later path holds one add of up to 30 bits. A product is at most
16 368 x 2048 in magnitude, a sum of eight products stays below 2^28, and the
exact sum of all 16 rows is at most 261 888 x 2048 in magnitude, below 2^29,
so 30 bits hold every sum and bits 29:10 of the final sum are the floor of
the sum divided by 1024.

Token and table copies
~~~~~~~~~~~~~~~~~~~~~~

Each table is copied from its shadow at the stage that uses it, so the
crossing before the token uses only the old tables and the token crossing
only the new ones, although the two are in the unit together.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - table
     - copied in
     - reason
   * - noise cuts and column bins
     - ``R + 18`` of the token crossing T, with ``s_image_valid`` and
       ``s_image_token``
     - The gate stage of crossing T - 1 ended in ``R(T) + 16`` at the latest,
       and column 0 of T is gated in ``R(T) + 19``.
   * - weights
     - ``R + 26`` of T, when T's row sums enter the bank
     - The last multiply of T - 1 is in ``R(T) + 24`` at the latest, and the
       first multiply of T is in ``R(T) + 27``.

The token is captured with the image and travels with the columns through
the read and gate stages. The cut copy resolves the column bins at once: for
each column c it takes the em and hadronic cuts of bin COL_BIN c from the
shadow table, so the active table holds one cut pair per column. Position 0
of the active cuts always holds the column in the gate stage, and the pairs
rotate by one after each gated column, so eight columns bring them back for
the next crossing. The active weights likewise rotate by two rows after each
multiply, and eight multiplies bring them back. A copy loads the table in
its unrotated order and takes precedence over a rotation.

Registers
~~~~~~~~~

The shadow tables are those of the interface specification (region
0x0E000), in flops, 0 after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - offset
     - name
     - fields
   * - 0x000 + 4 b
     - NOISE_CUT, b = 0 to 24
     - 9:0 em cut, 25:16 hadronic cut
   * - 0x100 + 4 p
     - WEIGHT_COS, p = 0 to 15
     - 11:0 cos(p), two's complement
   * - 0x140 + 4 p
     - WEIGHT_SIN, p = 0 to 15
     - 11:0 sin(p), two's complement

Every request is answered in the next cycle. Bits outside the fields are
ignored on writes and read as zero, and every value of a field is accepted.
Any other offset of the region answers with an error. The unit has no
``commit_pending`` input. Control already refuses every write to the region
while a commit is pending, and the active tables change only with the token,
so the shadow that is copied is the one that was armed.

Reset and errors
~~~~~~~~~~~~~~~~

Reset clears the valid tags of every stage, the column read, the token tags,
the shadow and active tables and the output registers. The column register,
the row sums, the bank, the products and the accumulators are not reset,
because the first column or product of a crossing starts them afresh. A
crossing in flight when reset begins produces nothing, and a token crossing
cut by reset leaves the reset tables active.

The schedule keeps images at least ten cycles apart. An image that arrives
while the read is still on columns 1 to 7 of the previous one does not
restart the read and gets no sums, the sums of the previous one are then not
assured, and the checker flags it.

Checker
~~~~~~~

``bcp_energy_sva`` is bound to the unit.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - rule
   * - ``a_image_spacing``
     - images at least ten cycles apart
   * - ``a_latency``, ``a_no_stray_valid``
     - ``m_valid`` exactly 21 cycles after every image and at no other time
   * - ``a_output_spacing``
     - ``m_valid`` at least ten cycles apart
   * - ``a_reset_quiet``
     - no ``m_valid`` in the cycle after a reset cycle
   * - ``a_cut_copy_between_sweeps``
     - the cut copy never falls on a gated column
   * - ``a_weight_copy_after_sweep``, ``a_weight_copy_of_token``
     - the weight copy exactly eight cycles after a token image, and only
       then
   * - ``a_bank_free``
     - the bank is never loaded while its crossing is being multiplied
   * - ``a_ack_next_cycle``, ``a_ack_pulse``, ``a_ack_requested``
     - one acknowledge in the cycle after every request, and no other
   * - ``a_rdata_idle_zero``, ``a_err_with_ack``
     - read data zero and no error outside an acknowledge

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/energy`` drives images, tokens, column bins and
register accesses as the pile-up unit, the decision engine and control would. Images
come every ten cycles or with gaps of up to 30 cycles. From the ninth cycle
on an image is replaced with random data, because the read needs only eight.
The environment outside the core
always carries random towers and 1023s, which must never count. The model is
written from the specification: it applies the active cut of each core
tower's layer and column bin, sums the rows, and forms Ex and Ey as the floor
of the exact integer sums divided by 1024. Every cycle is checked:
``m_valid`` must pulse exactly 21 cycles after each image with ET, Ex, Ey and
the flag equal to the model, and nowhere else. Register reads are checked
against the model's shadow after reset, after writes with stray bits outside
the fields, and at unlisted offsets.

A commit in the bench follows control's rules: the shadow and the column bins
do not change from before crossing T - 1 until the sums of the token
crossing T have left, while reads go on. The model copies every table when
the token image is sent, so T - 1 is checked against the old tables and T
against the new ones.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - content
   * - ``saturated``
     - every core tower at 1023, with every weight at -2048 or 2047 in four
       combinations and then alternating by row, cuts of 0, 1 and 1023, one
       image with a single 1023 and one with 1023s only outside the core.
       The model's ET, Ex and Ey of the full core are first checked against
       the values that follow from the specification by hand (261 888,
       -523 776, 523 520).
   * - ``negative_weight``
     - row sums of 8192 to 16 368, including exactly 8192 and 16 368, with
       negative weights (-1, -2048 and random)
   * - ``noise_cuts``
     - cuts of 0, 1 and 1023 in every em and hadronic combination, eight
       different bins per commit (bins 0 and 24 among them), towers of 0, 1,
       2, 1021, 1022 and 1023 and towers next to the active cuts
   * - ``commit_rows``
     - sixteen commits that change every weight and the cuts, with towers in
       every row of T - 1 and T, ten cycles apart. The run fails unless
       every commit changes the sums of both crossings, so that a table
       copied a stage early or late shows.
   * - ``reset_mid``
     - reset 1 to 21 cycles after an image, while its predecessor is in the
       multipliers, with and without the token, then register reads and
       crossings on the reset tables
   * - ``back_to_back``, ``random_gaps``, ``random_8``
     - random images, tables, column bins and unlisted offsets, with commits,
       images every ten cycles or with gaps up to 30 or 14 cycles
   * - ``random_start_state``
     - a shorter random run from a random register state before reset under
       the simulator, and from Verilator's own start state

Every run also requires at least one token crossing and, except
``reset_mid``, negative and positive Ex or Ey among the checked crossings.
