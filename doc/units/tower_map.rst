Tower mapper
------------

The tower mapper (``bcp_tower_map``) turns the twelve released link frames of
a crossing into the processing image of 418 environment positions. Every
position has at most one source slot. The mapper picks that slot's tower out
of the released word that carries it, assembles the image over words 1 to 8,
and then applies the masks and the link zeroing before the image is handed to
the pile-up unit. Beside the image it marks every live position, which the
pile-up unit counts for its ring estimates. It also keeps the per-link
probation counts and reports, for the readout pipeline, which links were
zeroed, which slots were enabled and how many commits have been applied. The
tables and the register access live in ``bcp_tower_map_tables``.

Zeroing a link's towers when its frame is in error follows the error handling
of the *Cluster Processor Chip Specification*, section 3.3.3, with the
per-link probation rule of the interface specification in place of the
parity rule.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
   * - ``s_valid``, ``s_index``, ``s_data``, ``s_bunch``, ``s_seq``,
       ``s_token``, ``s_status``
     -
     - aligned words of the twelve tower links, word w in ``R + 2 + w``,
       status bytes with word 9
   * - ``m_row_valid``
     - 1
     - row record of the crossing, in ``R + 12``
   * - ``m_row_zeroed``
     - 12
     - link i zeroed in the crossing, in bit i
   * - ``m_row_enable``
     - 576
     - active slot enables, slot s in bit s
   * - ``m_row_map_version``
     - 8
     - MAP_VERSION of the tables that mapped the crossing
   * - ``m_image_valid``
     - 1
     - processing image ready, in ``R + 14``
   * - ``m_image_towers``
     - 4180
     - the raw image, position pos in bits 10pos+9:10pos
   * - ``m_image_link_err``
     - 418
     - position pos is unmasked and fed by a zeroed link, in bit pos
   * - ``m_image_live``
     - 418
     - position pos is live in the crossing, in bit pos
   * - ``m_image_bunch``, ``m_image_seq``, ``m_image_token``,
       ``m_image_zeroed``
     -
     - bunch number, sequence number, token and zeroed links of the crossing
   * - ``m_core_em_mask``
     - 153
     - active em mask bits of the core positions, for the strip mapper
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus slave on ``reg_sel[2]``

Every ``m_image_*`` output is registered and held from ``m_image_valid``
until the next pulse.

Pipeline
~~~~~~~~

Cycles are counted from the release cycle ``R`` of the crossing. Word w of the
crossing arrives in cycle R + 2 + w.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - action
   * - R + 2
     - Word 0 arrives. If it carries the token, a copy request is registered.
   * - R + 3
     - The active tables are loaded from the shadows at the end of this cycle
       and MAP_VERSION advances. Word 1, the first that holds towers, is
       selected in the next cycle with the new tables.
   * - R + 3 + w
     - Word w is held in the released-word registers.
   * - R + 4 + w
     - Every position whose source lies in word w has its tower selected and
       registered together with a match flag.
   * - R + 5 + w
     - Matching positions capture the tower into the assembled image.
   * - R + 11
     - Word 9 arrives with the status bytes. The probation counts are updated
       and the zeroed links are registered.
   * - R + 12
     - ``m_row_valid`` pulses with the zeroed links, the active slot enables
       and the map version. A keep flag and a link-error flag are registered
       for every position.
   * - R + 13
     - The assembled image is ANDed with the keep flags, and the keep flags
       are copied as the live flags.
   * - R + 14
     - ``m_image_valid`` pulses and the processing image is held with its
       link-error and live flags until the next pulse.

