Sum engine
----------

The sum engine (``bcp_sum_engine``) forms the window sums of the algorithm of
the *Cluster Processor Chip Specification*, section 3.3.4, for the 128
windows of a crossing. It sweeps the processing image one environment eta
column per cycle and sends one window column of 16 windows per cycle, eight
columns per crossing. A new image can arrive every ten cycles, so the unit
runs back to back with no gap between crossings.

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
     - rows y and y+1 of both layers
     - RoI cores
   * - strip of four
     - rows y to y+3
     - outer ring columns
   * - ring middle
     - rows y and y+3
     - inner ring columns

A RoI core is the sum of two adjacent 2x1x2 sums. A ring is accumulated over
four columns as the sweep passes: outer strip, plus the two middles, plus the
next outer strip, which gives the 12 ring towers exactly without subtracting
the core. Saturation and link-error flags are ORed over four rows per column
and then over the four columns of the window.

Schedule
~~~~~~~~

Cycles are counted from the cycle ``I`` in which ``s_image_valid`` pulses
(``R + 14``). The image must be held for cycles I to I + 9 and is not read
after that. Column x of the environment is called x (0 to 10), and window
column c covers environment columns c to c + 3.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - action
   * - I
     - Column 1 is selected into the column register. Column 0 is read over
       a fixed path of its own and its phi pairs are registered.
   * - I + x - 1
     - Column x (1 to 10) is selected into the column register.
   * - I + x
     - Stage 1: phi pairs, eta pairs, 2x1x2 sums, strips, ring middles and
       four-row flags of column x. While column 1 is in this stage, the
       column 0 strips, 2x1x2 sums and flags are formed from the registered
       pairs.
   * - I + x + 1
     - Ring accumulation and output stage of window column x - 3, and the
       RoI cores of window column x - 2.
   * - I + 5 + c
     - Window column c is on the outputs with ``m_valid`` and ``m_col``.

The pipeline depth is five cycles from the image to window column 0, and
column c leaves in cycle ``R + 19 + c``. The swept read covers ten columns in
ten cycles, so the fixed column 0 path is what lets the sweep finish while
the image is still held. Each stage has at most one add of up to 14 bits, or
two adds of up to 12 bits.

The RoI cores of columns c - 1 and c are the ones sent as ``m_roi_next`` one
and two cycles earlier. They are kept in two registers that shift every
cycle. Before column 0 the two idle cycles of the sweep form the cores of
window columns -1 and 0.

Outputs
~~~~~~~

Bit layouts are those of the internal buses. Bunch number, sequence number,
token and zeroed-link mask are captured with the image and are held on the
outputs for all eight columns of the crossing. Outside the eight column
cycles the data outputs carry whatever the pipeline holds and must be
ignored.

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
directly from the specification. Images include random towers, small and
near-saturated values, all towers at 1023, empty images, flat plateaus,
blocks of equal towers across group boundaries, the diagonal case with em
towers of 50 at (5,3), (4,4) and (6,2), single towers of 1023 in the core and
in the isolation ring, hot towers on the environment border, and random link
error flags. Runs use back-to-back images, irregular gaps and a reset in the
middle of a sweep, and the image is replaced with random data once its ten
cycles are over. The ``random_start_state`` run gives every register of
the unit a random value before reset under the simulator. Verilator runs it
from its own default start state. The checker ``bcp_sum_engine_sva`` asserts the image
spacing, the column schedule, the RoI shift between columns and stable
crossing tags.
