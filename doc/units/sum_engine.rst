Sum engine
----------

The sum engine (``bcp_sum_engine``) forms the window sums of the algorithm of
the *Cluster Processor Chip Specification*, section 3.3.4, for the 128
windows of a crossing. It sweeps the corrected image of the pile-up unit one
environment eta column per cycle and sends one window column of 16 windows
per cycle, eight columns per crossing. The raw image is swept beside it, and
only the RoI cores of the local-maximum test are formed from it. Every other
sum, the RoI core of the object word and jet included, comes from the
corrected image. A new image can arrive every ten cycles, so the unit runs
back to back with no gap between crossings.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
   * - ``s_image_valid``
     - 1
     - corrected and raw images ready, in ``R + 18``
   * - ``s_image_towers``
     - 4180
     - the corrected image, position pos in bits 10pos+9:10pos
   * - ``s_image_raw``
     - 4180
     - the raw image of the same crossing, in the same layout
   * - ``s_image_link_err``
     - 418
     - link-error flag of position pos in bit pos
   * - ``s_image_bunch``, ``s_image_seq``, ``s_image_token``,
       ``s_image_zeroed``
     -
     - bunch number, sequence number, token and zeroed links of the crossing
   * - ``m_valid``, ``m_col``
     - 1, 3
     - window column ``m_col`` is on the outputs, column c in ``R + 23 + c``
   * - ``m_em_pairs``
     - 704
     - em pairs, window p, pair q in bits 44p+11q+10:44p+11q
   * - ``m_had_core``
     - 192
     - hadronic core, window p in bits 12p+11:12p
   * - ``m_em_ring``, ``m_had_ring``
     - 224
     - em and hadronic rings, window p in bits 14p+13:14p
   * - ``m_roi_prev``, ``m_roi_cur``, ``m_roi_next``
     - 252
     - raw RoI cores ``rroi`` of window (p', c-1), (p', c) or (p', c+1) for
       p' = -1 to 16 at r = p' + 1, bits 14r+13:14r, for the local-maximum
       test
   * - ``m_roi_core``
     - 224
     - corrected RoI cores ``roi``, window p in bits 14p+13:14p
   * - ``m_sat``, ``m_link_err``
     - 16
     - saturation and link-error flags, window p in bit p
   * - ``m_bunch``, ``m_seq``, ``m_token``, ``m_zeroed``
     -
     - the tags of the image, for all eight columns

Partial sums are formed once per crossing as the sweep passes and are held in
a sliding window of registers, so no sum is recomputed for a window. For each
environment column and layer the sweep forms:

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - partial sum
     - towers
     - used for
   * - phi pair
     - rows y and y+1
     - em pairs 0 and 1, hadronic core
   * - eta pair (em only)
     - row y of this column and the previous one
     - em pairs 2 and 3
   * - 2x1x2 sum
     - rows y and y+1 of both layers, in each image
     - RoI cores
   * - strip of four
     - rows y to y+3
     - outer ring columns
   * - ring middle
     - rows y and y+3
     - inner ring columns

A RoI core is the sum of two adjacent 2x1x2 sums. The raw 2x1x2 sums are
formed for every row, because the local-maximum test also reads the neighbor
windows p' = -1 and 16, and the corrected ones for the 16 window rows only.
The raw image needs no pairs of its own. The two towers of a raw row are
added over the layers, and two adjacent row sums give the 2x1x2 sum. A ring
is accumulated over four columns as the sweep passes: outer strip, plus the
two middles, plus the next outer strip, which gives the 12 ring towers
exactly without subtracting the core. Saturation and link-error flags are ORed over four rows per column
and then over the four columns of the window.

Schedule
~~~~~~~~

Cycles are counted from the cycle ``I`` in which ``s_image_valid`` pulses
(``R + 18``). Both images must be held for cycles I to I + 9 and are not read
after that. Column x of the environment is called x (0 to 10), and window
column c covers environment columns c to c + 3.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - action
   * - I
     - Column 1 of both images is selected into the column registers.
       Column 0 is read over a fixed path of its own, and its phi pairs and
       the raw row sums over both layers are registered.
   * - I + x - 1
     - Column x (1 to 10) of both images is selected into the column
       registers.
   * - I + x
     - Stage 1: phi pairs, eta pairs, corrected and raw 2x1x2 sums, strips,
       ring middles and four-row flags of column x. While column 1 is in this
       stage, the column 0 strips, raw 2x1x2 sums and flags are formed from
       the registered pairs and row sums. Column 0 needs no corrected 2x1x2
       sums, because no window core contains it.
   * - I + x + 1
     - Ring accumulation and output stage of window column x - 3 with its
       corrected RoI cores, and the raw RoI cores of window column x - 2.
   * - I + 5 + c
     - Window column c is on the outputs with ``m_valid`` and ``m_col``.

The pipeline depth is five cycles from the image to window column 0, and
column c leaves in cycle ``R + 23 + c``. The swept read covers ten columns in
ten cycles, so the fixed column 0 path is what lets the sweep finish while
the image is still held. Each stage has at most one add of up to 14 bits, or
two adds of up to 12 bits. The synthesis script of ``make synth``, run by
hand on ``bcp_sum_engine`` alone, gives 27,525 cells, 8,153 of them
registers, and meets 400.8 MHz with 1,084 ps to spare by the synthesis
estimate. The same run on the unit before the raw image was added gives
21,566 cells, 6,780 registers and 1,104 ps. The latest path still runs from
the column register into stage 1. No make target synthesizes the unit alone.

The raw RoI cores of columns c - 1 and c are the ones sent as
``m_roi_next`` one and two cycles earlier. They are kept in two registers
that shift every cycle. Before column 0 the two idle cycles of the sweep form
the cores of window columns -1 and 0. The corrected cores of window column c
are added in its output stage from the corrected 2x1x2 sums of its two core
columns, which are delayed by one and two columns for this, so
``m_roi_core`` needs no shift registers of its own.

Outputs
~~~~~~~

Bit layouts are those of the internal buses and the table above. Bunch
number, sequence number, token and zeroed-link mask are captured with the
image and are held on the outputs for all eight columns of the crossing.
Outside the eight column cycles the data outputs carry whatever the pipeline
holds and must be ignored.

Reset and errors
~~~~~~~~~~~~~~~~

Reset clears the column select, the valid tags and the crossing tags. Data
registers are not reset because they are always written before a valid column
reads them. An image that arrives less than ten cycles after the previous one
restarts the sweep, and the columns of the earlier image that are still in
flight are corrupted. This breaks the schedule of the design, and the checker
flags it.

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/sum_engine`` drives images and compares every output
bit of every column, and its cycle, with a model that sums each window
directly from the specification, the raw RoI cores from the raw image and
everything else from the corrected one. Each image kind is drawn as the raw
image and corrected by the subtraction rule of the interface specification,
section Pile-up subtraction, with a random estimate per ring: none, one
estimate for every ring, or a different one per ring, mostly below 48 and at
times up to 1023. A raw and corrected mix-up therefore changes the cores, and
a run fails unless some checked column has corrected cores that differ from
its raw ones. Images include random towers, small and near-saturated values,
all towers at 1023, empty images, flat plateaus, blocks of equal towers
across group boundaries, the diagonal case with em towers of 50 at (5,3),
(4,4) and (6,2), single towers of 1023 in the core and in the isolation ring,
hot towers on the environment border, and random link error flags. Runs use
back-to-back images, irregular gaps and a reset in the middle of a sweep, and
both images are replaced with random data once their ten cycles are over.
The ``random_start_state`` run gives every register of the unit a random
value before reset under the simulator. Verilator runs it from its own
default start state. The checker ``bcp_sum_engine_sva`` asserts the image
spacing, the column schedule, the raw RoI shift between columns and stable
crossing tags. It also asserts that no corrected core exceeds the raw core of
the same window, which holds because the subtraction never raises a tower,
and that equal images give equal cores in all eight columns.
