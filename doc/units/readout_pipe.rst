Readout pipeline
----------------

The readout pipeline keeps the last 256 released crossings and copies the
slices of each accept into the derandomizer. It holds pipeline
memories of 256 rows, each a one-port ``bcp_ram_1p``: one of 640 bits for
each tower link, one of 640 bits for the results and one of 384 bits for the
jets. Ten more of 640 bits, one per strip link, hold the strip rows, and one
of 576 bits holds the side rows, so there are 25 memories. A crossing is written at row ``seq mod 256`` and slices are read by
crossing, so a distance in rows is a distance in crossings.

With the ASAP7 macros each 640-bit memory and the side memory take three
``fakeram7_256x256`` and the jet memory two, 74 macros in all.

Row writes
~~~~~~~~~~

The aligned words of a release are collected in a staging register (the
header, the 48 towers and the CRC of every link, with the status byte from
word 9). The twelve tower rows are written together in the cycle of the
mapper's row record (R + 12), which supplies the slot enables of word 0, the
ZEROED bit of the status byte and the map version. The bunch number and
sequence number are taken with word 9. Bits that the row format does not
name (word 0 above the header on the link, bits 63:60 of the tower words,
bits 63:32 of word 9) are dropped. The result row is written in the cycle of
result word 9, from a staging register of words 0 to 8 and the word itself,
at ``s_result_seq mod 256``. The formatter's jet port runs in the cycles of
the result frame, and words 0 to 5 of the jet frame are collected in a staging
register of their own, so the jet row is written in the same cycle and row as
the result row. With the shape codes and the pile-up subtraction the result
frame leaves six cycles later than in release 1.1, so the result and jet rows
are written in R + 49. A row write always wins the memory port, so the
staging registers are never held.

The strip rows are written in the same cycle and row as the tower rows, from
a staging register of the strip words and the strip mapper's row record,
which comes in the cycle of the tower mapper's record (R + 12). The record
supplies the group enables of word 0 bits 31:16 (already cleared for a
disabled link), the ZEROED bits and the map version. The staging register
keeps the header, all 64 bits of strip words 1 to 8, the CRC and bits 6:0 of
the status byte. Word 0 bits 63:32 and word 9 bits 63:60 are written as zero.
A disabled link needs no special case, because the aligner releases zero
words and a status byte of 0 for it and the mapper clears its enables.

The side row is written in the cycle of side word 9 (S + 25), at
``s_side_seq mod 256``, from a staging register of words 0 to 8 in
``bcp_readout_pipe_side``. Word 9 is
not kept. The word index of the side frame is 1 after the start-of-frame
word and returns to 0 with word 9, and only a start-of-frame word moves it
from 0. A side word that comes outside a frame (before the first
start-of-frame after reset, or after word 9 and before the next
start-of-frame) is therefore neither staged nor written. The side merge
never sends such words, but the side row does not depend on it. The side
frame comes from the side merge, which sends side frames in increasing
crossing order and none for a skipped or dropped crossing, so the side rows
are written in that order and the gap rule below marks the rows of the
missing crossings empty. The bound checker asserts the order, because a
write of an older crossing would clear the flags of almost every row.

Row validity
~~~~~~~~~~~~

Each of the three copy engines (``bcp_readout_pipe_copy``, one for the
towers, one for the results and jets and one for the side frames) keeps a written flag per row and the sequence number of the last crossing written. One cycle after a
row write, the flag of the new row is set and the flags of every sequence
number skipped since the previous write are cleared. A crossing X is settled
once X or a later crossing has been written, that is when
``(last - X) mod 1024`` is below 512 and at least one row has been written
since reset. A settled crossing whose flag is clear is empty. All flags are
clear after reset, so crossings before the first local crossing read as
empty.

The pipeline keeps the sequence number of the first crossing record after
reset. While the records are less than 256 crossings past it, an accept
whose first slices lie before that crossing marks them as void. Void slices
are ready at once and are sent empty without a read. They cannot wait for the
first row write like other unsettled slices, because their rows are reused
by the crossings just after reset.

Accepts and copies
~~~~~~~~~~~~~~~~~~

The crossing record of cycle P0 + 6 is registered, and a record with the
commit flag copies the six shadow settings to the active ones at the same
edge, so the accept in that record already uses the new settings. The
accept is offered to the derandomizer in P0 + 8 with the active slice
counts. The answer in P0 + 9 gives the event queue slot and whether slices
are wanted (not for truncated or lost accepts).

