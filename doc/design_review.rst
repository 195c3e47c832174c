Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, with only the requirements and the plan in hand. Each worked concrete
cases through the plan (operations that meet on one piece of state, full
queues, errors and resets in mid-operation) and recomputed its budgets. A
second review of the revised plan followed. Every finding below was shown by a
failing case and changed the design. The last column names the test or run
that covers it. Every test named in the sections before the fine em strip
review passes in ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A header bit flip in a CRC-bad frame (100 read as 104) became the
       reference for the next continuity check, so clean frame 101 was
       zeroed, and an aligner judging the raw header held the link behind for
       good.
     - high
     - The receiver keeps an expected bunch number that only CRC-good frames
       can reload, after two mismatches in a row, and tags each frame with it.
       The aligner matches on the tag.
     - ``link_rx`` bench, top-level ``rt_crc_error``
   * - 2
     - A latency commit from 45 to 42 cycles put two releases 7 cycles apart,
       replacing the processing image mid-sweep and overlapping two result
       frames. A strobe out of phase did the same.
     - high
     - The aligner has its own release spacing. A latency change or timing
       resync stops releases, empties the buffers and resumes on the new
       schedule. Skipped crossings get no frame. A stray strobe does not move
       the phase.
     - ``link_align`` bench, top-level ``rt_latency_commit`` and ``rt_strobe``
   * - 3
     - Equal RoI cores of 100 on the (+1, -1) diagonal (em towers of 50 at
       (5,3), (4,4) and (6,2)) vetoed each other when both diagonal corners
       were strict, and the cluster was lost.
     - high
     - Strict against the three dphi = +1 neighbors and (0, +1), at least
       equal against the three dphi = -1 neighbors and (0, -1).
     - ``decision`` bench, top-level ``rt_plateau`` and the local-maximum
       checker
   * - 4
     - Writes were refused only until the token started, but units downstream
       swap tables later, so a threshold write at token + 5 cycles entered
       the commit. The token also rode on whichever crossing came next.
     - high
     - The token rides the target crossing. The commit stays pending, and
       shadow writes are refused, until the token has passed the output
       formatter. A commit copies shadow to active.
     - ``control`` bench, top-level ``rt_commit_edge``
   * - 5
     - With 1 tower slice, 4 free entries and busy threshold 1, a commit
       raising the count to 5 on the crossing of an accept truncated it while
       busy was low.
     - medium
     - While a commit is armed, busy uses the larger of the active and shadow
       slice counts.
     - ``derand`` bench, top-level ``ro_commit_accept``
   * - 6
     - With nine objects, a group with em cluster 700 ranked ninth by RoI core
       and was dropped, though objects rank by cluster ET.
     - medium
     - Objects sort by cluster ET (tau ET for an object that hits a tau-mode
       set), ties to the lower group index.
     - ``object_sel`` bench, top-level ``rt_overflow``
   * - 7
     - A position whose source slot a commit disabled kept its last tower.
     - medium
     - Positions with no source read zero.
     - ``tower_map`` bench, top-level ``rt_map_commit``
   * - 8
     - Raw link frames made an event of 412 words, which needs 129% of the
       readout port at the acceptance load.
     - high
     - Tower slices carry only the towers of the slots enabled in their own
       crossing, packed six to a word, with the enables in the pipeline row.
     - top-level ``ro_acceptance`` reports utilization and truncated fraction
   * - 9
     - Stores of 40 entries held only 8 events at 5 result slices, so 9
       accepts at the minimum spacing truncated.
     - medium
     - Tower store of 64 entries, result store of 256, event queue of 64.
     - ``derand`` bench, top-level ``ro_burst``
   * - 10
     - The mapper's 72-to-1 select per position is about 150,000 cells with
       418-way fan-out of each released bit, and it had one cycle.
     - medium
     - Two register stages, replicated released-word registers, the mapper
       laid out as a unit of its own.
     - ``make synth``: 290,284 cells, worst path +840 ps before buffering
       (Implementation, full-design synthesis)
   * - 11
     - Shadow and active thresholds in flops cost 33,600 flops and a 25-to-1
       select of 672 bits every cycle.
     - medium
     - Eight active rows, one per window column, loaded into a pending copy
       while a commit is armed. The active map is the selector and a 576-bit
       enable vector.
     - ``make synth``: 13,413 um\ :sup:`2` in 60,807 cells

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 12
     - A source that repeats one header (100, 100, 101, 102, 103) leaves the
       tags one behind after the reload. Dropping one older frame per release
       keeps the head one crossing old for ever, so the link stays zeroed
       though its frames are in time.
     - high
     - Any older head empties the buffer, so the next whole frame is compared
       afresh and waits for its own release. The link serves probation.
     - ``link_align`` bench, top-level ``rt_repeat_header``
   * - 13
     - After a release gap, accepts bound to rows read the wrong crossings
       without a flag, and a model that counts rows agrees with the error.
     - high
     - Rows are addressed by the local crossing sequence number. Skipped
       crossings leave empty rows, so a distance in rows is a distance in
       crossings, and empty slices are flagged.
     - ``readout_pipe`` bench, top-level ``ro_release_gap``
   * - 14
     - Arming a target that the aligner has not released yet but the local
       count has passed splits the commit: real-time tables change at once,
       readout settings an orbit later. Cancel could split it the other way.
     - high
     - The target is the first local crossing with that bunch number after
       ARM, and the token is attached from that crossing's record. CANCEL is
       refused from the target crossing until the commit completes.
     - ``control`` bench, top-level ``rt_commit_edge``
   * - 15
     - A skipped target crossing never carries the token, so the commit stays
       pending for an orbit and every shadow write is refused.
     - high
     - The token rides the first crossing released after a skipped target.
     - ``link_align`` bench, top-level ``rt_skipped_target``
   * - 16
     - A commit that moves a position between slots keeps the slice length,
       and a slice does not say which map packed it, so a receiver cannot
       place its towers across an orbit.
     - medium
     - Every pipeline row carries a map version (commits applied, modulo
       256), and every packed tower slice sends it.
     - top-level ``ro_map_version``
   * - 17
     - The fate of an accept in an out-of-phase strobe was open. Read only at
       phase 0 it is lost; read at once, an early strobe gives it the wrong
       bunch number and moves a bunch-counter reset.
     - medium
     - Every strobe acts for the crossing whose phase 0 is nearest, ties at
       phase 5 to the earlier, and the crossing record is made at phase 6
       once that window has closed.
     - ``control`` bench, top-level ``rt_strobe``

Review of busy, commit and timing restarts
------------------------------------------

