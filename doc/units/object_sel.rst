Object selector
---------------

The object selector (``bcp_object_sel``) reduces the 128 decided windows of a
crossing to at most eight objects, sorted by key, together with the 16 set
multiplicities and the overflow flag. Each 2x2 group of windows yields at
most one object, the region of interest of the *Cluster Processor Chip
Specification*, section 3.3.4.4. The key, the tie rule and the overflow rule
are those of the interface specification.

Selection by rank
~~~~~~~~~~~~~~~~~

Two window columns make a row of eight groups, and rows complete two cycles
apart. The last row completes four cycles before the objects are due, which
leaves no room for a merge of sorted lists after it. The selector therefore
ranks all 32 groups. Every pair of groups is compared exactly once, in the
cycle in which the later of their two rows completes. The new row is compared
with itself (28 comparators) and with each stored row below it (3 x 64
comparators). For each group and each row the selector keeps the number of
groups of that row that beat it. After the last row the four counts of a
group add up to its rank, and output slot k takes the group of rank k.

Group A beats group B when the key of A, with the object flag above it, is
larger, or when the keys are equal and A has the lower group index. A group
without an object has key and word zero, so it ranks below every object. The
order is total, the ranks are a permutation of 0 to 31 and every slot selects
exactly one group. A slot that falls on a group without an object reads as a
zero word. Overflow is set when the group of rank 8 has an object, which is
the case exactly when more than eight groups have objects.

The candidates, the comparisons, the counts, the ranks, the selects and the
overflow test sit in ``bcp_rank_sort``, which is parameterized by key and
word width and is shared with the jet finder. The selector forms each
window's object word, its key and its object flag, and keeps the column
order, the multiplicities and the crossing fields.

A group's candidate is the window of the group that is a local maximum and
hits some set. The decision engine never marks two local maxima in one group,
and hits only local maxima. If that rule were broken the selector would take
the first such window in the order column 2j before column 2j+1, lower phi
first, and the checker would report it.

Pipeline
~~~~~~~~

Window column c arrives in cycle ``R + 28 + c``. Row j consists of columns 2j
and 2j+1 and holds groups 8j to 8j+7.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - work
   * - R + 28 + 2j
     - Object word and key of every window. For each group the window of
       column 2j that has an object is held.
   * - R + 29 + 2j
     - Candidate of each group from the held window and column 2j+1. The
       candidates are stored as row j and compared with rows 0 to j-1 and
       among themselves.
   * - R + 30 + 2j
     - For every group touched by the comparison, the number of groups of
       the other row (or its own row) that beat it, an eight-input count.
   * - R + 37
     - Rank of each group, the sum of its four counts.
   * - R + 38
     - Rank decode, one 32-to-1 AND-OR select per output slot, overflow.
   * - R + 39
     - ``m_valid`` pulses with the objects, multiplicities, overflow, bunch
       number, sequence number, token and zeroed-link mask.

The depth is eleven cycles from column 0, four from column 7. Multiplicities
run beside the ranking. The hits of each set in a column are counted in the
column's own cycle and added in the next cycle to a sum that saturates at 7.
The crossing fields are taken with column 7.

Crossings can follow each other every ten cycles. Column 0 of the next
crossing then arrives in cycle R + 38 and its row 0 overwrites the stored
row 0 at the end of R + 39, after the select has read it. The counts and the
multiplicity sums are rewritten later still.

State, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~

The selector tracks the column order. A crossing is processed only when its
columns arrive as 0 to 7 in order. A column out of order drops the crossing
(no ``m_valid``), and the selector waits for the next column 0. Reset clears
the column order and the pipeline valid bits, so a crossing in flight
produces nothing. The stored rows, counts, ranks and output data are not
reset because each is written before it is read.

Checker
~~~~~~~

``bcp_object_sel_sva`` is bound to the selector.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - rule
   * - ``a_columns_in_order``, ``a_column_zero_first``
     - columns 0 to 7 on consecutive cycles
   * - ``a_crossing_spacing``
     - column 0 at least ten cycles after the previous column 0
   * - ``a_hit_is_local_max``
     - hits only on local maxima
   * - ``a_one_local_max``
     - at most one local maximum in each group
   * - ``a_valid_after_last_column``, ``a_valid_pulse``
     - ``m_valid`` for one cycle, four cycles after column 7
   * - ``a_valid_first``, ``a_unused_zero``
     - objects fill the low slots, unused slots are zero
   * - ``a_sorted``
     - keys non-increasing, equal keys in rising group order (the key is
       rebuilt from the object word and the tau flag of its window)
   * - ``a_distinct_groups``
     - no group reported twice
   * - ``a_object_is_local_max``
     - every object is a local maximum with a hit
   * - ``a_overflow_full``
     - overflow only with eight objects

Verification
~~~~~~~~~~~~

The testbench (``dv/unit/object_sel``) drives decision columns and compares
every crossing with a model written from the interface specification. The
model finds the object of each group, sorts by insertion (larger key first,
equal keys in group order) and counts the hits of each set. Outputs are
checked in exactly the cycle eleven after column 0, and the port must be idle
in every other cycle. The first crossing of every run gives all 32 groups the
same key, so the expected objects are groups 0 to 7 in order with overflow.
Columns are driven back to back or with gaps of up to 30 cycles, with random
data on the inputs while ``s_valid`` is low. A run ends with an error if a
scenario it is meant to reach did not occur.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus
   * - ``mixed_a``, ``mixed_b``, ``mixed_c``
     - every kind below mixed per crossing, 1500 to 3000 crossings
   * - ``ties``
     - keys drawn from four values, so many equal keys across groups
   * - ``dense``
     - all 32 groups with objects, multiplicities far above 7
   * - ``sparse``
     - few objects with one hit each, multiplicities below 7
   * - ``edge``
     - exactly eight or nine objects
   * - ``tau``
     - most objects keyed by ``tau_et``, which differs from ``em_et``
   * - ``reset``
     - reset for one to three cycles at random points in mid-crossing
   * - ``random_init``
     - Verilator's random initial values (``+verilator+rand+reset+2``), then
       reset, with resets in mid-crossing

All ten runs pass under the simulator and under Verilator
(``make unit U=object_sel``). The simulator ignores the Verilator plusarg, so
its ``random_init`` run starts from its default initial values. A run with
the simulator's own random start state is not in the list, because the bench
runner passes no simulator options. Columns out of order are not driven,
because the checker treats them as a broken input contract, so the dropping
of such a crossing is not exercised. Timing at 400.8 MHz has not been measured
for this unit.