The slices of an accept are ``first = seq_A - O`` to ``first + N - 1``. Jet
slices use the result offset, so jet slice k is the crossing of result slice
k, and the result engine walks ``max(Nr, Nj)`` slices of each accept. Each
record of the engine carries the slice count of each of its lanes (result and
jet), and a walked slice is read from the memory of every lane whose count it
is below.
Because rows are written in sequence order, the settled slices are a prefix
of that range. The prefix goes into a queue of eight ready records and the
rest into a deferred queue of 64 records, one record each. Every cycle
without a row write, the engine copies one slice. Among the ready records it
takes the next slice of the record whose next slice has the oldest crossing,
and of the older record when two are at the same crossing. When no record is
ready, it takes the next slice of the oldest deferred record once its
crossing is settled. A copy reads the row of all memories of a
group in one cycle (one whole tower slice of twelve links, one strip slice of
ten links, or the result and jet rows of one crossing) and presents it on
``m_tcopy_*``, ``m_scopy_*``, or ``m_rcopy_*`` and ``m_jcopy_*``, the next
cycle. A jet copy and a result copy
of the same index therefore leave in the same cycle with the same slot, index
and empty flag, and the copy rate of the result engine is that of a result
engine alone with ``max(Nr, Nj)`` slices. Empty slices are sent without a read
and with the empty flag. The tower and result engines run independently.

The engine drives the enable and address of its memories. Each lane has its
own enable, formed like the shared address from the picked record or the
deferred queue head and the row write.

The ready queue is kept in age order, with the oldest record in entry 0. A
record leaves with its last copy and the records behind it move up, and a new
record is placed behind the others. Each entry holds the crossing of its next
slice and the crossing after it, so the order is found by comparing
registered crossings without an adder. The pick is made a cycle ahead and
registered. In each cycle the engine orders the records once as this cycle's
copy leaves them and once as they stand, and the row valid, which arrives
late, chooses between the two picks. A record pushed in one cycle can be
picked for the cycle after next, so the first copy of an accept is read in
P0 + 11 and leaves in P0 + 12.

*Tower and strip slices.* The tower engine walks ``max(Nt, Nf)`` crossings
of each accept, oldest first. For each crossing it copies the tower slice
when the index is below Nt and then the strip slice when it is below Nf, in
two copy cycles, on ``m_tcopy_*`` and ``m_scopy_*``. Each ready record and
the deferred queue head keep a phase bit beside the slice index for this, and
only the memories of the lane being
copied are enabled. A tower copy and a strip copy therefore never leave in
the same cycle, which the derandomizer needs because both are written into
the tower store. The strip copy carries the slot, index and empty flag of its
crossing and the ten strip rows (strip link j in bits 640j+639:640j).

*Copy order.* The row of crossing X is rewritten by the row write of
crossing X + 256, so the slice of the oldest crossing is the one whose row is
reused first, and the ready order is earliest deadline first. Slice k of an
accept in crossing A at tower offset 255 is crossing A - 255 + k, and its row
is rewritten in R(A + 1 + k) + 12. A crossing is at least ten cycles long and
releases are at least ten cycles apart, so that write comes at least
L + 16 + 10k cycles after the accept's record in P0(A) + 6. A crossing ended
by a timing resync whose strobe comes in phase 7 is seven cycles long, which
gives L + 13 + 10k (21 cycles for slice 0 at L = 8).

Every copy takes one cycle, is ready from a known cycle and has a known last
cycle, so the earliest-deadline order meets every deadline whenever any order
does. The tower store bounds the load. For a row write in cycle w that
rewrites crossing X, the copies due are those of crossings up to X, which
belong to accepts in crossings up to X + 255 whose records are at least
L + 13 cycles before w, and the kept accepts together hold at most 64 tower
store entries. The tightest case is six accepts at Nt = Nf = 5 in
consecutive seven-cycle crossings from cycle 0, whose releases the resyncs
cancel, at L = 8. The next row write comes in 62 and rewrites the crossing
of slice 0 of the sixth accept. The 40 copies of that crossing and the older
ones are read in 11 to 50, each later crossing is done at least 14 cycles
before its own row write, and the last of the 60 copies is read in 71.

