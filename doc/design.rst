Burnisher-CP design
===================

The block is seventeen units on one clock. The real-time path runs from the
22 link receivers through the aligner, the tower mapper, the pile-up unit,
the sum engine, the decision engine and the object selector to the output
formatter, on a fixed schedule counted from the release of each crossing.
The strip mapper builds the strip image of the ten strip links beside the
tower mapper. The pile-up unit subtracts the ring estimates from the
processing image, keeps the raw image beside the corrected one and delays
the strip image with them, and the shape unit sweeps the strip image in step
with the sum engine, so the decision engine tests the shape codes of a window
column with its sums. The jet finder
takes the window sums and the local maxima beside the object selector, and
the energy unit sweeps the core of the corrected image, so the formatter
sends the jet frame in the same cycles as the result frame. The side aligner
receives the lists of the two side inputs on a schedule of its own and keeps
the chip's own sorted objects until their side release, and the side merge
sends the top eight of the three lists in the side frame. The readout path
copies the released tower and strip frames and the result, jet and side
frames into a 256-crossing pipeline and moves accepted slices through the
derandomizer to the readout port.
Control holds the register file, the local timing, the commit scheduler,
test-pattern playback, which can replace any link's port words in front of its
receiver, and spy capture of the aligned crossings.
What is visible at the ports is specified in the interface specification; this
document describes how it is built.

.. code-block:: text

   links --> link_rx x22 --> link_align --+--> tower_map --> pileup --+--> sum_engine --+--> decision
                                 ^        |        |          ^       |                 |     ^  |
                                 |        +--> strip_map -----+       +--> shape -------|-----+  |
   timing --> control -----------+        |        |                  +--> energy --+   +--> jet <-+
                |                         |        v                                v        |   v
                |                         +--> readout_pipe <----------- out_format <--------+-- object_sel
                |                                  ^   |                                             |
                |                                  |   v                                             v
                +---- register bus -------------> derand --> AXI4-Stream readout      side links --> side_align
                                                   |                                                 |
                                                   +-------------- side frames <----- side_merge <---+

Shared pieces sit beside the units: the definitions header
``bcp_defines.vh``, the CRC-32 step for 64-bit words, the register-bus
response merge and the RAM wrappers.

Internal schedule
-----------------

Every unit downstream of the aligner runs on a fixed schedule from the release
cycle ``R`` of a crossing, so the latency is the same for every crossing. The
units pass a valid pulse along and never count cycles on their own.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - event
     - cycle
     - signals
   * - link word at the port
     - t
     - ``s_link_*``
   * - receiver output, aligner buffer write
     - t + 2
     - ``rx_*``
   * - local crossing record of crossing n
     - P0(n) + 6
     - ``xing_*``
   * - release: buffer read of word 0
     - R = P0 + L
     -
   * - aligned word w
     - R + 2 + w
     - ``aligned_*``; status with word 9
   * - mapper row record
     - R + 12
     - ``row_*``
   * - processing image and strip image ready
     - R + 14
     - ``image_*``, ``strip_image_*``; held until the next image
   * - corrected image, raw image and delayed strip image ready
     - R + 18
     - ``pu_image_*``, ``pu_strip_*``; held until the next image
   * - window column c sums
     - R + 23 + c
     - ``sums_*``
   * - window column c shape codes
     - R + 27 + c
     - ``shape_*``
   * - window column c decisions
     - R + 28 + c
     - ``dec_*``
   * - energy sweep, core column e read from the corrected image
     - R + 18 + e
     - inside ``bcp_energy``
   * - jet decisions of window column c
     - R + 28 + c
     - inside ``bcp_jet``
   * - sorted objects, sorted jets, energy sums
     - R + 39
     - ``obj_*``, ``jet_*``, ``energy_*``
   * - result and jet word 0
     - R + 40
     - ``m_result_*``, ``m_jet_*``
   * - local list written
     - R + 39
     - from ``obj_*``, inside ``bcp_side_align``
   * - side release: side lane read of word 0
     - S = R + 39 + SIDE_DELAY
     -
   * - side aligned word w
     - S + 2 + w
     - ``side_aligned_*``; status with word 9
   * - side merge: ranks, flags, multiplicity sums
     - S + 12 to S + 15
     - inside ``bcp_side_merge``
   * - side word 0
     - S + 16
     - ``m_side_*``
   * - side word 9, side row written
     - S + 25
     - ``side_row_*``

