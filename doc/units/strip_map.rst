Strip mapper
------------

The strip mapper (``bcp_strip_map``) turns the ten released strip link
frames of a crossing into the strip image of the 153 core positions that the
windows' 2x2 cores touch. It works like the tower mapper on a smaller select:
each position has at most one source group, picks that group out of the
released word that carries it, assembles the image over words 1 to 8, and
zeroes positions without a source, positions fed by a zeroed strip link and
positions whose em tower is masked. It keeps the probation counts of the
strip links and reports, for the readout pipeline, which strip links were
zeroed, which groups were enabled and how many commits have been applied.

Positions and groups
~~~~~~~~~~~~~~~~~~~~

Strip position (p, e), p = 0 to 16, e = 0 to 8, is the em tower of core
coordinates (p, e) of the interface specification's section Algorithm, which
is environment position (p + 1, e + 1) of the tower mapper, em layer. Its index is ``q = 9 p + e`` (0 to 152). Window
(p, e) takes its strips from positions (p, e), (p + 1, e), (p, e + 1) and
(p + 1, e + 1).

Group g of the table is group n = g mod 16 of strip link j = g div 16 (link
12 + j). It lies in word ``1 + n div 2`` of the link, bits 31:0 for even n
and 63:32 for odd n, and holds strips 0 to 3 in bits 8k+7:8k, lowest eta
first. The 20 groups of a released word (ten links, two halves) are its
lanes, numbered ``2 j + (n mod 2)``.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``s_valid``
     - in
     - 1
     - a released word of the strip links, cycles R + 2 to R + 11
   * - ``s_index``
     - in
     - 4
     - word index w (0 to 9)
   * - ``s_data``
     - in
     - 640
     - word w of strip link j in bits 64j+63:64j, zeros for a link that
       released zeros
   * - ``s_token``
     - in
     - 1
     - the crossing carries the commit token, with word 0
   * - ``s_enable``
     - in
     - 10
     - active STRIP_ENABLE of the crossing, with word 0
   * - ``s_status``
     - in
     - 80
     - strip link j status byte in bits 8j+7:8j, with word 9 (ZEROED is 0)
   * - ``s_em_mask``
     - in
     - 153
     - active mask bit of the em tower of position q in bit q, from the
       tower mapper; valid in R + 12
   * - ``m_row_valid``
     - out
     - 1
     - row record of the crossing, R + 12
   * - ``m_row_zeroed``
     - out
     - 10
     - strip link j zeroed in this crossing
   * - ``m_row_enable``
     - out
     - 160
     - group g enabled in the active table and its link enabled, bit g
   * - ``m_row_map_version``
     - out
     - 8
     - commits applied, modulo 256
   * - ``m_image_valid``
     - out
     - 1
     - pulses in R + 14, with the tower mapper's ``m_image_valid``
   * - ``m_image_strips``
     - out
     - 4896
     - strip k of position q in bits 32q+8k+7:32q+8k, held until the next
       pulse
   * - ``m_image_link_error``
     - out
     - 153
     - position q is fed by an enabled strip link zeroed in this crossing
   * - ``m_image_zeroed``
     - out
     - 10
     - strip links zeroed in this crossing, held with the image
   * - ``s_reg_*``, ``m_reg_*``
     - in/out
     -
     - register bus, select bit 8, addresses 0x06000 to 0x06FFF

The aligned strip words arrive in the same cycles as the tower words of the
same crossing, so the two mappers run on one schedule.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - action
   * - R + 2
     - Word 0 arrives with the token and ``s_enable``. A copy request is
       registered when it carries the token.
   * - R + 3
     - The active group table is loaded from the shadow at the end of this
       cycle and the map version advances.
   * - R + 3 + w
     - Word w is held in the released-word registers.
   * - R + 4 + w
     - Every position whose source lies in word w has its group selected
       and registered with a match flag.
   * - R + 5 + w
     - Matching positions capture the group into the assembled image.
   * - R + 11
     - Word 9 arrives with the status bytes. The probation counts are
       updated and the zeroed strip links are registered.
   * - R + 12
     - ``m_row_valid`` pulses. A keep flag and a link-error flag are
       registered for every position from the source, the zeroed links and
       ``s_em_mask``.
   * - R + 13
     - The assembled image is ANDed with the keep flags.
   * - R + 14
     - ``m_image_valid`` pulses and the strip image is held for ten cycles,
       until the next pulse.

