Pile-up subtraction
-------------------

The pile-up unit (``bcp_pileup``) sits between the tower mapper and every
reader of the processing image. It forms the 22 ring estimates of a crossing
at once when the mapper's image arrives, subtracts them from the image and
holds the corrected image, with a copy of the raw image for the local-maximum
test, for the ten cycles of the crossing. It also delays the strip image and
every signal that travels with the image by its own four stages, so the sum
engine, the shape unit and the energy unit see their inputs four cycles later
than the mapper supplies them and in the same relation to each other. A new
image can arrive every ten cycles, and the pipeline never holds two
crossings.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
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
     -
     - as from the tower mapper, held with the image
   * - ``s_strip_valid``
     - 1
     - strip image ready, in ``R + 14``
   * - ``s_strip_strips``, ``s_strip_link_error``, ``s_strip_zeroed``
     - 4896, 153, 10
     - as from the strip mapper, held with the strip image
   * - ``s_col_bin_shadow``
     - 40
     - shadow COL_BIN c in bits 5c+4:5c, from the decision engine
   * - ``m_image_valid``
     - 1
     - corrected image ready, in ``R + 18``
   * - ``m_image_towers``
     - 4180
     - the corrected image, held until the next ``m_image_valid``
   * - ``m_image_raw``
     - 4180
     - the raw image of the same crossing, held with it
   * - ``m_image_link_err``, ``m_image_bunch``, ``m_image_seq``,
       ``m_image_token``, ``m_image_zeroed``
     -
     - the inputs of the same crossing, held with the image
   * - ``m_strip_valid``, ``m_strip_strips``, ``m_strip_link_error``,
       ``m_strip_zeroed``
     -
     - the strip image of the same crossing, valid in ``R + 18`` and held
       until the next ``m_strip_valid``
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus slave on ``reg_sel[9]``

Pipeline
~~~~~~~~

Cycles are counted from the cycle ``I`` in which ``s_image_valid`` pulses
(``R + 14``). The ring of layer l and environment column c is ring
``r = 11 l + c``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - cycle
     - action
   * - I
     - Each core tower of every ring is clamped to the ring's CEIL, and the
       22 clamped sums and live counts are formed. K(n) comes from a constant
       table.
   * - I + 1
     - sum * K(n) for each ring.
   * - I + 2
     - The product times SCALE, shifted right by 23, plus OFFSET and limited
       to 1023, gives S of each ring.
   * - I + 3
     - Every tower of the ring is corrected and registered with the raw
       image, the strip image and the signals that travel with them.
   * - I + 4
     - ``m_image_valid`` and ``m_strip_valid``.

The mapper holds its image from I until the next image at I + 10 or later,
so the unit reads it in cycles I to I + 3 and needs no delay line for it.
Only the valid pulse and the token travel through the stages. The corrected
and raw images, the strip image and the held signals are single register
copies loaded in I + 3.

Tables
~~~~~~

The shadow PU_TABLE is written over the register bus. The unit keeps the
entry of each ring (CEIL, SCALE and OFFSET of the ring's layer and bin, 22
times 26 bits) twice: selected from the shadow through the shadow column bins
into a register in every cycle, and active. The stages read the active ring
entries, except that the token crossing reads the selected shadow entries in
every stage, and the active entries take the selected ones in cycle I of the
token crossing. So the token crossing uses the new values in every stage and
the crossing before it the old ones, and no stage has a bin select in its
path. Control refuses every PU_TABLE and COL_BIN write while a commit is
pending, so the selected shadow entries are stable from one cycle after ARM
until the copy.