These findings were worked through the specification and the RTL as concrete
cases. The last column names the runs that check the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 18
     - Three tower slices active, five in the shadow, BUSY_EVENTS 2 and 9
       free tower entries, so busy was low. ARM raised busy, and a source
       that kept to the promise took two more accepts from the target
       crossing on. The first took five entries and the second found four,
       so it was truncated. The specification asked the source to stop at
       once while a commit was armed, which breaks the promise that software
       relies on.
     - high
     - ARM is refused with SLVERR while the stores are short of the margin
       for the larger of the active and shadow counts, judged on the free
       entries of the cycle before the ARM handshake. Busy keeps the larger
       counts until the target crossing, so the promise holds through the
       commit.
     - ``derand`` runs ``commit_1``, ``commit_2``, ``margin_be1``,
       ``margin_be15``; ``control`` run ``arm_margin``; top-level
       ``ro_arm_margin``, ``ro_arm_margin_15``, ``ro_commit_accept``
   * - 19
     - A ``bcr`` with the crossing after bunch 1200 set the local count to 0
       while the receivers tagged frames 1201, 1202 and on. Every head was
       newer than the crossing released, so every link released zeros until
       its buffer overflowed, and after the overflow the next frames were
       still tagged with the old count when the link sources had not taken
       the ``bcr``.
     - high
     - Such a crossing counts a timing error and resyncs every link as a
       LINK_RESYNC would. The receivers relock, tag by header and serve
       probation, and the bound on the first crossing used again is part of
       the specification.
     - ``control`` runs ``bcr_move``, ``bcr_move_b``; top-level
       ``rt_bcr_orbit``, ``rt_bcr_orbit_2``
   * - 20
     - With the resync in the cycle after the record (P0 + 7) and latency 40,
       a link whose frames arrive in the last ten cycles before their release
       relocked on the frame of the crossing before the ``bcr``. That frame
       loaded the expected bunch number with the old count, the next frame
       was tagged with it again, and the head was stuck as in row 19.
     - high
     - The resync waits until no frame of crossing n - 2 can reach the new
       hunt, at P0(n) + max(6, L - 22) as a handshake cycle. The control unit
       follows L from the LATENCY writes it forwards and the commits that
       complete.
     - ``control`` runs ``bcr_move``, ``bcr_move_b`` (latencies 8 to 255);
       top-level ``rt_bcr_orbit`` (latencies 20, 40 and 60)
   * - 21
     - The cycle in which a BUSY_EVENTS write or a commit of new slice counts
       reached ``readout_busy`` was not given, so a testbench had to skip a
       window after each of them.
     - low
     - The effect cycles are stated relative to the write handshake and to
       P0 of the target crossing, and the bound checker recomputes busy and
       the ARM margin in every cycle.
     - ``derand`` bench and every top-level run
   * - 22
     - A ``bcr`` that moves the count between the release of a crossing that
       carries a latency commit and that commit's completion is resynced with
       the old latency, because the control unit learns the new one only at
       completion.
     - low
     - Not fixed at first, because the specification excluded a pending
       commit from the recovery bound. Fixed after release 1.0 (row 43).
     - ``control`` run ``bcr_commit``, top-level ``rt_bcr_commit``

Playback and spy review
-----------------------

The specification of test-pattern playback and spy capture was reviewed
before its RTL was written, by working cases through the text.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - With a delay of 20 cycles the samples of crossings n+1 and n+2 come
       before the slot of crossing n, so a switch decided at one sample and
       made at a later slot is decided again, and the link resyncs three
       times or plays frames after it was disabled.
     - high
     - Each sample belongs to the link's slot of its own crossing, and the
       link switches in that slot when the sample differs from its source.
       A dropped slot discards its sample.
     - top-level ``pb_switch``
   * - 24
     - An enable followed by a disable before the delayed slot left both
       PLAY_ENABLE and PLAY_ACTIVE clear while a switch was pending, so a
       PLAY_DELAY or buffer write could move the slot or meet the frame
       engine on the one-port memory.
     - high
     - PLAY_ACTIVE rises after the sample that decides a switch to playback
       and falls only when the link is back on its port with no such slot
       pending. Accesses are refused while either bit is set.
     - ``control`` bench, top-level ``pb_access``
   * - 25
     - The switch resyncs the receiver, but which release the emptied buffer
       cuts was not stated, so the zeroed crossings around a switch could not
       be predicted.
     - high
     - An emptying reaches the release reads three cycles after the word or
       resync that caused it, as a word does. The switch counts what a
       LINK_RESYNC in the slot cycle counts.
     - top-level ``pb_switch``, ``rt_resync``
   * - 26
     - A delay of 0 to 64 cycles cannot serve a release latency above about
       160 cycles, where every played frame overflows the buffer.
     - medium
     - PLAY_DELAY is 0 to 255, and the text gives the delay that plays a
       chosen skew at any release latency.
     - top-level ``pb_delay``
   * - 27
     - A timing resync in phases 6 to 9 drops a slot, so the played bunch
       numbers skip one and the receiver counts two bunch-number errors.
     - medium
     - Only crossings with a record have slots, and a playing link whose
       slot is dropped is resynced in its next kept slot.
     - top-level ``pb_resync``
   * - 28
     - A spy ARM two cycles before the record of the start bunch started the
       capture now or an orbit later depending on bus timing, and STOP near a
       release stored one crossing more or less.
     - high
     - Transfers to the region act one cycle after the handshake. The start
       crossing, the running window, the count and the done flag are tied to
       the handshake and to the release cycles.
     - ``control`` bench, top-level ``spy_control``
   * - 29
     - A write and a read of the same PLAY_BUF_LO in one cycle would return
       the written value by the general rule, but a low-half write only loads
       the holding register.
     - medium
     - Reads return the stored word, never the holding register, and the
       collision table says so.
     - top-level ``pb_access``
   * - 30
     - STOP with nothing running, a LINK_RESYNC of a playing link, a bcr
       inside the orbit while playing, bits above the link mask, and words
       beyond the last capture had no stated outcome.
     - medium
     - Each outcome is stated in the text or the collision table.
     - top-level ``pb_resync``, ``spy_control``, ``pb_access``
   * - 31
     - Twelve idle links switched to playback were each resynced while
       hunting. The text promised RESTART after every resync, the design gave
       none, and the readout of the crossings around the switch disagreed.
     - low
     - A resync of a receiver that is not locked only restarts its hunt. Its
       buffer was emptied when lock was lost, so nothing is emptied and no
       RESTART follows. The RESTART definition says so.
     - top-level ``pb_switch_restart``

Jet finder and energy sums review
---------------------------------

The plan for the jet finder and the energy sums was reviewed in the same way
before its specification was written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 32
     - The energy unit holds two crossings. Row sums of crossing T-1 are final
       at R+22 and are multiplied until about R+29, while the sweep of token
       crossing T starts at R+24. One copy of the weights when crossing T
       enters the unit gave rows 4 to 15 of crossing T-1 the new weights
       (cos 0 to 1024 turned Ex 0 into 100), and the next sweep overwrote row
       sums still being multiplied.
     - high
     - The token travels down the unit's pipeline and each table is copied
       at the stage that uses it. Row sums are double-buffered, and at least
       four multipliers work on them.
     - top-level ``jet_energy_commit``
   * - 33
     - Three tower slices of 75 words, five result slices, header and trailer
       make 277 words per accept. Five full jet frames added 50 words, 327 of
       the 320 words that the port carries in 400 cycles at 80% ready, so
       legal settings truncated steadily.
     - high
     - A jet slice is words 0 to 5 of the jet frame, 30 words for five
       slices, 307 words per accept or 96% of the port (see row 36).
     - top-level ``ro_acceptance_jets``
   * - 34
     - A row sum of 10,000 read as -6,384 in a 14-bit signed operand, and in
       Verilog-2005 an unsigned row times a signed weight is evaluated
       unsigned, so -1024 became 3,072.
     - low
     - Each product is a signed 15 by 12 multiply of the zero-extended row
       sum.
     - top-level ``jet_energy_weights``
   * - 35
     - If CANCEL could stop a token in flight, the energy unit would hold the
       new bins while the decision engine and the jet finder kept the old
       ones.
     - low
     - CANCEL is refused from the target crossing on, so a token that has
       been attached always completes.
     - top-level ``jet_commit_cancel``

