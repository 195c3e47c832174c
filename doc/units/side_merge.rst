Side merge
----------

The side merge (``bcp_side_merge``) builds the side frame of every side
release. It takes the lane words of both side inputs from the side aligner
as they arrive, together with the chip's own list of the crossing, and sends
the eight first objects of the used lists in the side order, with the summed
multiplicities and the flags of the side frame. Word 0 leaves in cycle
``S + 16`` for every release and setting, and the port is never stalled.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - port
     - width
     - use
   * - ``s_valid``, ``s_index``
     - 1, 4
     - lane word ``s_index`` of the release, word w in ``S + 2 + w``
   * - ``s_data``
     - 128
     - lane word of input A in bits 63:0, input B in bits 127:64
   * - ``s_used``
     - 2
     - input k used for the crossing, read with index 9
   * - ``s_list_objects``
     - 512
     - own list as side object words, object i in bits 64i+63:64i
   * - ``s_list_mults``, ``s_list_overflow``
     - 48, 1
     - own multiplicities and overflow flag
   * - ``s_list_tree_error``
     - 1
     - the crossing's zeroed-link masks are nonzero
   * - ``s_list_enable``
     - 2
     - SIDE_ENABLE of the crossing's tables
   * - ``s_bunch``, ``s_seq``, ``s_token``
     - 12, 10, 1
     - crossing fields
   * - ``s_delay_change``
     - 1
     - the commit of the token crossing changes SIDE_DELAY
   * - ``m_side_data``, ``m_side_valid``, ``m_side_sof``
     - 64, 1, 1
     - side frame
   * - ``m_side_seq``
     - 10
     - sequence number of the frame on the port, for the side rows
   * - ``side_commit_done``
     - 1
     - pulse with word 9 of the token crossing's frame

Every ``s_list_*`` input, the crossing fields and ``s_delay_change`` must be
held from index 0 to index 9 of the release. The unit reads the own list
with index 0 and index 9 and the other fields with index 9 only.

Ranking
~~~~~~~

The merge has 24 candidates: own object i is candidate i, and word w of
input A or B is candidate 8 + (w - 1) or 16 + (w - 1). The lower candidate
index is the earlier input and position, so it decides a tie on the order key
and no two candidates are equal. The order key of a word is its valid bit,
its key (``tau_et`` when bit 56 is set, ``em_et`` otherwise), its inverted
chip ID and its inverted group index, so the larger key goes first.

Every pair of candidates is compared once. The own keys are stored with
index 0 and the own pairs are compared with index 1. A pair with a lane word
is compared in the cycle in which the later of its two words arrives, the
arriving word straight from ``s_data`` and the earlier one from its stored
key. This gives 276 pair results by the cycle after lane word 8. The
comparisons against one arriving word share their operand, so synthesis can
merge the comparators that see the same pair of operands.

For each candidate the unit counts, per list, the candidates that beat it
(an eight-input count). The rank adds the own count and the counts of the
used lists. The ranks of the candidates of the used lists are then a
permutation of 0 to 8n - 1 for n used lists including the own list. A
candidate is selectable when its list is used and its valid bit is set.
Slot k takes the selectable candidate of rank k with a 24-to-1 AND-OR
select, and is zero when none has that rank. Candidates without their valid
bit rank below every object, and candidates of an unused list are never
selected, whatever their words hold. The selected words are passed with all
64 bits.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - work
   * - S + 2
     - Lane word 0: the overflow, tree error and multiplicity fields of both
       inputs are stored. The own order keys are stored.
   * - S + 3 to S + 10
     - Lane words 1 to 8: each word and its order key are stored, and its
       pairs are compared (own pairs in S + 3).
   * - S + 11
     - Lane word 9 and ``s_used``: beat counts per list, multiplicity sums,
       list overflow, tree error and zeroed flags. The 24 candidate words and
       the crossing fields are copied into a register held for ten cycles.
   * - S + 12
     - Ranks.
   * - S + 13
     - Slot decode (rank equal to k for a selectable candidate) and the
       merge overflow (a selectable candidate of rank 8).
   * - S + 14
     - Slot select, one 24-to-1 AND-OR per slot.
   * - S + 15
     - Header of word 0.
   * - S + 16 to S + 25
     - Words 0 to 9 on ``m_side_*``.

Each stage register is loaded once per release and held until the next
release loads it, at least ten cycles later. The candidate copy is needed
because the lane words of the next release start to overwrite the stored
words in S + 13, before the slot select has read them. With releases ten
cycles apart the frames follow each other with no idle cycle.

Flags and sums
~~~~~~~~~~~~~~

The multiplicity of set k is the own multiplicity plus that of each used
list, saturated at 7. Overflow is set by the own list's overflow flag, by
the overflow bit of a used list, or by the merge overflow. Tree error is set
by ``s_list_tree_error``, by an enabled input that is not used, or by the
tree error bit of a used list. The zeroed flag of input k is
``s_list_enable[k]`` and not ``s_used[k]``.

Frame and CRC
~~~~~~~~~~~~~

