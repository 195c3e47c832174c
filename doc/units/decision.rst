Decision engine
---------------

The decision engine (``bcp_decision``) applies the 16 threshold sets and the
declustering rule of the *Cluster Processor Chip Specification*, section
3.3.4, to one window column per cycle, with the declustering and saturation
rules of the interface specification, and the shape tests of its em sets.
Each window column arrives from the sum engine in cycle ``R + 23 + c``, waits
two cycles in a delay register, and leaves three cycles later, in cycle
``R + 28 + c``. The shape codes of the column arrive from the shape unit in
``R + 27 + c``, the cycle of stage 3. The local-maximum test compares the
RoI cores of the raw image, and every test and reported value uses the sums
of the corrected image, the RoI core of the object included.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
   * - ``s_valid``, ``s_col``
     - 1, 3
     - window column ``s_col`` from the sum engine, column c in
       ``R + 23 + c``
   * - ``s_em_pairs``, ``s_had_core``, ``s_em_ring``, ``s_had_ring``
     - 704, 192, 224, 224
     - corrected window sums, as on the internal buses
   * - ``s_roi_prev``, ``s_roi_cur``, ``s_roi_next``
     - 252
     - raw RoI cores of window columns c - 1, c and c + 1, rows p' = -1 to
       16, for the local-maximum test only
   * - ``s_roi_core``
     - 224
     - corrected RoI core of window p in bits 14p+13:14p, reported in
       ``m_roi``
   * - ``s_sat``, ``s_link_err``
     - 16
     - saturation and link-error flags, window p in bit p
   * - ``s_bunch``, ``s_seq``, ``s_token``, ``s_zeroed``
     -
     - tags of the crossing, with every column
   * - ``s_concentration``, ``s_width``, ``s_had_fraction``
     - 128
     - shape codes of column c in ``R + 27 + c``, window p in bits 8p+7:8p
   * - ``s_strip_sat``, ``s_strip_link_err``, ``s_strip_zeroed``
     - 16, 16, 10
     - strip flags of the same column and the zeroed strip links
   * - ``commit_pending``
     - 1
     - a commit is pending, from control
   * - ``m_valid``, ``m_col``
     - 1, 3
     - decisions of window column ``m_col``, column c in ``R + 28 + c``
   * - ``m_hits``, ``m_tau``
     - 256, 16
     - hit of window p on set k in bit 16p+k, and a hit on a tau-mode set
   * - ``m_em_et``, ``m_tau_et``
     - 192
     - ``em_et`` and ``tau_et``, window p in bits 12p+11:12p
   * - ``m_roi``
     - 224
     - corrected RoI core, window p in bits 14p+13:14p
   * - ``m_local_max``, ``m_sat``, ``m_link_err``
     - 16
     - local maximum, saturation and link error (tower or strip), window p in
       bit p
   * - ``m_bunch``, ``m_seq``, ``m_token``, ``m_zeroed``
     -
     - tags of the crossing, ``m_zeroed`` with the strip links in bits 21:12
   * - ``m_col_bin_shadow``
     - 40
     - shadow COL_BIN c in bits 5c+4:5c
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus slave on ``reg_sel[3]``

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - stage
     - work
   * - 1
     - Largest of em pairs 0 and 1 and of pairs 2 and 3. Rings and hadronic
       core saturated at 1023 for the isolation tests. The eight
       comparisons of the local-maximum test on the raw RoI cores.
   * - 2
     - ``em_et`` as the larger of the two pair maxima. ``tau_et`` as that
       maximum plus the hadronic core, saturated at 4095. Both sums are
       formed in parallel with the comparison that selects between them.
   * - 3
     - For every window and set: cluster test, the isolation tests, the
       shape tests, the saturation override and the local-maximum gate.
       ``m_tau`` is set when a hit falls on a set in tau mode. The window's
       link-error flag is ORed with the shape unit's strip link-error flag.

The corrected RoI core travels beside the sums through the delay and the
three stages and is never compared. The pipeline depth is three cycles after
the two-cycle delay. The delay exists only so that stage 3 meets the shape
codes, and it applies for every setting, so the latency does not depend on
STRIP_ENABLE or SHAPE_ENABLE. An em test with "some pair above the
threshold" is the same as ``em_et`` above it, and the tau test is the same
as ``tau_et`` above it because the saturation at 4095 is monotonic, so one
cluster comparison per window and set is needed for each test.

Shape tests
~~~~~~~~~~~

In stage 3 each window has three comparisons per set against the active row:
concentration code at least the minimum, width and hadronic fraction codes
at most the maxima. A set's em test also requires every comparison whose
SHAPE_ENABLE bit is set, and a window with ``s_strip_sat`` set passes all
three. Tau-mode sets do not look at them. The zeroed strip-link mask from the
shape unit is carried beside the tower links' mask, as bits 21:12 of the
22-bit mask that the unit passes on.

Thresholds
~~~~~~~~~~