A position is kept when its selector entry names a source, its active mask
bit is clear and the source's link is not zeroed in the crossing. That is the
definition of a live position in the interface specification (an enabled
slot feeds it, its mask bit is clear and that slot's link is not zeroed), so
the live flags are the keep flags, and a position that is not live reads
zero.

Word 8 is captured at the end of cycle R + 12, so the assembled image is
complete one cycle before it is copied. The next crossing cannot overwrite it
in time because releases are at least ten cycles apart. Words 0 and 9 never
match a position.

``m_core_em_mask`` (153 bits) gives the strip mapper the active mask bit of
the em tower of every core position (p, e), p = 0 to 16, e = 0 to 8, in bit
9p + e, which is environment position (p + 1) * 11 + e + 1. It comes straight
from the active masks and is read in the ``m_row_valid`` cycle, in which it
holds the masks of the crossing being mapped. The tower mapper serves the
twelve tower links only.

The copy request is registered, rather than taken straight from the inputs,
because its enable reaches about 5,200 table bits. ``m_row_enable`` and
``m_row_map_version`` come straight from the active tables. They are valid in
the ``m_row_valid`` cycle, because the earliest next table switch is at the
end of the following cycle.

Select structure
~~~~~~~~~~~~~~~~

The 72 towers of a word (12 links of six towers) are its lanes, numbered
6 x link + tower, and a position can take any of them. The 720 tower bits of the released word
are registered in 11 copies, and copy c feeds positions 38c to 38c + 37, so
every register bit drives 38 select inputs. The selector entry of a position
holds its lane and its word. In the first stage the lane picks the tower out
of the position's copy (a 72-to-1 select, with lanes 72 to 127 reading zero)
and the word is compared with the copy's word index. The tower and the match
flag are registered (11 bits per position). In the second stage the assembled
image register of the position loads the tower when the flag is set. The
first stage holds the select and a 3-bit compare, the second only the load
enable.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - register
     - bits
     - reset
   * - released-word copies and word indices
     - 11 x 724
     - no
   * - selected tower and match flag
     - 418 x 11
     - no
   * - assembled image
     - 418 x 10
     - no
   * - keep and link-error flags
     - 418 x 2
     - no
   * - processing image, link errors and live flags
     - 418 x 12
     - no

The unit's synthesis and its layout at 76 of the 418 positions are described
in the implementation document, sections Unit layouts and Units not laid out.
The layout was made on the RTL before the live flags.

Tables
~~~~~~

The shadow tables are written through the register bus and copied to the
active tables one cycle after word 0 of the token crossing arrives. A slot entry stores the slot's
enable bit and its phi, eta and layer fields as written, so a disabled entry
reads back whatever was written to it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - table
     - bits
     - content
   * - slot entries (shadow)
     - 576 x 11
     - enable, phi, eta, layer
   * - selector (shadow and active)
     - 418 x 10
     - source of each position as word minus one (bits 9:7) and lane (bits
       6:0), or all ones for no source
   * - slot enables (active)
     - 576
     - copied with the selector
   * - masks (shadow and active)
     - 418
     - one bit per position
   * - probation counts
     - 12 x 2
     - 0 to 2
   * - map version
     - 8
     - commits applied, modulo 256

The selector is the position-indexed view of the slot entries and is kept
consistent with them by every accepted SLOT write. Position s of the selector
holds slot s for s < 418 after reset, matching the reset slot entries. The
active copy therefore never feeds a position from two slots, and a position
with no source reads zero without a search of the slot table.

Register access
~~~~~~~~~~~~~~~

One request is handled at a time. Reads, MASK writes and refused accesses are
answered three cycles after the request and SLOT writes five cycles after it.
A SLOT write goes through these steps:

1. The slot number is split into link and offset, the old entry is read and
   the new phi row is formed.
2. The new and old position indices and the slot's own selector entry are
   formed.
3. The selector entry at the new position is read.
4. The write is refused when it enables the slot with phi above 18 or eta
   above 10, or when the new position is fed by another slot. Otherwise the
   entry and enable are written, the old position is cleared in the selector
   when the slot was enabled, and the new position is set when it is enabled.
   Both happen in one cycle, so a slot that moves frees its old position in
   the same access.

A refused access answers with ``m_reg_err`` and changes nothing. Writes to
MAP_VERSION and PROBATION and accesses to addresses that are not in the
register map are refused. MASK bits above position 417 are dropped on write
and read as zero. The mapper does not check for a pending commit, because
control refuses shadow writes while one is pending.

Reset
~~~~~

Reset restores the slot entries, the shadow and active selectors and slot
enables to the map in which slot s < 418 feeds position s, clears the masks,
the map version and the register pipeline, sets every probation count to 2 and
drops the row and image valid pulses. The released-word, select, assembled
and image registers are not reset. They are written before they are used,
and every position without a kept source is forced to zero when the image is
formed.

Verification
~~~~~~~~~~~~

The unit bench is ``dv/unit/tower_map`` (``make unit U=tower_map``). Its
expected values come from a model of the interface specification in
``tower_map_model_pkg.sv``. The model works on slot entries and finds the
source of a position by scanning the slots, independently of the selector.
Every checked image is compared position by position in its towers, its
link-error flags and its live flags, which the model derives from the
definition of a live position over its own slot scan. A run fails unless it
checked live positions and positions that are not live. The runs are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - content
   * - ``conflict``
     - reset values of every register, refusal of a second slot on a fed
       position, of phi and eta out of range, moves, swaps, refused and
       unmapped registers, then random traffic
   * - ``probation``
     - a status script per link with the zeroing written out by hand (restart,
       clean, CRC and bunch errors, underflow, missing and dropped frames in
       different orders), PROBATION read after every crossing, then random
       traffic
   * - ``sweep``
     - four full maps that together make every slot feed a position, checking
       at the end that every slot and every position was seen in a checked
       image
   * - ``commit``
     - back-to-back crossings with commits that disable, move and mask, and
       a check that every position whose slot was disabled reads zero in the
       token crossing
   * - ``random_*``, ``back_to_back``
     - random maps, masks, status bytes and towers, skipped crossings and
       irregular release spacing, with register traffic alongside
   * - ``reset_*``
     - the same with resets at a random word of a crossing
   * - ``random_start``
     - the mapper starts from a random state under both simulators and sees
       junk on every input before the first reset

The bound checker ``bcp_tower_map_sva`` checks the word order of the input,
the spacing of the row pulses, the image two cycles after the row, the held
image and flags, that a position which is not live reads zero and that a
live position has no link error, the map version step, the register
handshake, the probation range, the consistency of the shadow selector with
the slot entries after every table write and the one-source rule of the
active tables after every commit.