Bunch number, sequence number, token and zeroed-link mask travel with the data
through every stage.

The pile-up unit takes four stages from the processing image to the
corrected image: the clamped ring sums with the live counts and K(n), the
product with K(n), the product with SCALE with OFFSET and the limit, and the
subtraction. Everything after the tower mapper's image is therefore four
cycles later than in release 1.2, for every setting and with the tables at
reset as well. The unit delays the strip image, the link-error flags, the
bunch number, the sequence number, the token and the zeroed masks by the same
four cycles, so the units downstream of it keep their schedule relative to
their image input.

The shape codes need nine stages from the image to column 0 (a column
select, the strip sums, the peak search, E3 and W, and eight division steps
at two a stage), two more than column 0 had before the decision engine's test
stage in release 1.1. Counted from the image, the test stage and everything
after it (object selector, jet finder, the energy sums' hand-over, the
formatter and both frames) are therefore two cycles later than in release
1.1, for every setting, with the strips disabled and the shape tests off as
well. The sum engine keeps its distance from the image, and the decision
engine and the jet finder delay its columns by two cycles. The energy unit's
sums are held two cycles longer to meet the formatter.

With the four cycles of the pile-up unit, which moves the image itself, both
frames leave six cycles later than in release 1.1. The readout pipeline
writes the result and jet rows, and the formatter completes a commit, six
cycles later with them.

Internal buses
--------------