*Side slices.* Side slice k is the crossing of result slice k, but its row is
written 15 + SIDE_DELAY cycles after the result row, up to 53 crossings
later. A third engine with one lane therefore walks the Nx side slices of
each kept accept, with the written flags and last written crossing of the
side rows alone, its own ready queue of eight records and its own deferred
queue of 64. It takes the result engine's first crossing and void count.
An accept with Nx = 0 pushes no record. Copies leave on ``m_xcopy_*`` and
may come in any cycle, beside the copies of the other two engines. The
deferred queue holds at most one record per kept accept, so the 64 entries
of the event queue bound it.

Ready slices go before deferred ones. The deferred queue cannot block a slice
near its overwrite, because a deferred slice was not settled when it was
queued and its row is reused only 256 crossings later. Slices before the
first local crossing are void and never deferred, as described under Row
validity.

Interface to the derandomizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - signal
     - cycle
     - meaning
   * - ``acc_valid``, ``acc_event``, ``acc_bunch``, ``acc_ntower``,
       ``acc_nstrip``, ``acc_nresult``, ``acc_njet``, ``acc_nside``
     - P0 + 8
     - accept with its event number, bunch number and active slice counts
   * - ``acc_resp_valid``, ``acc_resp_slot``, ``acc_resp_keep``
     - P0 + 9
     - event queue slot, and keep when the slices are to be copied
   * - ``tcopy_valid``, ``tcopy_slot``, ``tcopy_index``, ``tcopy_empty``, ``tcopy_data``
     - any
     - tower slice ``tcopy_index`` of the event in ``tcopy_slot``, twelve tower rows
   * - ``rcopy_valid``, ``rcopy_slot``, ``rcopy_index``, ``rcopy_empty``, ``rcopy_data``
     - any
     - result slice, one result row
   * - ``jcopy_valid``, ``jcopy_slot``, ``jcopy_index``, ``jcopy_empty``, ``jcopy_data``
     - any
     - jet slice, one jet row (word w in bits 64w+63:64w)
   * - ``scopy_valid``, ``scopy_slot``, ``scopy_index``, ``scopy_empty``, ``scopy_data``
     - any
     - strip slice ``scopy_index`` of the event in ``scopy_slot``, ten strip
       rows
   * - ``xcopy_valid``, ``xcopy_slot``, ``xcopy_index``, ``xcopy_empty``, ``xcopy_data``
     - any
     - side slice, one side row (word w in bits 64w+63:64w)
   * - ``cfg_ntower_active`` and the other nine counts
     - any
     - active and shadow slice counts of towers, strips, results, jets and
       side frames, for the busy rule

Every kept accept receives exactly Nt tower copies, Nf strip copies, Nr
result copies, Nj jet copies and Nx side copies. The derandomizer accepts a copy of each
kind in every cycle.

*Strip burst.* The tower engine copies up to ten slices per accept. A
crossing of ten cycles has at least nine copy cycles, but a crossing ended by
a timing resync has as few as seven, or six with a row write. The engine
therefore falls behind while accepts with Nt + Nf above the copy cycles of
their crossings come in a row, and the tower store bounds that burst: at
most 64 entries are reserved, so at most six accepts at Nt = Nf = 5 are kept
in a row. The copy order above keeps every slice of such a burst ahead of its
overwrite. The bound checker asserts that no slice is read after its row was
rewritten, and the unit runs ``strips_every_255``, ``strip_resync_255`` and
``strip_resync_random`` show it with a model of the tower store or with
every accept kept. A top-level run with an accept on every crossing at
Nt = Nf = 5 and tower offset 255 must show it as well.

The side frame enters on ``s_side_data``, ``s_side_valid``, ``s_side_sof``
and ``s_side_seq``, taken from the side merge's ``m_side_*`` as the result
frame is taken from ``m_result_*``. ``m_cfg_side_too_many`` is high while
the shadow SIDE_SLICES is above the shadow RESULT_SLICES, and control
refuses ARM while it is high.

Registers and reset
~~~~~~~~~~~~~~~~~~~

TOWER_OFFSET, RESULT_OFFSET, TOWER_SLICES, RESULT_SLICES, JET_SLICES,
FINE_SLICES and SIDE_SLICES are the seven shadows. PIPE_STATUS shows the
active copies of the first six (the strip slice count in bits 30:28) and
SIDE_PIPE_STATUS the active side slice count in bits 2:0. A tower or result
slice-count write whose 32-bit value is not 1 to 5 is refused, as is a
JET_SLICES, FINE_SLICES or SIDE_SLICES write whose value is not 0 to 5, and an offset write keeps bits 7:0. The
refusal of shadow writes while a commit is pending is made by the control
unit. Register
answers come one cycle after the request. Reset clears the written flags,
both queues, the first crossing and the settings. Memory contents are not cleared and are read
only for settled crossings with their flag set.