The tower mapper loads its active masks at the end of R + 3 of the token
crossing, so ``s_em_mask`` in R + 12 is the mask of the crossing being
mapped, and a commit that masks an em tower zeroes that tower's strips in
the same crossing as the tower itself.

Zeroing
~~~~~~~

A position is kept when all of these hold, and reads zero otherwise:

- its source group is enabled in the active table,
- the source link is enabled in ``s_enable`` and not zeroed in this crossing,
- ``s_em_mask`` bit q is clear.

A strip link is zeroed by the probation rule of the interface
specification, with its own count, only while it is enabled. A disabled
strip link is never zeroed, its count is held at 2, and it releases zeros
with a status byte of 0, so the positions it feeds read zero without a
zeroed bit or a link-error flag. ``m_image_link_error`` bit q is set when the
position's source group is enabled, its link is enabled and zeroed, and
``s_em_mask`` bit q is clear, as the tower mapper flags no masked position.

Select structure
~~~~~~~~~~~~~~~~

The selector entry of a position holds its word minus one (3 bits) and its
lane (5 bits), or all ones for no source. In the first stage the lane picks
32 bits out of the position's copy of the released word (a 20-to-1 select,
lanes 20 to 31 reading zero) and the word is compared with the copy's word
index. The 640 released bits are registered in four copies, each feeding 39
or 38 positions. The select is about 153 x 32 x 20 inputs, a third of the
tower mapper's.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - register
     - bits
     - reset
   * - released-word copies and word indices
     - 4 x 644
     - no
   * - selected group and match flag
     - 153 x 33
     - no
   * - assembled image
     - 153 x 32
     - no
   * - keep and link-error flags
     - 153 x 2
     - no
   * - strip image and link errors
     - 153 x 33
     - no

Tables
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - table
     - bits
     - content
   * - group entries (shadow)
     - 160 x 10
     - enable, phi, eta as written
   * - selector (shadow and active)
     - 153 x 8
     - source of each position, or all ones
   * - group enables (active)
     - 160
     - copied with the selector
   * - probation counts
     - 10 x 2
     - 0 to 2
   * - map version
     - 8
     - commits applied, modulo 256

After reset group g < 153 is enabled and feeds position g, that is phi
g div 9 and eta g mod 9, and groups 153 to 159 are disabled. So strip links 0
to 8 feed 16 positions each, strip link 9 feeds positions 144 to 152 from its
groups 0 to 8, and every position has a source. With STRIP_ENABLE at its
reset value of 0 the table changes nothing.

The map version counts the commits that this unit has applied. Every commit
reaches both mappers with the same token crossing, so it always equals the
tower mapper's MAP_VERSION of the same crossing.

Register access
~~~~~~~~~~~~~~~

The registers are STRIP_GROUP and STRIP_PROBATION of the interface
specification. A STRIP_GROUP write follows the steps of a SLOT write in the
tower mapper: the old entry is read, the new position index is formed, the
selector entry at the new position is read, and the write is refused when it
enables a group with phi above 16 or eta above 8, or on a position that
another enabled group feeds, and any write with one of bits 31:10 set is
refused. Otherwise the entry and the enable are written, the old position is
freed and the new one set in the same cycle. When the old and the new
position are the same, the entry stays set, so a group rewritten with its own
position keeps feeding it. A refused write answers with ``m_reg_err`` and
changes nothing. Any other write of a disabled entry is accepted and stores
its fields as written. Reads answer
three cycles after the request and writes five. STRIP_PROBATION is read-only.
Control refuses every write to the group table while a commit is pending.

Reset
~~~~~

Reset restores the reset table (shadow entries, both selectors, the active
group enables), clears the map version and the register pipeline, sets every
probation count to 2 and drops the row and image pulses. The data registers
are not reset. Every position without a kept source is forced to zero when
the image is formed.

Verification
~~~~~~~~~~~~

The unit bench ``dv/unit/strip_map`` compares every image, row record and
register answer with a model of the interface specification that finds the
source of each position by scanning the group entries, independently of the
selector. Its runs cover the reset table, refusal of a second group on a fed
position and of phi and eta out of range, group moves and swaps, probation
scripts per strip link, enables that change at a commit (the newly enabled
link zeroed by probation, the newly disabled one out of the masks), em masks
that change at a commit, random maps and strips with skipped crossings, and
resets at a random word of a crossing. The bound checker asserts the word
order of the input, the row and image spacing, the held image, the
one-source rule of the active table after every commit, and that a disabled
strip link is never reported zeroed.
