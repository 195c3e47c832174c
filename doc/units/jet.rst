Jet finder
----------

The jet finder (``bcp_jet``) forms the jet ET of every window, tests it
against the eight jet sets and reduces the 128 windows of a crossing to at
most eight jets, one per 2x2 group, sorted by jet ET, together with the
jet set multiplicities and the jet overflow flag. The jet ET, the tests, the
key and the tie rule are those of the interface specification. Window column
c arrives from the sum engine in cycle ``R + 23 + c`` and is delayed two
cycles, to ``R + 25 + c``, to stay in step with the decision engine, which
tests each column with its shape codes. Its local maxima arrive from the
decision engine in ``R + 28 + c``, and the jets leave in ``R + 39``, the
cycle of the sorted objects. The unit never stalls.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - width
     - use
   * - ``s_sums_valid``, ``s_sums_col``
     - 1, 3
     - window column from the sum engine, column c in ``R + 23 + c``
   * - ``s_em_ring``, ``s_had_ring``
     - 224
     - corrected em and hadronic rings, window p in bits 14p+13:14p
   * - ``s_roi_core``
     - 224
     - corrected RoI core, window p in bits 14p+13:14p
   * - ``s_sat``, ``s_link_err``
     - 16
     - saturation and tower link-error flags, window p in bit p
   * - ``s_sums_token``
     - 1
     - the crossing carries the commit token
   * - ``s_dec_valid``, ``s_dec_col``, ``s_local_max``
     - 1, 3, 16
     - local maxima of the column from the decision engine, column c in
       ``R + 28 + c``
   * - ``s_col_bin_shadow``
     - 40
     - shadow COL_BIN c in bits 5c+4:5c, from the decision engine
   * - ``commit_pending``
     - 1
     - a commit is pending, from control
   * - ``m_valid``
     - 1
     - one pulse in ``R + 39``
   * - ``m_jets``, ``m_mults``, ``m_overflow``
     - 256, 24, 1
     - jets, largest first, jet i in bits 32i+31:32i, multiplicity of jet
       set j in bits 3j+2:3j, and the jet overflow flag
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus slave on ``reg_sel[6]``

The jet ET is formed from the corrected RoI core (``m_roi_core`` of the sum
engine) and the two rings that the sum engine already sends, so the unit adds
no partial sums of its own, and a set with its size bit compares the same
corrected core. The local maxima are taken from the decision engine, which
tests the raw cores, and are never recomputed. The ranking of the 32 groups
is ``bcp_rank_sort``, the same module as in the object selector,
with a 15-bit key and a 32-bit jet word, so a group without a jet ranks below
every jet and the overflow flag is the test on the group of rank 8.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - work
   * - R + 25 + c
     - Em ring plus hadronic ring of every window, 15 bits.
   * - R + 26 + c
     - Jet ET as that sum plus the corrected RoI core, exact in 15 bits.
       Column 0 of the token crossing makes the pending thresholds active at
       the end of this cycle.
   * - R + 27 + c
     - For every window and set, the compared sum (jet ET, or the RoI core
       when the size bit is set) greater than the threshold of active row 0,
       or the window saturated. Sort key, 32 767 when saturated.
   * - R + 28 + c
     - Local maxima arrive. Hit bits, jet flag and jet word of every window,
       hit count of each set in the column. For each group the window of
       column 2j that has a jet is held, and column 2j+1 completes the
       candidates of row j, which are compared with the stored rows and
       among themselves.
   * - R + 30 + 2j
     - Number of groups of each row that beat each group of row j.
   * - R + 37
     - Rank of each group.
   * - R + 38
     - One 32-to-1 select per output slot, overflow.
   * - R + 39
     - ``m_valid`` pulses with the jets, multiplicities and overflow.

At the slow corner a stage holds one 14-bit add, one 15-bit add, or one
15-bit compare behind a two-input select, which is why the three-input jet ET
takes two stages. Multiplicities run beside the ranking as in the object
selector: the hits of each set in a column are counted in the column's cycle
and added in the next to a sum that saturates at 7. The column order of the
decisions is tracked as in the object selector, so a crossing whose columns
arrive out of order gives no ``m_valid`` in either unit.

Thresholds
~~~~~~~~~~

The shadow table holds 25 rows, one per eta bin, each with the eight 15-bit
thresholds of that bin, 3000 bits in all. It is kept in flops with
synchronous reset to 0x7FFF. The smallest RAM macro that holds it is 64x256,
of which it would use 25 rows and 120 bits. In flops a write changes one
threshold in one cycle, reset needs no written flags and the table is read
through one 25-to-1 row select of 120 bits in the cycle of the request. That select is shared by register reads and the pending copy.

The active thresholds are eight rows, one per window column, each holding
the eight sets of that column's eta bin. Row 0 always belongs to the column
in the compare stage, and the rows rotate by one after each column, as in the
decision engine. JET_SIZE has a shadow and an active register of eight bits.

Commit
~~~~~~

While ``commit_pending`` is high the row of the bin that
``s_col_bin_shadow`` gives for each column is copied from the shadow table
into a pending copy, one column a cycle. A register read takes the row
select first, so the copy needs eight cycles without a read. The token
reaches the unit more than 30 cycles after ``commit_pending`` rises (see the
decision engine), and a register request needs at least two cycles, so the
copy is complete long before. When column 0 of the token crossing
(``s_sums_token`` with column 0) enters the compare stage, the pending rows
and the shadow JET_SIZE become active. Crossings are at least ten cycles
apart, so the last column of the crossing before has left the compare stage
at ``R + 24`` or earlier, and that crossing uses only the old values while the
token crossing uses only the new ones. The shadow table, JET_SIZE and the
shadow COL_BIN cannot change while the commit is pending, so the copy matches
the values at ARM.