Verification
~~~~~~~~~~~~

The pipeline has a testbench of its own (``dv/unit/readout_pipe``). It plays
the crossing records, the aligned tower and strip words, both row records and
the result and jet frames of released crossings, with random contents in
every bit, including those the rows drop. The records, words and row records
follow the internal schedule, but the frames start in R + 34, the cycle of
release 1.1. The unit therefore writes the result and jet rows in R + 43 in
this bench, six cycles earlier than in the block, and only the top-level
readout runs have them written in R + 49. About one strip link in four is
disabled in each crossing, with zero words, a status byte of 0 and no
group-enable bits. Its model holds the expected tower, strip, result and jet
rows by crossing, built from the row formats of the interface specification,
and marks skipped crossings and crossings before the first release as empty. The bench answers every accept in the next cycle
with a free queue slot, keeping about nine in ten. Every copy is checked
against the model: the slot must wait for it, the index must be below the
count of its kind and not yet copied, and the empty flag and data must match
the slice's crossing. A tower copy and a strip copy in one cycle fail the
run. A run ends only when every kept accept has all its copies, and the
copies of each kind must then add up to the counts of the kept accepts. Each
accept is checked for its cycle, event number, bunch number and active
counts, and the active counts are checked in every cycle against the last
commit. The registers are checked at reset, for refused and accepted
JET_SLICES, FINE_SLICES and SIDE_SLICES values (6, 7, 8 and values with high
bits set are refused), for ``m_cfg_side_too_many`` against RESULT_SLICES
values of 1, 4 and 5, and in PIPE_STATUS and SIDE_PIPE_STATUS at the end.

Every run also plays a side frame for each released crossing, with word 0
in R + 55 + SIDE_DELAY relative to the release (15 + SIDE_DELAY cycles after
result word 0, as in the block, counted from the bench's earlier result
frame). Its words come from a generator of their own, so the runs without
side slices draw the same stimulus as before. When SIDE_DELAY changes, a
queued side frame that would start less than ten cycles before the new one
is dropped, which is the rule of a SIDE_DELAY change, and a crossing
cancelled by a timing resync has no side frame. The model holds the side
rows by crossing from the cycle of word 9. A side copy must be of a
crossing whose side row, or a later one, is written, and a crossing without
a side row is empty. ``+side`` draws the first SIDE_SLICES from 1 to
RESULT_SLICES and later ones from 0, ``+side_delay`` sets SIDE_DELAY, ``+side_delay_percent``
changes it at that rate of crossings, and ``+side_extremes`` switches it
between 0 and 511. ``+side_stray`` drives a stray side word, valid without
start-of-frame and with random data and sequence number, in about half of
the cycles outside a side frame. The model takes no side row from them. The
run fails unless ten or more stray words come before the first side frame
and sixteen or more between two side frames, which is more than one frame
and more than the range of a four-bit word index.

With ``+tower_store`` the bench keeps an accept only when the 64-entry tower
store has Nt + Nf free entries. Events then leave in order once their slices
are in, taking one cycle per word of the shortest event the format allows
(five words per tower or strip slice), and their entries are free for
accepts decided after the trailer. This is the fastest the derandomizer can
free entries, so it is the hardest case for the copy engine.