The shadow table holds 25 rows, one per eta bin, each with the 16 sets of 66
bits (cluster, em isolation, hadronic isolation, hadronic core and the three
8-bit shape thresholds), 1,056 bits a row. It is placed in ``bcp_ram_1p``
with a depth of 64 so that it maps onto five 64x256 RAM macros. In flops the table would need 26 400 reset flops and a 400-way read
select. A row that has not been written since reset reads as the reset row
(all ones in the cluster and isolation fields, 0 for the minimum
concentration and 255 for the maximum width and hadronic fraction), for a
register read, for the merge of a write and for the pending copy, so the RAM
needs no clearing. A 25-bit written flag per
row gives this.

A register write to THR_A, THR_B or THR_C reads the row in the request cycle
and writes it back merged in the next cycle. The answer comes two cycles after
the request. SET_MODE, SHAPE_ENABLE and COL_BIN are flops and answer after one cycle.
SHAPE_ENABLE has a shadow and an active copy of 48 bits.

The active thresholds are eight rows, one per window column, each holding the
16 sets of that column's eta bin. Row 0 always belongs to the column in stage
3. The rows rotate by one after each column, so eight columns bring them back
for the next crossing and no read select is needed.

Commit
~~~~~~

While ``commit_pending`` is high the eight rows for the shadow COL_BIN
values are read from the shadow table into a pending copy, one row a cycle.
Register accesses take the RAM first. The copy needs eight free RAM cycles.
ARM needs a target at least two crossings ahead and the release latency is at
least eight cycles, so the token reaches the unit more than 30 cycles after
``commit_pending`` rises. The rows of 1,056 bits are still read one a cycle
from the five macros together. When column 0 of the token crossing leaves
the delay register for stage 1 (``s_token`` with ``s_valid`` and ``s_col``
of 0, two cycles after it arrives, in R + 25), the pending rows and the
shadow SET_MODE and SHAPE_ENABLE become active. Column 7 of the earlier
crossing is in stage 3 in R + 24, so its columns have all left stage 3 by
then, so that crossing uses the old thresholds and the token
crossing uses the new ones from its column 0 on. The active COL_BIN values
are held only in the bins of the active rows, so there is no separate active
COL_BIN register.

Registers
~~~~~~~~~

The registers are those of the interface specification. Bits outside the
named fields are ignored on writes and read as zero. A COL_BIN write whose
whole 32-bit value is above 24 is refused. Every write is refused while a
commit is pending, in addition to the refusal in control. Any other address
of the region, including bins 25 to 31, answers with an error.

Reset and errors
~~~~~~~~~~~~~~~~

Reset returns the shadow registers to their reset values through the written
flags, loads the active rows with the reset thresholds and clears SET_MODE,
the valid tags and the commit load. The shadow RAM contents are kept but are
not read before they are written again. If the token arrives before the
pending copy is complete, the commit is not applied. The schedule rules this
out, and the checker flags it.

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/decision`` drives window columns either from images
through the sum model of the sum engine bench or as free sums drawn at and
around the edges of every range (0, 1, 1022 to 1024, 2046, 4092, 12276). With
``+chain`` (the ``chained`` runs) the images go through the sum engine itself,
which then feeds the decision engine on the internal schedule. The images
are raw and corrected pairs from the sum engine bench's generator, and the
free sums draw each window's corrected RoI core at most its raw core and
mostly below it. It checks every output of every column against a model that
applies the tests window by window and set by set, with the local-maximum
test on the raw cores and ``m_roi`` from the corrected ones, and a run fails
unless some checked local maximum has a corrected core that differs from its
raw core. It also checks that no two local maxima lie in each other's 3x3
neighborhood and that the diagonal plateau of raw RoI cores of 100 at windows
(4,3) and (5,2) has its maximum at (5,2) only. Registers are read back after
reset and after every write, including refused COL_BIN values, unlisted
addresses and writes while a commit is pending. Each run makes several commits
with random thresholds, modes and bins (thresholds at 0 and at their maxima
among them). The crossing before the token is checked against the old
thresholds and the token crossing against the new ones, and the run fails if
no token crossing changes its hits. The ``all_bins_modes`` run requires every
eta bin to be active and every set from 8 to 15 to be used in both modes. The
``random_start_state`` run gives every register of the unit a random value
before reset under the simulator. Verilator runs it from its own default start
state. The checker ``bcp_decision_sva`` asserts column sequencing, the
three-cycle framing, the 3x3 separation of local maxima (and so one per 2x2
group), hits only on local maxima, ``m_roi`` equal to ``s_roi_core`` of five
cycles earlier, the pending copy at the token and the register-bus
handshake.

For the shape tests the bench drives the three codes, the strip saturation
and the strip link-error flags of each column beside the sums, in the
``chained`` runs too, so the shape unit is not in this bench. It checks each enabled test with the code equal to its
threshold and one step either side, every combination of SHAPE_ENABLE bits,
strip saturation with failing codes, and sets 8 to 15 in tau mode with
shape tests enabled and failing codes, which must still hit.