The specification written from that plan was then reviewed by working cases
through its text alone, before any of its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 36
     - A packed tower slice with all 418 positions fed is 75 words, so an
       event at the acceptance load is 277 words (87% of the port at 80%
       ready) and 307 words with five jet slices (96%). A queue model whose
       accept source ignored busy truncated 0.3 to 0.6% of accepts at five
       jet slices and none without them.
     - high
     - Jet slices stay six words. Five jet slices are within the port's
       capacity only with little margin, so busy rises more often, and an
       accept source that keeps accepting after busy can see truncated
       events. Busy still rises before any truncation.
     - top-level ``ro_acceptance_jets`` reports port use and truncations
   * - 37
     - With Nj = 3, a quiet crossing of bunch 0 and a crossing skipped by a
       latency commit gave two jet slices of six zero words, and the header's
       empty flag could not tell which one was empty.
     - low
     - Jet frame word 0 carries 0x1E in bits 63:56, so only an empty jet
       slice is all zero.
     - top-level ``ro_jet_slices``
   * - 38
     - The unit documents still routed 0x0C000 to 0x0EFFF to SLVERR, left
       JET_SLICES out of the shadowed addresses and the commit, and counted
       only Nr result entries, so RTL written from them would have refused
       every jet register and never committed the jet slice count.
     - medium
     - The control, readout pipeline and derandomizer documents follow the
       interface specification.
     - top-level ``jet_registers``, ``ro_jet_slices``
   * - 39
     - A plateau of RoI cores of 5000 at windows (15,3) and (16,3) has its
       maximum at (16,3), outside the core, so the chip reports no jet
       although the text promised one maximum for every plateau.
     - low
     - The text promises one maximum for a plateau inside the core and says
       that one reaching past the core edge is reported by the neighboring
       chip.
     - top-level ``jet_plateau``
   * - 40
     - A CANCEL with handshake at P0(T) + 3 was accepted by one reading
       ("before its target crossing begins" as the record) and refused by
       the other (the crossing begins at P0(T)), with different tables for
       crossing T.
     - medium
     - A CANCEL with handshake up to P0(T) + 5 removes the commit, from
       P0(T) + 6 it is refused.
     - top-level ``jet_commit_cancel``
   * - 41
     - A shadow write in the cycle in which word 9 of the token crossing's
       result frame leaves had no stated outcome.
     - low
     - A shadow write with handshake in that cycle or earlier is refused,
       from the next cycle it is accepted.
     - top-level ``ro_jet_slices``
   * - 42
     - With one result and two jet slices and only the second jet slice's
       crossing skipped, the header's empty flag was 1 by one reading and 0
       by the other.
     - low
     - Empty tower, result and jet slices all set the flag.
     - top-level ``ro_jet_slices``

Findings after release 1.0
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 43
     - The case of row 22 breaks the recovery bound. After a commit from 40
       to 80 cycles whose token crossing x is released in R(x), a ``bcr``
       crossing n with P0(n) + 5 up to 43 cycles later was resynced at
       P0(n) + 18 while the aligner already released at 80, so frames of
       crossings n - 2 and n - 1 presented up to P0(n) + 57 reached the fresh
       hunt and reloaded the old count as in row 20. The control unit's copy
       of the latency followed the commit only at its completion.
     - medium
     - The aligner exports its active release latency and the control unit
       takes D from its value in cycle P0(n) + 4, which the recovery rule
       now names, with the cycle in which a commit's latency becomes active.
     - ``control`` run ``bcr_commit``, top-level ``rt_bcr_commit``
   * - 44
     - At a PLAY_DELAY of 0 a dropped slot is never pending, so a sample that
       saw the enable bit set PLAY_ACTIVE and cleared it in the same cycle,
       with no stated outcome. The design never set the bit there.
     - low
     - The set rule wins, and the bit clears one cycle later.
     - ``control_play`` bench, top-level ``pb_active_resync``
   * - 45
     - A commit raised the latency from 44 to 64, and its token crossing was
       released in P0(n) + 4 of a ``bcr`` crossing n. The recovery took 44,
       the value of that cycle, and resynced at P0(n) + 22, while crossing
       n - 2 was released at 64 in P0(n) + 44. Its frames, presented up to
       P0(n) + 41, reached the fresh hunt, and the links stayed zeroed until
       their buffers overflowed. One fixed cycle gives the latency of
       crossing n - 2 only when no release of a token crossing falls
       between them.
     - medium
     - D follows the latency with which crossing n - 2 is released. From
       P0(n) + 6 on the control unit compares d + 22 with the active latency
       of P0(n) + d - 1 and resyncs at the first d that reaches it, which
       is that latency because a committed value becomes active only after
       a release. When crossing n - 2 or n - 1 is already released in
       P0(n) + 4, D is 6. The recovery bound excludes only a commit carried
       by a crossing from n - 2 to the check.
     - ``control`` run ``bcr_latency``; top-level ``rt_bcr_latency``

Fine em strips and shower shapes review
---------------------------------------

The plan for the fine em strips and the shower-shape tests was reviewed in
the same way before its specification was written. The runs in the last
column are the ones that the specification requires for each fix. Every one
of them passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 46
     - C and H taken from the sum engine, whose column c leaves in
       R + 19 + c, left two cycles for an eight-step division before the
       decision engine tests the column in R + 21 + c, four or five 14-bit
       subtract-and-select steps a stage.
     - high
     - The shape unit forms C and H from the tower image itself and divides
       two steps a stage. Nine stages from the image do not fit column 0, so
       the decision engine's test stage and everything after it move two
       cycles later for every setting: result word 0 in R + 36, latency 31
       cycles.
     - unit bench ``shape`` (column 0 codes on every crossing), top-level
       ``rt_strip_latency``
   * - 47
     - Unconnected strip links never finish probation, so every window
       carried the link-error flag, the masks gained ten bits and a late
       strip link forced the release latency up, with every shape test off.
     - high
     - STRIP_ENABLE, one bit per strip link, reset 0. A disabled strip link
       keeps only its receiver and is out of the release, the masks, the
       flags and the error summary.
     - top-level ``rt_strip_disabled`` (the release's runs unchanged with
       strip links silent or faulty and disabled), ``rt_strip_latency``
       (late enabled strip link), unit bench ``strip_map``
   * - 48
     - A strip slice of words 1 to 8 only showed a CRC-bad, zeroed frame as
       clean data and a missing frame as a quiet crossing.
     - high
     - Strip slices have the tower slice's layout: slice header with the
       empty flag and map version, the link status words, then the enabled
       groups.
     - top-level ``ro_strip_crc`` (a CRC error on an enabled strip link in an
       accepted crossing)
   * - 49
     - Ten strip bits in jet frame word 0 at bits 49 to 58 would overlap the
       0x1E marker in bits 63:56.
     - low
     - The jet frame keeps the twelve tower links' mask, the strip links'
       bits go to result word 9, bits 54:45, and jets never take a strip
       link's flag.
     - top-level ``rt_strip_zeroed``
   * - 50
     - s(0) = s(7) = 510 gives 64 W / E8 = 1 568, which an eight-bit
       divider turns into a code below 255.
     - low
     - W of 4 E8 or more gives 255 before the division, which then needs
       eight steps.
     - unit bench ``shape``, top-level ``rt_shape_width_limit``
   * - 51
     - Profile 0,0,0,100,100,10,0,0 gave codes 243 and 42 and its mirror 255
       and 33, so the tests depended on the eta direction.
     - low
     - Among equal largest strips the larger neighbor sum wins, then the
       lower k, and both profiles give 255 and 33.
     - unit bench ``shape``, top-level ``rt_shape_ties``

Specification review
~~~~~~~~~~~~~~~~~~~~