The word sequencer and the CRC follow the output formatter. The CRC register
is seeded with word 0 and takes one ``bcp_crc32_d64`` step over each of words
0 to 7 on the port. Word 9 is the step over word 8, inverted, in bits 31:0,
with bits 63:32 zero. ``m_side_data`` is zero between frames and
``m_side_seq`` holds the crossing's sequence number for the ten words.

``side_commit_done`` pulses with word 9 when the crossing carries the token
and ``s_delay_change`` was high with its index 9. The flag is taken as an
input because the side aligner copies SIDE_DELAY at the token crossing's
word 0, after which the shadow and active values no longer differ.

Errors and reset
~~~~~~~~~~~~~~~~

Reset clears the stage valids, the word counter, the output registers and
``side_commit_done``, so the port is idle from the cycle after the first
reset cycle. A release cut by reset sends no frame. The data registers are
not reset. The unit relies on the aligner for whole releases: index 0 to 9
in consecutive cycles and ``s_used`` only for enabled inputs.

Checker
~~~~~~~

``bcp_side_merge_sva`` is bound to the unit.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - rule
   * - ``a_index_order``, ``a_index_range``
     - lane word indices 0 to 9 in consecutive cycles
   * - ``a_used_enabled``
     - ``s_used`` only for an enabled input
   * - ``a_sof_valid``, ``a_sof_between_frames``
     - ``m_side_sof`` only on word 0 of a frame
   * - ``a_word_in_frame``, ``a_frame_complete``
     - valid for exactly ten cycles from ``m_side_sof``
   * - ``a_idle_zero``
     - ``m_side_data`` zero while ``m_side_valid`` is low
   * - ``a_word0_cycle``
     - ``m_side_sof`` exactly five cycles after lane word 9
   * - ``a_seq_stable``
     - ``m_side_seq`` constant within a frame
   * - ``a_done_last_word``
     - ``side_commit_done`` only with word 9
   * - ``a_word9_high_zero``
     - word 9 bits 63:32 zero
   * - ``a_slot_order``, ``a_slot_zero_after``
     - objects in words 1 to 8 by key, chip ID and group index, and zero
       words only after the last object
   * - ``a_ranks_distinct``
     - ranks of the candidates of the used lists distinct and below their
       number

Verification
~~~~~~~~~~~~

The testbench (``dv/unit/side_merge``) drives whole releases with lane word
w in ``S + 2 + w`` and checks every cycle of the port: the expected word,
``sof``, ``m_side_seq`` and ``side_commit_done`` from ``S + 16`` to
``S + 25``, and an idle port with zero data otherwise, so word 0 is checked
in ``S + 16`` on every frame. The reference model collects the valid words of
the own list and of the used lists, sorts them by the side order with an
insertion sort, and forms the sums and flags from the rules of the interface
specification. Its CRC is bit-serial, and at start it must give 0xAF4881B8
for the check frame of the interface specification.

The own list has distinct groups in the object selector's order. Received
lists are sorted or not, have holes (zero or nonzero words without the valid
bit), duplicate words and words equal to an own object, and mix chip IDs
and key bits. Keys are often near 0 or 4095 so that chip ID and group index
decide. Unused lists carry valid words and set flags, which must not show.
Between releases and before index 9 every input that the unit must not read
is random. Releases are back to back or up to ``max_gap`` cycles apart.

Each release is one of these kinds: random; equal keys, chip IDs and group
indices on all three lists, told apart by the other fields, so every slot
shows the input and position rules; no input used (enabled and zeroed, or
disabled); overflow from the own list, input A, input B or the merge alone;
saturated multiplicities; and tree error from the own list, a zeroed input
A or B, or a used list's flag alone. A run fails unless each of these
outcomes occurred, counted from the model, along with frames back to back
and token frames with and without a SIDE_DELAY change.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus
   * - ``random_a``, ``random_c``
     - 2000 and 5000 releases of every kind
   * - ``random_b``
     - gaps of at most one cycle
   * - ``ties``
     - 600 releases with equal keys, a quarter of them with all 24
       candidates valid
   * - ``flags``
     - 1500 releases of the flag, overflow and unused kinds
   * - ``random_init``
     - random initial values of the unit, then reset

All six runs pass under the simulator and under Verilator
(``make unit U=side_merge``).

The port timing is also proved, for any data, usage and flags, under
SymbiYosys (Formal proofs, section Fixed latency): word 0 in S + 16 and
words 1 to 9 after it for every release whose lane words arrive in
S + 2 to S + 11, zero data between frames, and ``side_commit_done`` with
word 9 of exactly the token frames whose ``s_delay_change`` was high.

The lane word assumption of that proof (index 0 to 9 in consecutive cycles,
index 0 only between releases, reset free) is asserted in the same words on
``m_valid`` and ``m_index`` of the side aligner by task ``port`` of
``formal/latency/side_align.sby``, which also proves lane word w in
S + 2 + w of every side release S, so the two proofs give word 0 in S + 16
of every release (``make formal``). The merge proof assumes nothing else of
its inputs. That ``port`` proof assumes side releases at least ten cycles
apart, and that S is S(B) of each crossing is not proved (section
Verification of the side aligner).
