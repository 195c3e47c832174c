Burnisher-CP design
===================

The block is fifteen units on one clock. The real-time path runs from the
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
sends the jet frame in the same cycles as the result frame. The readout path
copies the released tower and strip frames and the result frames into a
256-crossing pipeline and moves accepted slices through the derandomizer to
the readout port.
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
                +---- register bus -------------> derand --> AXI4-Stream readout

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

Register bus
~~~~~~~~~~~~

Control turns AXI4-Lite transfers into single requests on an internal bus.
It drives ``reg_addr`` (the byte address bits 17:2), ``reg_wdata`` and a
one-hot ``reg_sel``, and pulses ``reg_write`` or ``reg_read`` for one cycle.
Address, data and select stay stable until the selected unit answers with a
one-cycle ``reg_ack``, one to eight cycles after the request, together with
``reg_rdata`` and ``reg_err``. The strip mapper takes select bit 8 and the
pile-up unit bit 9. A unit
drives ``reg_rdata`` to zero when it is not acknowledging, so responses merge
by OR. Control answers unmapped regions and refused shadow writes itself, and
a request that gets no answer within 16 cycles ends in SLVERR. Playback and
spy answer on an eleventh select inside control and never appear on this bus.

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
``commit_done`` with word 9 of that crossing's result frame.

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
.. include:: units/readout_pipe.rst
.. include:: units/derand.rst