The specification written from that plan (interface specification and the
unit documents of the strip mapper, the shape unit and the units it moves)
was then reviewed by working concrete cases through its text. The fixes below
were applied to the specification before any of its RTL was written. The
runs in the last column are the ones each fix requires. Every one of them
passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 52
     - The tie rule does not make mirror images give the same codes, as
       section Shower shape claims. Profile 0,0,100,0,100,0,0,10 has tied
       peaks at k = 2 and 4 with neighbor sums 0 and 0, so k* = 2, E8 = 210,
       E3 = 100, W = 650 and the codes are 121 and 198. Its mirror
       10,0,0,100,0,100,0,0 has tied peaks at 3 and 5, again neighbor sums 0
       and 0, so k* = 3, W = 490 and the codes are 121 and 149.
     - medium
     - After the neighbor sum, break a tie by the smaller W and only then by
       the lower k. For tied peaks a < b, W(a) <= W(b) exactly when
       (a + b) E8 >= 2 M1, so the choice needs E8 and M1, not a W per
       candidate. Codes depend only on E8, E3 and W, so they are then equal
       for every profile and its mirror. Both profiles above give k* = 4 and
       3, W = 490, codes 121 and 149, and they belong in the examples. The
       shape unit's stage split of I + c + 3 and I + c + 4 must be rechecked
       for the extra comparison.
     - unit bench ``shape`` (every tie profile and its mirror, equal codes),
       top-level ``rt_shape_ties``
   * - 53
     - The limit statements are one-way only, yet the interface says
       "exactly" and the shape checker asserts that each code is 255 or 0
       exactly in its limit cases. 1,0,0,200,99,0,0,0 has E8 = 300,
       E3 = 299 and concentration floor(256 x 299 / 300) = 255 with
       E3 < E8. 0,0,0,100,3,0,0,34 has E8 = 137, W = 547 = 4 E8 - 1 and
       width floor(64 x 547 / 137) = 255. C = 1, H = 300 gives a hadronic
       fraction of 255 with C > 0. 0,0,0,50,0,0,0,0 has width 0 with
       E8 = 50, and H = 0 with C > 0 gives a hadronic fraction of 0. Each
       fires the checker on a correct design.
     - medium
     - Interface: "The concentration is 255 when E8 = 0 or E3 = E8, and the
       hadronic fraction is 255 when C = 0 and H > 0. The quotients can also
       reach 255 (and the width and hadronic fraction 0) outside these
       cases." Shape checker: assert only limit case implies code
       (concentration 255 for E8 = 0 or E3 = E8, width 0 for E8 = 0 and 255
       for W >= 4 E8, hadronic fraction 0 for C + H = 0 and 255 for C = 0
       with H > 0), and that no quotient path is taken in a limit case.
     - unit bench ``shape`` with the five profiles above
   * - 54
     - An unwritten threshold row reads as all ones (decision engine,
       Thresholds), but THR_C resets to 0x00FFFF00 with a minimum
       concentration of 0. After reset a read of THR_C (0, 0) returns
       0x00FFFFFF. Setting SHAPE_ENABLE (0) to 1 and committing, with no
       THR_C write, loads a minimum concentration of 255, so a window with
       concentration 170 that hits set 0 under the specification fails it.
       The text also still gives 16 800 reset flops for the table, which is
       now 26 400.
     - high
     - An unwritten row reads as the reset row, not all ones: THR_A and
       THR_B fields all ones, minimum concentration 0, maximum width and
       maximum hadronic fraction 255. This value is used by the register
       read, by the merge of a THR_A, THR_B or THR_C write and by the pending
       copy at a commit. Correct the flop count to 26 400.
     - unit bench ``decision`` (reset read of every THR_C, concentration
       test with SHAPE_ENABLE set and THR_C never written), top-level
       ``rt_shape_reset_thresholds``
   * - 55
     - The strip mapper is on register select bit 9, but
       ``BCP_RB_UNITS`` stays 8 and ``BCP_RB_UNITS_ALL`` 9, and the control
       bench and checker declare ``m_reg_sel`` as ``BCP_RB_UNITS`` bits
       wide. A STRIP_GROUP read at 0x06000 has no select line to reach the
       unit.
     - medium
     - Give the strip mapper select 8 and playback (inside control)
       select 9: ``BCP_RB_STRIP_MAP`` 8, ``BCP_RB_PLAY`` 9, ``BCP_RB_UNITS``
       9, ``BCP_RB_UNITS_ALL`` 10, and the same numbers in the control and
       strip mapper documents and the design's register-bus paragraph.
     - unit bench ``control`` (an access to 0x06000 and 0x06400 raises the
       strip mapper select only), top-level ``rt_strip_regs``
   * - 56
     - A STRIP_GROUP write of 0x400 (enable 0, bit 10 set) has two answers:
       "writing a disabled entry is always accepted" and "bits above bit 9
       must be zero", which under the register map's whole-word range check
       means SLVERR.
     - low
     - "A STRIP_GROUP write with any of bits 31:10 set is refused, enabled
       or not. Any other write of a disabled entry is accepted and stores
       its fields as written."
     - unit bench ``strip_map``
   * - 57
     - Rewriting an enabled group with its own position (group 0 written
       0x001 after reset) frees the old position and sets the new one "in
       the same cycle", which is the same selector entry. If the free wins,
       position 0 has no source while group 0 stays enabled, and a later
       write enabling group 5 at position 0 is accepted, so two enabled
       groups feed position 0.
     - low
     - "When the old and new positions are the same, the selector entry is
       set." Add the case to the register access steps.
     - unit bench ``strip_map`` (same-position rewrite, then a second group
       at that position refused)
   * - 58
     - With STRIP_ENABLE, SHAPE_ENABLE and FINE_SLICES at reset, events are
       not always those of interface version 1.1, as the section Disabled
       strip links states. The result and jet rows are written in R + 45
       instead of R + 43. With result offset 0, an event whose tower slices
       have left waits for its result slice, so its trailer leaves in t + 2
       instead of t. An accept B with P0(B) + 7 = t and the tower store
       otherwise full is kept under 1.1 and truncated here. A commit also
       completes two cycles later, so an ARM in those two cycles is refused.
     - low
     - State the equivalence as equal frame contents, and equal event
       contents for the same accept outcomes. Name what moves by two cycles:
       both frames, the result and jet rows, the commit completion, and with
       them the port timing of events that wait for a result or jet slice,
       the free entries and ``readout_busy``. The reference model moves all
       of them.
     - top-level ``rt_strip_disabled`` (compared with the model at the
       moved schedule), and every top-level readout run, whose model writes
       the result row with result word 9
   * - 59
     - The readout interfaces do not carry the strip counts. With
       FINE_SLICES 0 active and 5 in the shadow and Nt = 3, an armed commit
       needs Ng = 8 in the derandomizer's busy rule, but the readout
       pipeline's interface table lists only the tower, result and jet
       counts. ``acc_nstrip`` and ``m_scopy_*`` appear only in the text. The
       unit still "copies the five shadow settings", and the derandomizer's
       queue entry "carries Nt, Nr and Nj", so header bits 50:48 have no
       source.
     - low
     - Add ``acc_nstrip``, ``scopy_valid``, ``scopy_slot``, ``scopy_index``,
       ``scopy_empty``, ``scopy_data`` and the active and shadow strip slice
       counts to the interface table of the readout pipeline. Write "six
       shadow settings", and let the queue entry carry Nf.
     - unit bench ``derand`` (``armed_strips``, ``bench_armed_strips``),
       top-level ``ro_strip_arm_margin``
   * - 60
     - Strip position (16, 8), which window (15, 7) uses, is called "core
       tower (p, e)", but section Tower map defines core towers only for
       p = 0 to 15 and e = 0 to 7, so positions 144 to 152 and every eta 8
       position have no defined tower by that wording.
     - low
     - "Strip position (p, e) is the tower of core coordinates (p, e) of
       section Algorithm, environment position (p + 1, e + 1) of the em
       layer", in the interface and the strip mapper document.
     - unit bench ``strip_map`` (window (15, 7) with strips at positions
       142, 143, 151 and 152)
   * - 61
     - A commit that enables strip link 0 and lowers LATENCY from 60 to 40
       skips crossings x + 1 and x + 2, and x + 3 is released with RESTART
       on every link. Strip link 0 is then zeroed in x, x + 3 and x + 4 and
       first used in x + 5, while section Disabled strip links says it is
       used from x + 3, and the Collisions row says the release schedule
       does not change.
     - low
     - Make both statements conditional on a commit that does not change
       LATENCY, and add "When the same commit changes LATENCY, the link
       restarts with the others at the release schedule change (section
       Release schedule changes) and serves probation from there."
     - top-level ``rt_strip_enable_latency``