Packed buses put element 0 in the low bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - bus
     - element
   * - ``aligned_data``, ``rx_data``
     - link i in bits 64i+63:64i
   * - ``aligned_status``
     - link i status byte in bits 8i+7:8i (ZEROED is 0 from the aligner)
   * - ``aligned_strip_data``
     - strip link j in bits 64j+63:64j
   * - ``strip_image_strips``
     - strip k of position q = 9p + e in bits 32q+8k+7:32q+8k
   * - ``strip_row_enable``
     - group g in bit g, cleared for a disabled link
   * - ``shape_concentration``, ``shape_width``, ``shape_had_fraction``
     - window p in bits 8p+7:8p
   * - ``zeroed`` masks from the decision engine on
     - link i in bit i, 22 bits, strip link j in bit 12 + j
   * - ``image_towers``
     - position pos in bits 10pos+9:10pos
   * - ``image_live``
     - position pos in bit pos
   * - ``pu_image_towers``, ``pu_image_raw``
     - position pos in bits 10pos+9:10pos
   * - ``row_enable``
     - slot s in bit s
   * - ``sums_em_pairs``
     - window p, pair q in bits 44p+11q+10:44p+11q
   * - ``sums_had_core``
     - window p in bits 12p+11:12p
   * - ``sums_em_ring``, ``sums_had_ring``
     - window p in bits 14p+13:14p
   * - ``sums_roi_prev``, ``_cur``, ``_next``
     - raw RoI core of window (p', c-1), (p', c) or (p', c+1) for p' = -1 to
       16 at r = p' + 1, bits 14r+13:14r
   * - ``sums_roi_core``
     - corrected RoI core of window p in bits 14p+13:14p
   * - ``dec_hits``
     - window p, set k in bit 16p+k
   * - ``dec_em_et``, ``dec_tau_et``
     - window p in bits 12p+11:12p
   * - ``dec_roi``
     - window p in bits 14p+13:14p
   * - ``obj_words``
     - object i (0 largest) in bits 64i+63:64i, object word layout
   * - ``obj_mults``
     - set k in bits 3k+2:3k
   * - ``jet_words``
     - jet i (0 largest) in bits 32i+31:32i, jet layout
   * - ``jet_mults``
     - jet set j in bits 3j+2:3j
   * - ``col_bin_shadow``
     - shadow COL_BIN c in bits 5c+4:5c
   * - ``jcopy_data``
     - jet frame word w (0 to 5) in bits 64w+63:64w
   * - ``side_aligned_data``, ``s_side_data``
     - side input k (link 22 + k) in bits 64k+63:64k
   * - ``side_aligned_status``
     - side input k status byte in bits 8k+7:8k
   * - ``side_list_objects``
     - side object i (0 largest) of the chip's own list in bits 64i+63:64i
   * - ``xcopy_data``
     - side frame word w (0 to 8) in bits 64w+63:64w

Register bus
~~~~~~~~~~~~

Control turns AXI4-Lite transfers into single requests on an internal bus.
It drives ``reg_addr`` (the byte address bits 17:2), ``reg_wdata`` and a
one-hot ``reg_sel``, and pulses ``reg_write`` or ``reg_read`` for one cycle.
Address, data and select stay stable until the selected unit answers with a
one-cycle ``reg_ack``, one to eight cycles after the request, together with
``reg_rdata`` and ``reg_err``. The strip mapper takes select bit 8, the
pile-up unit bit 9 and the side aligner bit 11, for the side region at
0x03000. A unit
drives ``reg_rdata`` to zero when it is not acknowledging, so responses merge
by OR. Control answers unmapped regions and refused shadow writes itself, and
a request that gets no answer within 16 cycles ends in SLVERR. Playback and
spy answer on an eleventh select (bit 10) inside control, for the regions at
0x10000, 0x20000 and 0x30000, and never appear on this bus.

Commit
~~~~~~

Control raises ``commit_armed`` at ARM and drops it after the record of the
target crossing; ``commit_pending`` stays high until ``commit_done``. The
target record carries ``xing_commit``: the readout pipeline copies its shadow
settings in that cycle, for the accept in the same record and later ones. The
aligner attaches the token to the release of that crossing, or of the first
crossing released after it, holding ``aligned_token`` for words 0 to 9. The
mapper and the strip mapper switch their tables at word 0 of the token
crossing, before anything of that crossing is captured, the pile-up unit
copies PU_TABLE and its column bins as the token crossing's image enters it, the aligner takes
STRIP_ENABLE for the release of the token crossing itself, the decision
engine and the jet finder switch before column 0 of the token crossing, and
the output formatter pulses
``commit_done`` with word 9 of that crossing's result frame. The side
aligner copies SIDE_ENABLE, SIDE_DELAY and CHIP_ID when the token crossing's
aligned word 0 arrives (R + 2), drops in the same cycle every pending side
release that would not fall at least ten cycles before the token crossing's
new side release, and stores the crossing's CHIP_ID and SIDE_ENABLE with its
list. For a commit that changes SIDE_DELAY, control waits for
``side_commit_done``, which the side merge pulses with word 9 of the token
crossing's side frame, instead of ``commit_done``. Both signals come from
the token crossing alone, so control needs to know only whether the shadow
SIDE_DELAY differed from the active one at the token.

The energy unit holds two crossings at once, because the row sums of one
crossing are still being multiplied while the next image is swept. The token
therefore travels down its pipeline, and each table is copied at the stage
that uses it: the noise cuts and the column bins when the token crossing's
image is swept, the weights when that crossing's row sums enter the
multipliers. COL_BIN has one shadow, in the decision engine, which
``col_bin_shadow`` brings to the pile-up unit, the jet finder and the energy
unit. Each unit keeps its own active copy, because the units reach a
crossing in different cycles. The shadow cannot change while a commit is
pending, and CANCEL is refused once the target crossing has begun, so every
copy takes the same values.

Side links
----------

Two units carry the side links, and the readout pipeline and the
derandomizer gain side rows and slices. The link receivers of links 22 and
23 are two more ``bcp_link_rx`` instances, unchanged, and the playback and
spy lanes of those links are two more lanes in control, whose side slots
come ``39 + SIDE_DELAY`` cycles after the tower links' slots. A side slot can
be up to 813 cycles after phase 0 (8 + 255 + 39 + 511), and its record is due
805 cycles after its sample. Records are at least seven cycles apart, so each
side lane keeps up to 115 pending slot samples, outside the 64-entry record
queue.

*Side aligner* (``bcp_side_align``). Two ``bcp_link_align_lane`` instances,
the aligner's lane module reused with its overflow threshold fixed at 88
words, a side release scheduler and the local list buffer. The scheduler
keeps, for every released crossing, its side release cycle R + 39 +
SIDE_DELAY in a ring beside the list, and reads the lanes at that cycle. It
also empties both lanes at Fs, the aligner's flush cycle moved by the same
offset, and resyncs the side receivers at P0(n) + Ds after a ``bcr`` that
moves the count. The local list buffer holds 64 crossings of 640 bits (eight
objects, 48 multiplicity bits, overflow, the 22-bit zeroed mask, CHIP_ID
and SIDE_ENABLE) and is written with ``obj_valid`` at R + 39, so a list
read at SIDE_DELAY 0 bypasses it. The unit owns the side region registers
and the side lanes' probation counts.

*Side merge* (``bcp_side_merge``). The merge forms the 24 candidates (eight
local side objects and words 1 to 8 of each lane), compares every pair once
as the lane words arrive (276 comparators of the side order, the input and
position parts being fixed by the pair), counts for each candidate the
candidates of each list that beat it, and at S + 12, once the lanes' usage
is known from their status bytes and probation counts, adds the counts of the
used lists into ranks. Slot k takes the candidate of rank k with one 24-to-1
AND-OR select in S + 14. Multiplicity sums, the overflow count and the tree
error run beside the ranks. The formatter part and its CRC step follow the
output formatter's design, with word 0 in S + 16. The unit pulses
``side_commit_done`` with word 9 of a token frame and passes the frame
words, the sequence number and the row address to the readout pipeline.

*Readout pipeline.* A side pipeline of 256 rows of 576 bits (three
``fakeram7_256x256``) is written in S + 25 at the crossing's row address. A
third copy engine, for side slices, keeps its own written flags and last
written sequence number, so side rows settle on their own and a dropped
crossing reads as empty by the gap rule. It has its own ready queue of eight
records and a deferred queue of 64, one record per kept accept with Nx above
0, which the 64-entry event queue bounds. Its copies leave on ``m_xcopy_*``.

*Derandomizer.* The result store gains nine 256 by 64 memories for side
words 0 to 8, so a side copy is written in the same cycle as a result, jet or
tower copy. An accept takes Ns = Nr + Nj + Nx result entries, side slice k
being entry ``base + Nr + Nj + k``. The formatter sends the side slices after
the jet slices and puts Nx in header bits 53:51, and busy and the ARM margin
use the new Ns.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - memory
     - logical size
     - macros
   * - side lanes
     - 2 x 128 x 64
     - 2 x ``fakeregfile_128x64``
   * - local list buffer
     - 64 x 640
     - 10 x ``fakeregfile_64x64``, written and read in one cycle
   * - side pipeline
     - 256 x 576
     - 3 x ``fakeram7_256x256``
   * - side words of the result store
     - 9 x 256 x 64
     - 9 x ``fakeram_256x64``
   * - side playback and spy
     - 4 x 256 x 64
     - 4 x ``fakeram_256x64``

The side lanes and the local list buffer take the listed macros in the side
aligner's synthesis and layout (Implementation, section Side aligner).

Units
-----

.. include:: units/control.rst
.. include:: units/link_rx.rst
.. include:: units/link_align.rst
.. include:: units/tower_map.rst
.. include:: units/strip_map.rst
.. include:: units/pileup.rst
.. include:: units/sum_engine.rst
.. include:: units/shape.rst
.. include:: units/decision.rst
.. include:: units/object_sel.rst
.. include:: units/jet.rst
.. include:: units/energy.rst
.. include:: units/out_format.rst
.. include:: units/side_align.rst
.. include:: units/side_merge.rst
.. include:: units/readout_pipe.rst
.. include:: units/derand.rst