The bench can end crossings with timing resyncs whose strobes come in phase
7, 8 or 9. Such a crossing still has its record, and every release that has
not started by the strobe is cancelled, so its crossing reads as empty. With
``+test=resync_burst`` six crossings in a row are ended in phase 7 every 300
crossings, each with an accept, and no other accepts are made, so every burst
finds the tower store empty. With ``+test=resync`` runs of four to eight
resync-ended crossings start at random, mostly in phase 7, with an accept on
each and few accepts between them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - stimulus
   * - ``release_gap_1`` to ``_3``
     - release latency changes that skip crossings, at random offsets, at
       tower offset 255 and at offsets 0 with five slices
   * - ``deferred_l255``
     - latency 255 with offsets 2 and five slices, so every result slice is
       deferred
   * - ``every_offset_0``, ``every_offset_255``
     - an accept on every crossing with five tower and result slices and no
       strip slices, at offsets 0 (latency 255) and 255 (latency 8)
   * - ``jets_random``, ``jets_none``
     - random settings, and no jet slices
   * - ``jets_past_result``, ``jets_every``
     - five jet slices with one or two result slices, so the result engine
       walks past the result count, with skipped crossings and with an accept
       on every crossing
   * - ``commit_1``, ``commit_2``
     - new shadow settings and a commit every 23 crossings
   * - ``reset_1``, ``reset_2``
     - reset in mid-run, after which rows written before it read as empty
   * - ``strips_random_1``, ``_2``
     - random strip settings, the second with five strip slices, skipped
       crossings and half the strip links disabled
   * - ``strips_none``
     - FINE_SLICES 0 with five tower slices, so no strip copy may appear
   * - ``strips_every_255``, ``strips_every_0``
     - an accept on every crossing at Nt = Nf = 5 with the tower store model,
       at tower offset 255 (latency 8) and 0 (latency 255)
   * - ``strips_wrap``
     - latency 255, tower offset 2 and five strip slices, so strip slices are
       deferred and some accepts have strip rows on both sides of row 255
   * - ``strips_commit_1``, ``_2``
     - new TOWER_SLICES and FINE_SLICES and a commit every five and four
       crossings, with an accept on every commit target crossing
   * - ``strips_reset``
     - reset in mid-run with five strip slices
   * - ``strip_resync_255``
     - bursts of six seven-cycle crossings with cancelled releases, an
       accept on each at Nt = Nf = 5, tower offset 255 and latency 8, all
       kept
   * - ``strip_resync_random``
     - random runs of crossings shortened to seven to nine cycles by timing
       resyncs, with the same settings and the tower store model
   * - ``side_random``
     - random settings with side slices, SIDE_DELAY 0
   * - ``side_ready_d0``, ``side_deferred_d0``
     - an accept on every crossing with Nr = Nx = 5 at SIDE_DELAY 0, at
       result offset 20, where the side rows are written before the accept,
       and at offset 0, where every side slice is deferred
   * - ``side_deferred_d511``
     - the same at SIDE_DELAY 511 and offset 0. It fails unless a side slice
       is deferred and a side row is written 50 or more crossings after the
       tower row of its crossing.
   * - ``side_drops``, ``side_delays_random``
     - SIDE_DELAY switched between 0 and 511, or to random values, about
       every 20 or 10 crossings. They fail unless dropped side frames are
       copied as empty side slices.
   * - ``side_wrap``
     - latency 255, result offset 2, five side slices at SIDE_DELAY 511, with
       side slices across row 255
   * - ``side_commit``, ``side_gaps``, ``side_reset``
     - commits with new SIDE_SLICES, release gaps with SIDE_DELAY changes,
       and reset in mid-run with deferred side slices
   * - ``side_stray``, ``side_stray_reset``
     - stray side words outside the frames, with release gaps, and with a
       reset in mid-run at SIDE_DELAY 300

The runs pass under the simulator and under Verilator
(``make unit U=readout_pipe``). The derandomizer bench runs the pipeline
together with the derandomizer as well.

The bound checker asserts that no slice queue overruns, that a slice is read
only when settled and less than 256 crossings old (void slices are never
read), that row writes are at least ten cycles apart, that the strip row
record comes with the tower row record and that the jet port runs in the
cycles of the result frame. It also keeps the counts of every kept accept by
slot and asserts that each copy is wanted and new, that a slot is reused
only after all copies of its accept were sent, that a jet copy and a result
copy leave together with the same slot, index and empty flag, and that the
result engine sends a result or jet copy exactly when the index is below
that kind's count. For the tower engine it asserts that a tower copy and a
strip copy never leave in the same cycle and that each tower copy k comes
after the strip copies below k, and each strip copy k after the tower copies
up to k. It asserts that side rows are written at least ten cycles apart and
in increasing crossing order, that a side row is written exactly with word 9
of a side frame, counted by the checker from the start-of-frame, that
accepts carry the active side count and that every side copy is wanted and
new. A copy of the RTL with deliberate bugs, whose side engine took each
side row for the crossing three after its own, failed ``side_deferred_d511``
under the simulator with side copies made before their side rows. A copy
whose side capture counted every side word from reset failed ``side_stray``
under the simulator, with side rows written from stray words and side copies
that did not match the model.

In each engine the checker asserts that no row is read after the row write of
a crossing 256 or more crossings later, counting from the write itself rather
than from the written flags. It asserts that at most one ready record is
picked, that a ready copy takes the oldest crossing among the records
present a cycle earlier (the older record on a tie), that a deferred copy is
made only when no record is ready and that a cycle without a row write is
never left idle while such a record waits.