Strip readout and strip playback review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before their RTL was written, the parts of the specification for the strip
readout and for the playback and spy of the strip links were reviewed again by
working concrete cases through the interface specification and the unit
documents of the readout pipeline, the derandomizer and the control unit.
Row 68 was found by the readout pipeline's bench while the design was built.
Every run named in this table passes in ``make test``. Row 67 has no fix in
the design and is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 62
     - LATENCY 8, tower offset 255, Nt = Nf = 5. Six crossings a to a + 5
       are each ended after seven cycles by a timing resync whose strobe
       carries the next accept, so the six records come 7 cycles apart, all
       six accepts are kept and their releases are cancelled. Copied one
       accept after the other, the slices of a + 4 end in P0(a) + 60, and
       strip slice 0 of a + 5 is read in P0(a) + 63, one cycle after the
       release of a + 6 rewrote its row. The unit document's bound of
       26 + 10 k cycles from the record is wrong: it is L + 16 + 10 k, and
       L + 13 + 10 k after a timing resync.
     - medium
     - The tower engine keeps its ready records in an age-ordered queue
       of eight and copies the slice of the oldest crossing first (the
       older record on a tie, the tower copy before the strip copy), which
       is earliest-deadline-first because the row of crossing X is
       rewritten by the write of X + 256. The bounds are corrected in the
       readout pipeline document.
     - unit bench ``readout_pipe`` (``strip_resync_255``,
       ``strip_resync_random``), checker assertions that a read comes
       before the row's rewrite and that the oldest crossing is picked
   * - 63
     - A write to 0x20000 or an ARM written to 0x20108. The interface lists
       only the per-link registers and windows in the strip region, so both
       answer SLVERR, but the control unit document maps that region "with
       the layout of the region at 0x10000", by which 0x20000 is
       PLAY_ENABLE and 0x20108 arms a capture. Offsets of j = 10 and 11
       would reach lanes that do not exist.
     - medium
     - The control unit document lists the offsets of the strip region that
       answer SLVERR and change nothing, and the PLAY_LENGTH offsets of
       i = 12 to 15 in the region at 0x10000.
     - unit bench ``control_play`` (``strip_registers``), top-level
       ``pb_strip_access``
   * - 64
     - The derandomizer document freed "the tower count" of each trailer.
       With Nt = 1 and Nf = 5 every event would leave five entries
       reserved, and after twelve events every accept would be truncated.
     - medium
     - The formatter returns Ng = Nt + Nf and Ns of each transferred
       trailer, and the free tower entries count Ng for every stored event.
     - unit bench ``derand`` (``gaps_strips``, ``bench_gaps_strips``)
   * - 65
     - With Nt = 1, Nf = 5, BUSY_EVENTS 2 and 15 free tower entries busy
       must be high (15 is below 3 x 6), but the derandomizer's verification
       plan computed busy with Ns only and checked header counts of towers,
       results and jets, so a design without Nf in Ng or with header bits
       50:48 at zero would pass every planned run.
     - medium
     - The bench model and the checker use Ng = Nt + Nf and hold strip rows,
       the header check covers bits 50:48, and commits cover all six
       readout settings.
     - unit bench ``derand`` (``random_strips_*``, ``strips_0``,
       ``every_strips``, ``margin_strips_*``, ``commit_strips``,
       ``reset_strips``, ``armed_strips``)
   * - 66
     - A write of 6 to FINE_SLICES is refused by the interface, but the
       readout pipeline document listed five shadow settings and refusal
       rules for the tower, result and jet counts only.
     - low
     - FINE_SLICES is the sixth shadow setting of the readout pipeline, and
       a value outside 0 to 5 is refused.
     - unit bench ``readout_pipe`` (register checks of every run,
       ``strips_commit_*``), top-level ``ro_strip_arm_margin``
   * - 67
     - BUSY_EVENTS 1, Ng = 10 and 20 free entries. A timing resync ends the
       accepted crossing A - 1 after seven cycles and the strobe of accept A
       comes before A - 1 is decided, so busy is low for A. A - 1 and A take
       all 20 entries, busy rises, and the one accept that the promise
       allows after it is truncated.
     - low
     - No design change. The interface states that the promise holds for
       accepts in crossings of normal length and that busy still rises
       before any truncation. Counting an accept from its record in P0 + 6
       would need the readout pipeline to pass the accept two cycles
       earlier.
     - none; listed in the known issues
   * - 68
     - After reset every slice of a crossing before the first local crossing
       went to the deferred queue, because no row had been written. With an
       accept on every crossing at tower offset 255, newer ready slices
       overtook it, and slice 4 of the first accept (crossing -250) was read
       after crossing 6 had rewritten its row.
     - medium
     - The pipeline records the first crossing after reset, and slices of
       older crossings are sent at once as empty, without a read, by both
       copy engines.
     - unit bench ``readout_pipe`` (``strips_every_255``,
       ``release_gap_2``)

Pile-up subtraction review
--------------------------