Registers
~~~~~~~~~

The registers are those of the interface specification, in the region at
0x0C000, and every answer comes one cycle after the request.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - offset
     - register
     - decode
   * - 0x000 + 0x80 j + 4 b
     - JET_THR
     - bits 14:0; bins 25 to 31 answer with an error
   * - 0x400
     - JET_SIZE
     - bit j for set j
   * - any other
     -
     - error

Bits outside the fields are ignored on writes and read as zero. Every write
is refused with an error while a commit is pending, in addition to the
refusal in control, and reads are answered as usual.

Reset
~~~~~

Reset returns the shadow thresholds to 0x7FFF and JET_SIZE to 0, loads the
active rows with 0x7FFF and clears the active JET_SIZE, the pipeline valid
bits, the column order and the pending copy count, so a crossing in flight
produces nothing. The pipeline data, the pending rows and the ranking state
are not reset, because each is written before it is read. If the token
arrives before the pending copy is complete, the commit is not applied. The
schedule rules this out, and the checker flags it.

Checker
~~~~~~~

``bcp_jet_sva`` is bound to the jet finder.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - rule
   * - ``a_sums_columns_in_order``, ``a_sums_column_zero_first``,
       ``a_sums_crossing_end``
     - window columns 0 to 7 on consecutive cycles
   * - ``a_decisions_follow_sums``, ``a_no_stray_decision``
     - decisions of column c exactly five cycles after its sums
   * - ``a_jet_et``
     - the jet ET of every window of column c, four cycles after its sums,
       is the corrected RoI core plus the two rings of that column
   * - ``a_one_local_max``
     - at most one local maximum in each group
   * - ``a_commit_loaded``
     - the pending copy is complete when the token crossing reaches the
       compare stage
   * - ``a_valid_after_last_column``, ``a_valid_pulse``
     - ``m_valid`` for one cycle, four cycles after column 7
   * - ``a_used_first``, ``a_unused_zero``
     - jets fill the low slots, unused jets are zero
   * - ``a_jet_is_local_max``
     - every jet is a local maximum, so hits fall on local maxima only
   * - ``a_saturated_et``
     - a saturated jet reports 32 767
   * - ``a_sorted``
     - jet ET non-increasing, equal ET in rising group order
   * - ``a_distinct_groups``
     - no group reported twice
   * - ``a_overflow_full``
     - overflow only with eight jets
   * - ``a_ack_in_time``, ``a_ack_pulse``, ``a_rdata_idle_zero``,
       ``a_err_with_ack``, ``a_write_refused_while_pending``
     - register-bus handshake

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/jet`` drives random images of every kind of the sum
engine bench into the sum engine, which feeds the decision engine, the object
selector and the jet finder on the internal schedule. The images are the raw
and corrected pairs of that bench's generator. A model written from the
interface specification works out the corrected RoI core, rings, jet ET,
saturation and link error of every window from the corrected image alone and
the local maximum from the raw cores, applies the active thresholds and size bits, picks one jet per group,
sorts by insertion and counts the hits of each set. Every crossing is checked
in exactly the cycle 21 after its image, ``m_valid`` must equal the object
selector's in every cycle, and registers are read back after reset and after
writes, including unlisted offsets, stray bits and writes while a commit is
pending. In every cycle, reset included, the acknowledge must be high exactly
when a request was made in the cycle before. Each commit writes random
thresholds and size bits, many of them one below, at or one above a compared
sum of a local maximum of the token crossing, and new COL_BIN values through
the decision engine. The token crossing is drawn again until it has an
unsaturated local maximum with a jet ET above 1, because a crossing without
one (an empty, full or flat image, for example) would give the same jets
under both tables. The crossing before the token is checked against the old
tables and the token crossing against the new ones. A run fails unless it saw
saturated jets, overflow, equal keys, multiplicities at 7, compares at
equality, windows that only the size bit decides, windows whose local
maximum the raw and the corrected cores decide differently, and a token
crossing whose jets change with the commit.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus
   * - ``commits``
     - four commits, crossings back to back
   * - ``gaps``
     - gaps of up to 25 cycles between crossings
   * - ``short_pending``
     - the token crossing ten cycles after ``commit_pending`` rises
   * - ``all_bins``
     - six commits that together make every eta bin active
   * - ``resets``
     - reset at a random point of a crossing before every commit, then the
       reset values read back

All five runs pass under the simulator and under Verilator
(``make unit U=jet``), and their Verilator coverage misses no line or branch
of ``bcp_jet`` or ``bcp_rank_sort``. Lint of ``bcp_jet`` with Verilator
``-Wall`` and with slang is clean. The synthesis script of ``make synth``,
run by hand on ``bcp_jet`` and ``bcp_rank_sort`` alone, gives 43,710 cells,
10,190 of them registers, and meets 400.8 MHz with 214 ps to spare by the
synthesis estimate. The same run on the unit before its RoI input became
``s_roi_core`` gives 43,730 cells and 116 ps, so the corrected core costs
nothing. Its latest path runs from the local-maximum input into the ranking.
No make target synthesizes the unit alone. The layout of the unit is
described in the implementation document, section Jet finder, and was made
on the RTL before the pile-up subtraction.