The plan for the pile-up subtraction was reviewed with the fine em strips,
and rows 69 to 72 are its findings. The specification written from it was
then reviewed before any RTL by working concrete cases through the interface
specification and the unit documents, which gave rows 73 to 78. Rows 72 and
76 are a flop budget and a timing fix. No run covers them, and the pile-up
unit's layout measures both.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 69
     - Two chips correct a shared edge tower with different S (their own
       phi towers, or the nearest column's bin), so with local maxima
       decided on corrected sums chip A and chip B both claimed one cluster
       on adjacent windows, or neither did.
     - high
     - Local maxima use the RoI cores of the raw image, and the sum engine
       keeps a raw chain for them. Every test, ET, jet and energy sum uses
       the corrected image.
     - top-level ``pu_edge``, ``pu_random_*``
   * - 70
     - A CRC error on link 0 lowered S from 4 to 3 in every em ring and
       changed unflagged windows elsewhere.
     - low
     - The estimate is the mean of the live towers, through a 16-entry
       constant reciprocal table.
     - top-level ``pu_zeroed_link``
   * - 71
     - Copying OFFSET one stage after CEIL and SCALE could give crossing T
       the new CEIL and SCALE with the old OFFSET.
     - low
     - The unit never holds two crossings, and every table and its column
       bins are taken when the token crossing enters it.
     - top-level ``pu_commit``, ``pu_commit_accept``, unit bench ``pileup``
       (``commit``)
   * - 72
     - The flop budget left out the delayed strip image, the raw image and
       the pile-up shadow.
     - low
     - Budgets corrected in the plan before the specification.
     - none, the unit's layout target measures its flops (implementation
       document, section Pile-up unit)
   * - 73
     - With K(n) = round(65536 / n), K is below 65536 / n for n = 3, 5, 7,
       12, 13, 14 and 15, so a uniform ring of x gives S = x - 1 there. With
       the reset map and every em tower at 4, a CRC error on link 0 leaves
       12 or 13 live towers in every em ring and S drops from 4 to 3 in all
       eleven, which is row 70 again.
     - medium
     - K(n) = ceil(65536 / n), still 17 bits. A uniform ring of x gives
       S = x at SCALE 128 for every n, and the specification claims no more
       than that.
     - top-level ``pu_zeroed_link``, unit bench ``pileup`` (``directed``,
       every n in every ring)
   * - 74
     - The control unit's document had no decode for the region at 0x07000
       and left PU_TABLE off its shadowed addresses, so a read after reset
       answered SLVERR and a write during a pending commit went through.
       The pile-up unit's select bit was the one playback and spy used.
     - high
     - The region decodes to select bit 9, is shadowed as a whole, and
       playback and spy move to the eleventh select.
     - top-level ``pu_registers``, unit bench ``control``
       (``pileup_regions``)
   * - 75
     - The shape unit's and the energy unit's documents still read the
       processing image, so C and H came from raw towers: em core 25, 25,
       20, 20, hadronic core 5, 5, 0, 0 and S = 5 give a hadronic fraction
       of 25 instead of 0. Every other unit document kept the old cycles.
     - medium
     - The shape unit and the energy unit read the corrected image, and
       every unit document moves by four cycles.
     - top-level ``pu_shape``, ``pu_energy``, ``rt_latency``
   * - 76
     - The first stage held a shadow-or-active select and a 25-to-1 bin
       select in front of the clamp and a 16-input adder tree, and the third
       stage a SCALE select in front of its multiply.
     - medium
     - Each ring's table entry is selected from the shadow into a register
       every cycle, and the stages read per-ring entries with a two-input
       select only. Four stages, checked by the unit's layout.
     - none, the unit's layout target meets 400.8 MHz (implementation
       document, section Pile-up unit)
   * - 77
     - The section on disabled strip links still promised the frames of
       interface 1.1 with only the strip settings at reset, two cycles
       later.
     - low
     - PU_TABLE joins the condition, and the frames are six cycles later.
     - top-level ``rt_latency``, ``rt_latency_2`` and ``rt_random_*``, which
       leave PU_TABLE, STRIP_ENABLE, SHAPE_ENABLE and FINE_SLICES at reset
   * - 78
     - Raw RoI cores of 100 and 99 on two windows, corrected em_et 40 and
       59, cluster threshold 50: the raw local maximum fails and its
       neighbor, which passes, is no local maximum, so no object is
       reported.
     - low
     - No design change, because the raw rule is what keeps the chips
       consistent. The Declustering paragraph states the outcome.
     - top-level ``pu_raw_declustering``

Side links review
-----------------

The plan for cross-chip sorting over side links was reviewed before its
specification was written, and rows 79 to 83 are its findings with their
fixes as interface 1.4 states them. Interface 1.4 and the side links part of
the design document were then reviewed before any side RTL by working these
concrete cases through the text, which gave rows 84 to 90:

- equal keys, chip IDs and groups on all three inputs, and received lists
  that are unsorted or hold holes and duplicates
- SIDE_DELAY 511 to 0 and 0 to 511 in mid-traffic with side slices in
  readout, and a commit on the crossing of an accept
- latency changes, timing resyncs and a ``bcr`` inside the orbit at
  SIDE_DELAY 0 and 511 with the side inputs enabled
- SIDE_ENABLE changes in mid-traffic, and a CRC error and a lock loss on an
  enabled input in an accepted crossing
- side playback at LATENCY 255, SIDE_DELAY 511 and PLAY_DELAY 255, the
  local list buffer at its limit, and a two-level chain at both ends of the
  per-hop rule
- side slices across the pipeline wrap with 3 tower, 5 result, 5 jet and 5
  side slices, reset in mid-crossing, the register map and the register
  header, and every side setting at its reset value

The cases that showed no fault are checked by the top-level runs
``side_random_*``, ``side_faults``, ``side_commit_accept``,
``ro_side_wrap`` and ``ro_side_acceptance``. The fixes of rows 84 to 90 are
in the interface specification and the design document, and row 88's with
the side RTL, which moved VERSION to 1.4. Every run named in this section is
a line of a runs file of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 79
     - A chip and its child both at CHIP_ID 0, the reset value, each with an
       object of key 100 in group 0. Both objects took rank 0, the slot
       select ORed the two words into one, and an object was lost.
     - high
     - The side order ends with the input (the chip's own list, then A,
       then B) and the position in the list, so no two objects of a merge
       are equal. Equal objects on all three inputs go to words 1, 2 and 3
       in that order.
     - top-level ``side_equal_keys`` (equal keys, chip IDs and groups on all
       three inputs, every word against the model); the side merge bench's
       ``ties`` and random runs (duplicates, holes and unsorted words in
       received lists)
   * - 80
     - With input A enabled and SIDE_DELAY 0 the side release came near
       R + 35 plus the pile-up stages, the lanes' status came with word 9
       some 11 cycles later, and merge and format put word 0 near S + 16,
       after the planned R + 36 + SIDE_DELAY + 8.
     - high
     - S(B) = R(B) + 39 + SIDE_DELAY, and word 0 of the side frame leaves in
       S(B) + 16 for every crossing and setting. A chain meets
       SIDE_DELAY_C + 19 + d <= SIDE_DELAY_P <= SIDE_DELAY_C + 83 + d,
       SIDE_DELAY spans 0 to 511 and the local list buffer holds 64
       crossings, enough for a tree of depth 7 with link delays up to 54
       cycles.
     - top-level ``side_delay_0_511`` (word 0 of every side frame at
       SIDE_DELAY 0 and 511) and the cycle of every side frame in every
       top-level run; the chain bench's ``chain_1`` to ``chain_3`` (two
       chips in one bench, the child feeding input A of the parent); the
       side merge's latency proof
   * - 81
     - SIDE_DELAY 255 to 0 at token crossing T. Keeping the older frames
       never sent T, so the commit stayed pending. Keeping the new ones and
       marking the dropped rows empty wrote side rows out of order, and the
       readout's gap rule cleared the written flags of up to 256 rows, T's
       among them.
     - high
     - T and every later crossing go on the new delay. An older crossing
       keeps its side release only when it is at least ten cycles before
       S(T), and otherwise has no side frame and no side row. Side rows are
       written in crossing order only, so a dropped crossing reads as empty
       by the gap rule. The commit completes with word 9 of T's side frame,
       in R(T) + 64 + SIDE_DELAY.
     - top-level ``side_delay_change``, ``side_delay_change_2`` and
       ``ro_side_delay_change`` (511 to 0 and 0 to 511 in mid-traffic with
       side slices, every side frame and event checked)
   * - 82
     - Release latency 100 and SIDE_DELAY 240. Side frames played in the
       tower links' slots arrived 109 cycles ahead of their side release,
       past the 64-cycle skew limit, and the lane overflowed every few
       crossings.
     - low
     - The side slot is the tower links' slot moved by 39 + SIDE_DELAY, so
       PLAY_DELAY = L - 11 - s gives a slack of s at every release latency,
       SIDE_DELAY and playback delay.
     - top-level ``pb_side_play`` (both side inputs playing at LATENCY 255
       and SIDE_DELAY 511)
   * - 83
     - After a ``bcr`` inside the orbit the child's frames with the old
       count arrived after the tower links' recovery cycle. The side lane
       released MISSING until it overflowed, and the tree error flag was
       set up the tree for about ten crossings.
     - low
     - Both side inputs are resynced in P0(n) + Ds, with Ds = Ls - 22 found
       on the side schedule, and are used again from crossing n + Js + 2,
       the tower links' crossing for the same slack.
     - top-level ``side_bcr``, ``side_bcr_2`` and ``side_bcr_3``
   * - 84
     - LATENCY 100 to 40 by a commit with token crossing x at SIDE_DELAY
       511 gives F = R(x) + 10 and Fs = P0(x) + 660. That commit completes
       in R(x) + 49, and a second one lowers SIDE_DELAY to 0 with token
       T = x + 20, so S(T) = P0(x) + 279. The side releases of T to T + 38
       are made on the new schedule, and the flush in P0(x) + 660 then cuts
       the side release of T + 38, so both inputs are zeroed from T + 38 to
       T + 40 with clean frames and the tree error flag set. A timing
       resync whose first crossing is the target does the same (restarting
       strobe in phase 8 of T - 1 in cycle Q at LATENCY 40, so the new
       crossing takes bunch number T, S(T) = Q + 79, and the flush in
       Q + 552 falls inside the side release of T + 47). In the first case
       side playback also keeps the slots of x - 38 to x - 33, whose side
       releases are dropped.
     - medium
     - When the token crossing T of a commit that lowers SIDE_DELAY is
       released in cycle F or later and S(T) comes before that change's
       Fs, both side lanes are emptied in S(T) instead, words presented
       before S(T) - 2 are discarded and the side release of T carries
       RESTART. The flush also removes the frames of the extra kept slots,
       and the playback text limits its claim to crossings released at one
       latency.
     - the side aligner bench's runs of one and two pending flushes and one
       due before S(T); top-level ``side_latency_change`` and
       ``side_latency_change_0`` for the flush after a latency change
   * - 85
     - LATENCY 40, SIDE_DELAY 0 and slack 0 give Ls = 79 and Ds = 57. The
       resync in P0(n) + 57 = S(n - 2) - 2 reaches the side release reads
       in S(n - 2) + 1, so n - 2 is cut after word 0, and the word 0 of
       n - 1 (P0(n) + 66) starts the fresh hunt and is never passed on. The
       inputs are zeroed in n - 2 to n + 1, but the specification names
       only n and n + 1. SIDE_DELAY 511 (Ds = 568) gives the same four.
     - low
     - Crossings n - 2 to n + Js + 1 are zeroed on the side inputs and
       carry the tree error flag, and the text says why for each.
     - top-level ``side_bcr``, ``side_bcr_2`` and ``side_bcr_3`` (SIDE_DELAY
       0, 511 and between, several slacks, flags of every crossing from
       n - 3 to n + 10)
   * - 86
     - SIDE_DELAY 511 and a commit that enables input A with token crossing
       x. SIDE_STATUS shows A enabled from R(x) + 3, but its lane keeps
       words only from S(x) - 1 = R(x) + 549. A CRC error on A found in
       R(x) + 200 may or may not set STRIP_ERROR_STATUS bit 10, ERROR_STATUS
       bit 1 and ``irq``, because "enabled" names no crossing. Disabling
       has the same gap.
     - medium
     - A receiver error counts as one of an enabled side input when the
       receiver finds it while the input's lane keeps words, from S(x) - 1
       of the enabling token crossing to S(x) - 1 of the disabling one.
     - top-level ``side_error_window`` (receiver errors before and after
       S(x) - 1 of enabling and disabling commits at SIDE_DELAY 511); the
       control bench's ``side_error_window``
   * - 87
     - Every side setting at reset and a capture of crossings first to
       last. SPY_STATUS bit 3 stays set to R(last) + 53, so a read in
       R(last) + 20 shows bits 2 and 3 where interface 1.3 showed bit 2
       alone, and PLAY_ENABLE and PLAY_RAW now keep bits 23:22. The section
       promises 1.3's frames, events and cycles but is silent on register
       reads, and the playback model of the existing runs has no bit 3.
     - low
     - The side links section lists the register reads that differ from
       1.3 at the reset settings, and the playback model gains bit 3 before
       the side spy lands.
     - the existing top-level ``pb_*`` and ``spy_control`` runs with bit 3
       in the model, and ``side_registers``
   * - 88
     - The register header keeps VERSION reset 0x00010300 beside a second
       define of 0x00010400 for later, where the register map gives
       0x00010400. Its BCP_NUM_ALL_LINKS is 24, while the definitions
       header keeps the same name at 22 and counts 24 links as
       BCP_NUM_RX_LINKS.
     - low
     - One VERSION define, 0x00010400, changed together with the RTL that
       answers it and with the header check, and the 24-link count named
       BCP_NUM_RX_LINKS in both headers.
     - ``make header-check`` against the register map
   * - 89
     - The design document drops the pending side releases "that would fall
       less than ten cycles before" S(T). At SIDE_DELAY 511 to 0 the old
       side release of T - 48 is in R(T) + 70, after S(T) = R(T) + 39, and
       that wording keeps it.
     - low
     - The side aligner drops every pending side release that is not at
       least ten cycles before S(T), as the specification states.
     - top-level ``side_delay_change``; the side aligner bench's drop runs
   * - 90
     - LATENCY 255, SIDE_DELAY 511 and PLAY_DELAY 255 put a side slot in
       P0(n) + 813, due 805 cycles after its sample. The design document
       sizes each side lane for 82 pending samples, but a timing resync can
       end every crossing after seven cycles, so up to 115 samples are
       pending, and the shared record queue holds 64.
     - medium
     - Each side lane keeps its own 115 pending samples with their ages,
       outside the record queue.
     - the control playback bench's ``side_play`` runs and its side queue
       assertions (no wrap, no pop of an empty entry); top-level
       ``pb_side_resync_max_frames`` (LATENCY 255 and SIDE_DELAY 511, a
       resync on every crossing, 116 of them in phase 7 with input B at
       PLAY_DELAY 255 and up to 116 samples pending in the model, every
       frame and event checked)

Pulse processor review
----------------------

The plan for the pulse processor was reviewed before its specification was
written, by working concrete cases through its new section. Rows 91 to 96 are
its findings with their fixes as the pulse processor interface specification
states them. The runs named in the last column belong to the pulse processor
testbench and the system run of Burnisher-CP fed by twelve pulse processors.
The pulse bench runs named here pass under both simulators against the
pulse processor RTL. The two system runs have not been written. Rows 97 on come from a
review of the specification itself, made before any RTL by working concrete
cases through its text as a reference model would be written from it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 91
     - A missing sample word made five frames of zero ETs with header bit 12
       set and a good CRC. Burnisher-CP ignores header bits 15:12, used the
       zeros, and an electron passed because its hadronic core had vanished,
       with no link-error flag.
     - high
     - A marked frame is sent with the complement of its CRC in word 9 and
       ETs of 0, and header bits 15:12 are always zero. Burnisher-CP counts a
       CRC error, zeroes the link for that crossing alone with its mask bit
       and link-error flags set, and uses the next clean frame. The pulse
       processor counts its marked frames in MARKED_FRAMES.
     - system run ``pulse_system_missing_word`` (Burnisher-CP's model fed
       the pulse model's frames, marked ones included, every result frame
       checked); pulse bench ``pulse_sample_faults`` (missing, short,
       doubled and out-of-phase words at SAMPLE_PHASE 0 and 9)
   * - 92
     - The peak test of n reads f(n - 1) and f(n + 1), which use samples
       n - 3 to n + 3, but bad data covered a narrower window. A bad crossing
       at b shifted a pulse peaking at b - 2 to b - 3, which was sent
       unmarked with ET 439.
     - high
     - Output crossing n is marked when any crossing from n - 3 to n + 3 is
       bad or outside n's run, which covers the first three crossings after
       reset, after a timing resync and after a playback switch. Samples of
       a bad crossing are taken as zero.
     - pulse bench ``pulse_bad_window`` (a bad crossing at each offset from
       -4 to +4 of a peak, the frames at -4 and +4 unmarked)
   * - 93
     - Coefficients halved at T: f(T - 1) on the old set was 10,850 and f(T)
       on the new one 6,000, so the peak moved from T to T - 1. A SAT_HIGH
       change between s and s + 1 gave a saturated pulse no tower.
     - high
     - The commit is defined by output crossing. Each f(k) uses the
       coefficients of output crossing k, so a commit that changes any
       coefficient marks T - 1 and T and no other crossing. The saturated
       choice is made once at s with the thresholds of s and carried to
       s + 1. A SAMPLE_PHASE change makes T and T + 1 bad.
     - pulse bench ``pulse_commit_fields`` (a commit of each table field
       with a peak and a saturated run at every position from T - 2 to
       T + 1) and ``pulse_commit_phase``
   * - 94
     - Samples 100, 200, 1023, 900, 1023, 400 gave two saturated runs whose
       zero ranges covered each other's chosen crossings, so the pulse gave
       two towers or none.
     - low
     - A saturated sample within three crossings of a run's last saturated
       sample extends that run, so runs are at least four crossings apart
       and a crossing has ET 0 whenever a saturated sample lies within two
       crossings of it, unless it is its run's chosen crossing.
     - pulse bench ``pulse_sat_runs`` (run pairs 1 to 4 crossings apart,
       SAT_HIGH and SAT_LOW one below, at and one above the edge samples)
   * - 95
     - A restarting strobe in phase 7 started the next frame seven cycles
       after the last one, and Burnisher-CP counted a framing error and put
       the link on probation.
     - low
     - Frame slots are paced by the local crossing, and a slot that would
       begin less than ten cycles after the last frame sent is dropped and
       counted. A crossing that a resync shortens, or whose slot it cuts
       before word 7, is bad.
     - pulse bench ``pulse_resync_phase`` (a resync strobe in each phase 0
       to 9); system run ``pulse_system_resync`` with Burnisher-CP's
       receivers checking that no framing error is counted
   * - 96
     - The channel table row was budgeted at 89 bits, but five coefficients,
       PEDESTAL, GAIN, NOISE_CUT, SAT_HIGH, SAT_LOW and the enable take
       30 + 19 + 12 + 10 + 10 + 10 + 1 = 92.
     - low
     - The row is 92 bits (``BCP_PULSE_ROW_W``), and the shadow and active
       tables are 2 x 48 x 92 flops.
     - pulse bench ``pulse_table_rows`` (every field of every
       channel written at its extreme values, read back and used by the
       model); ``make header-check`` for the register fields
   * - 97
     - Samples of one channel 200, 50, 1023, 600, 300, 1023, 1023, 500 in
       crossings b - 2 to b + 5, with crossing b bad (a doubled word). The
       real data are one run from b to b + 4, so crossing b + 4 has ET 0. With
       x(b) taken as zero, b + 3 begins a run, x(b + 2) = 300 is not above
       SAT_HIGH (400), and the tower goes to b + 4. Frame b + 4 reads
       crossings b + 1 to b + 7, so it was sent unmarked with ET 1023. The
       run-start test of s reads x(s - 3), and its choice is carried to
       s + 1, four crossings after the bad one.
     - high
     - Output crossing n is marked when any crossing from n - 4 to n + 3 is
       bad or outside n's run, so the first four crossings of every run are
       marked and a SAMPLE_PHASE commit marks T - 3 to T + 5. This widens
       the window of row 92 by one crossing on the early side. Control keeps
       the flags of the last eight recorded crossings.
     - pulse bench ``pulse_bad_window`` with a bad crossing at each offset
       from -5 to +4 of a peak (the frames at -5 and +4 unmarked) and
       ``pulse_bad_sat_edge`` (a bad crossing one to four crossings before a
       saturated run, choice at s and at s + 1)
   * - 98
     - The pulse of amplitude 500 with the reset coefficients has
       f(p) = 32,909. With PEDESTAL -240,000 and GAIN 15 the difference is
       272,909 and the ET floor(4,093,635 / 4096) = 999, but the definitions
       gave the difference 19 bits (``BCP_PULSE_DIFF_W``), in which it reads
       as -251,379, so the clamp gave excess 0 and ET 0. The difference
       spans -425,823 to 420,709.
     - low
     - The difference is formed in 20 bits (``BCP_PULSE_DIFF_W``) and the
       clamped excess kept in 19 (``BCP_PULSE_EXCESS_W``), and the
       specification states the range.
     - pulse bench ``pulse_calib_extremes`` (f at both ends of its range
       against PEDESTAL at both ends, GAIN 0, 1 and 4095)
   * - 99
     - A timing resync whose restarting strobe carries ``bcr`` after
       crossing 1200. The specification counted a timing error for every
       ``bcr`` that moves the count and also said "as in Burnisher-CP",
       whose timing counter (shared unchanged) counts none after a commanded
       restart, so TIMING_ERRORS read 1 in one model and 0 in the other.
     - low
     - No timing error is counted for a ``bcr`` in the first crossing begun
       by a restarting strobe, as in Burnisher-CP.
     - pulse bench ``pulse_timing_bcr`` (``bcr`` inside the orbit with and
       without a timing resync, TIMING_ERRORS and the frame headers checked)
   * - 100
     - A PEDESTAL write of 0xFFFFF000, -4096 sign-extended to 32 bits. The
       register map gave a range check for the whole word without naming
       the checked registers, and stated nothing about bits outside the
       fields, so one model refused the write with SLVERR and another
       stored 0x7F000. CALIB 0xFFFFFFFF and PLAY_CTRL 0x00000003 split the
       same way.
     - low
     - Only SAMPLE_PHASE, PLAY_LENGTH, SPY_START and SPY_CROSSINGS are range
       checked. Elsewhere bits outside the named fields are ignored on
       writes and read as zero, as in Burnisher-CP's table regions.
     - pulse bench ``pulse_table_rows`` extended with writes of
       all-ones and sign-extended words to every register
   * - 101
     - A capture from crossing k = 100 of three crossings across a timing
       resync in phase 7 of crossing 101. The spy table named word k of
       "the frame of crossing k + i", reusing k for the word index, and the
       text spoke of the frame "that carries" each crossing, so one model
       stored the frames sent in the slots of 100 to 102 (frames 97 to 99)
       and another the frames of 100 to 102. The frame of 99 falls in the
       dropped slot of 102, and bit 32 of its word 9 was given for a sent
       frame only.
     - low
     - The table uses j for the word index and stores the frame of crossing
       k + i, sent in the slot of k + i + 3, as the cycles of section Spy
       capture already imply. A dropped slot sets bits 32 and 33.
     - pulse bench ``pulse_spy_resync`` (captures across a resync in phases
       6 to 9, every spy word checked against the model)
   * - 102
     - SAMPLE_PHASE 9 and a restarting strobe in phase 0 of crossing 500.
       The slot of 499 runs from P0(500) - 1 to P0(500) + 8 and is cut at
       the strobe after slot cycle 0, so by section Sample input 499 is bad,
       BAD_CROSSINGS counts one and frame 496 is marked besides 497 to 503.
       The collision row for a phase-0 strobe listed only the new run, and a
       model written from it counted nothing.
     - low
     - The collision row states that at SAMPLE_PHASE 3 or more a phase-0
       restarting strobe makes the crossing before it bad.
     - pulse bench ``pulse_resync_phase`` run at SAMPLE_PHASE 0, 2, 3 and 9
   * - 103
     - A capture of 25 crossings, a reset, then a read of spy frame word 0
       before any new capture. The specification requires zero, but the
       design gave written flags to the playback memory only, and the spy
       memories, which reset does not clear, returned the old frame word.
     - low
     - Control keeps a written flag, cleared by reset, for each of the 450
       spy words and reads a word with a clear flag as zero.
     - pulse bench ``pulse_spy_reset`` (spy reads after a reset that
       follows a full capture)
