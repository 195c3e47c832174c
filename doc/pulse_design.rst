Pulse processor design
======================

The pulse processor (``bcp_pulse_top``) is six units on one clock. The sample
unit takes the eight sample words of each crossing from the port or from the
playback memory, checks them against the crossing's slot and hands them on
at a fixed cycle whatever SAMPLE_PHASE is. The filter runs six lanes, one
channel each, and keeps the history of every channel in a ring of registers
that turns once per crossing, so a channel's state reaches its lane at the
right cycle without an address. The peak finder applies the peak and
saturated-pulse rules to the filter outputs and the history, the calibration
unit turns a peak into a tower ET, and the frame builder sends the tower link
frame with its CRC. Control holds the AXI4-Lite register file, the local
timing, the channel tables with their commit, the bad-window and
frame-slot bookkeeping, spy capture and the counters. What is visible at the
ports is specified in the pulse processor interface specification; this
document describes how it is built.

.. code-block:: text

   samples --> sample --> filter <==> peak --> calib --> frame --> tower link
                 ^  |       ^          ^         ^        ^  |
                 |  |       | rows     | rows    | rows   |  |
   timing --> control <-----+----------+---------+--------+  |
                 ^  ^  bad flags, words                      |
                 |  +------------------------ frames (spy) --+
   AXI4-Lite ----+

Shared pieces come from Burnisher-CP unchanged: ``bcp_defines.vh``, the
CRC-32 step ``bcp_crc32_d64``, the timing counter ``bcp_control_timing`` and
the RAM wrappers. The pulse processor's own constants are in
``bcp_pulse_defines.vh``.

Schedule
--------

Every cycle below is counted from ``P0(m)``, the phase-0 cycle of local
crossing *m*, for sample group *w* (channels 6w to 6w+5, w = 0 to 7). Crossing
*m* is the newest sample crossing of the pass, and the pass computes
f(m - 2) and the towers of output crossing n = m - 3. "Evaluates" means the
logic of the stage works in that cycle on registers visible in it and writes
its own registers at its end.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - cycle
     - unit
     - stage
   * - SP + w
     - port
     - sample word w on ``s_sample_*`` (SP is the crossing's SAMPLE_PHASE)
   * - SP + w + 1
     - sample
     - input register visible, slot checks and playback select evaluate
   * - 10 + w
     - sample
     - alignment tap evaluates (delay of 9 - SP cycles)
   * - 11 + w
     - filter
     - head: history read, five 10 x 6 products per lane
   * - 12 + w
     - filter
     - adder level 1 (five products to three)
   * - 13 + w
     - filter
     - adder level 2 (three to two)
   * - 14 + w
     - filter
     - adder level 3, f(n + 1) exact in 19 bits
   * - 15 + w
     - peak
     - comparisons f(n) > f(n - 1) and f(n) >= f(n + 1), saturation tests
       against 1023, SAT_HIGH and SAT_LOW, f(n) - PEDESTAL in 20 bits and
       its clamp at 0
   * - 16 + w
     - calib
     - two 19 x 6 partial products of the excess and GAIN
   * - 17 + w
     - calib
     - partial product sum (31 bits)
   * - 18 + w
     - calib
     - drop of the 12 low bits, limit at 1023
   * - 19 + w
     - calib
     - NOISE_CUT comparison
   * - 20 + w
     - calib
     - tower select by kind and channel enable
   * - 20
     - frame
     - word 0 (header) assembled
   * - 21 + w
     - frame
     - word w + 1 assembled, towers zeroed when the frame is marked
   * - 21 + k
     - frame
     - output register and CRC step for word k (k = 0 to 9)
   * - 22 + k
     - port
     - word k of the frame of crossing m - 3 on ``m_link_*``

Every stage holds at most one multiply or one level of two-input adders or
comparators. Word 0 of the frame of crossing n leaves in cycle
``P0(n + 3) + 22``, which is 15 - SP cycles after the last sample word of
crossing n + 3. The sample unit's bad flag for crossing *m* is final after the
last idle cycle of its slot, port cycle SP + 9, and is registered by cycle
SP + 11, at the latest cycle 20. Control forms the marked flag of output
crossing m - 3 in cycle 20 from the flags of crossings m - 7 to m, and the
frame builder needs it in cycle 21 for the towers of word 1.

Units
-----

Every unit has ``clk`` and ``rst_n``, and every output in the tables below is
a register output. A cycle given as "11 + w" is counted from ``P0(m)`` as in
the schedule. Lane *j* of a group bus is channel 6w + j and takes bits
Wj + W - 1 : Wj for a field of width W.

Sample unit (``bcp_pulse_sample``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit opens a slot of ten cycles at ``P0(k) + SP`` for every crossing *k*
(see the specification, section Sample input), registers the port, checks
valid and start-of-frame cycle by cycle, and replaces the port by the
playback memory for a slot whose first cycle sees ``play_enable`` high. A
word that is missing is passed on as zero. The alignment delay is a nine-deep
shift register of the 64-bit input register and its two flags, tapped at
9 - SP, so the output stream is on the fixed schedule. When a commit changes
SAMPLE_PHASE, the unit's slot of the following crossing already uses the new
value, and both crossings are reported bad. The playback memory is a
``bcp_ram_1p`` of 256 x 64 (words 0 to 199 in use) read in the slot cycle, so
its data arrive in place of the input register, with a written flag for each
of the 200 words.

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_sample_data``
     - in
     - 64
     - sample word from the block port
   * - ``s_sample_valid``
     - in
     - 1
     - word present
   * - ``s_sample_sof``
     - in
     - 1
     - word 0 of a crossing
   * - ``phase_zero``
     - in
     - 1
     - high in the phase-0 cycle of every local crossing, including the cycle
       of a restarting strobe
   * - ``run_restart``
     - in
     - 1
     - with ``phase_zero``: the crossing is the first after reset or is begun
       by a timing resync
   * - ``xing_record``
     - in
     - 1
     - cycle 6 of a crossing that is recorded; a crossing that gets no record
       before the next ``phase_zero`` is dropped with its slot
   * - ``sample_phase``
     - in
     - 4
     - SAMPLE_PHASE for a slot that opens in this cycle
   * - ``phase_change``
     - in
     - 1
     - with ``xing_record``: this crossing is the target of a commit that
       changes SAMPLE_PHASE, so it and the next crossing are bad
   * - ``play_enable``
     - in
     - 1
     - PLAY_CTRL bit 0
   * - ``play_length``
     - in
     - 5
     - PLAY_LENGTH, 1 to 25, constant while playing
   * - ``play_active``
     - out
     - 1
     - PLAY_STATUS bit 0
   * - ``play_en``, ``play_we``
     - in
     - 1, 1
     - register access to the playback memory (only while not playing)
   * - ``play_addr``
     - in
     - 8
     - word address, 0 to 199
   * - ``play_wdata``
     - in
     - 64
     - whole word written
   * - ``play_rdata``
     - out
     - 64
     - the word read, the cycle after ``play_en``; zero for a word not
       written since reset
   * - ``m_word_valid``
     - out
     - 1
     - group w of crossing m, cycle 11 + w
   * - ``m_word_index``
     - out
     - 3
     - w
   * - ``m_word_data``
     - out
     - 60
     - six samples, zero for a missing word
   * - ``m_word_run_start``
     - out
     - 1
     - crossing m begins a run: the lane treats all history as zero
   * - ``m_word_prev_bad``
     - out
     - 1
     - crossing m - 1 is bad: the lane treats x(m - 1) as zero
   * - ``m_spy_word``
     - out
     - 64
     - the spy sample word (specification, section Spy capture), with
       ``m_word_valid``
   * - ``m_bad_valid``
     - out
     - 1
     - cycle 20 of every recorded crossing m
   * - ``m_bad``
     - out
     - 1
     - crossing m is bad
   * - ``m_bad_run_start``
     - out
     - 1
     - crossing m begins a run

Each crossing takes one of four entries when its ``phase_zero`` arrives. The
entry holds the run-start reasons, the slot's source and tap, the
SAMPLE_PHASE commit flag and the bad flag, which the slot checks, the cut and
the shortening set as they happen. A crossing that gets no record gives its
entry to the next one. Recorded crossings are at least seven cycles apart,
because a restarting strobe in phase 6 takes the record's cycle, and each is
needed until its cycle 20, so four entries are enough. Every word in
the delay line carries the entry and word index of its slot, and a word is
passed on only when both match the crossing being sent, so a slot that was
cut or never opened gives zero words. The word sequencer is loaded in cycle 9
of a crossing whose record arrived in its cycle 6.

The following rules are not fixed by the specification or the port table and
are chosen here.

* A slot opens in the first cycle of the crossing whose phase equals
  ``sample_phase``, and only once per crossing. Control can therefore switch
  ``sample_phase`` after the slot of the target crossing T has opened and no
  later than ``P0(T + 1)``.
* When a timing resync shortens crossing m in its phase 7, the words of the
  new crossing take the cycle that word 7 of m would have used, and that word
  of m is not sent. The resync cut it, so it would have been a zero word with
  valid clear, and control stores it as such in a spy capture. A crossing
  that gets no record, also one ended by a restart in its phase 6, sends no
  words and no bad flag.
* The spy word of a played slot has bit 62 set in all eight words, also in
  words cut by a resync, which have valid and start-of-frame clear. Outside
  the words ``m_word_data``, ``m_spy_word`` and the word flags are zero.
* Every slot that opens sets the source for the next switch decision and for
  PLAY_STATUS, and a played slot advances the pattern crossing even when its
  crossing is later dropped or its slot is cut.
* The crossing made bad after a SAMPLE_PHASE commit target is the next
  recorded crossing. ``m_word_prev_bad`` is zero for the first crossing after
  reset.
* ``play_rdata`` is the memory's read port gated by the registered written
  flag, one gate after the macro, so that the word is there the cycle after
  ``play_en``. If ``play_en`` ever met a played read, the played read would
  take the memory. Control never allows it, and the bound checker asserts it.

Filter (``bcp_pulse_filter``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The filter owns the channel state. Each lane has a ring of ten entries, one
per pipeline stage, which moves one stage every cycle, so an entry passes the
head every ten cycles. The entry at the head in cycle 11 + w is channel
6w + j of the lane's state and holds x(m - 1) to x(m - 6), f(m - 3), f(m - 4)
and the carried choice bit (99 bits, ``BCP_PULSE_HISTORY_W``). Two of the ten
entries are idle bubbles between crossings. The head forms the products, the
three adder stages form f(m - 2), and the entry is rewritten in two steps.
As it leaves the output stage at the end of cycle 15 + w, the new sample and
f(m - 2) are shifted in and the oldest sample and filter value drop out, and
at the end of cycle 16 + w the choice bit that the peak finder returns is
written. Entries never move sideways and are never selected by index, so a
timing resync only changes which entry is used for group 0, and
``m_word_run_start`` clears the one that is. A cycle without
``s_word_valid`` leaves the entries as they are.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - entry bits
     - content
   * - 59:0
     - x(m - 6) to x(m - 1), x(m - 6) lowest, 10 bits each
   * - 78:60
     - f(m - 4)
   * - 97:79
     - f(m - 3)
   * - 98
     - choice bit of output crossing m - 4, so crossing m - 3 is the tower
       of a run that began at m - 4

The flags are read with each word. ``m_word_run_start`` clears the whole
entry at the head, so it must be high on every group of the first crossing
of a run. ``m_word_prev_bad`` zeroes x(m - 1) in the entry and in the
products. f(m - 3) was formed a crossing earlier with the bad sample and is
not recomputed; the peak tests that read it (output crossings m - 4 to
m - 2) are all marked by the window of the specification's section Bad data.
The ring relies on every crossing of a run delivering all eight groups ten
cycles after the previous one. Only the last crossing of a run may be cut
short, by the restarting strobe of the next run, whose first crossing clears
whatever entries it uses. The outputs hold their last values between groups
and are meaningful only with ``m_peak_valid``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_word_*``
     - in
     -
     - from the sample unit, cycle 11 + w
   * - ``filter_coefs``
     - in
     - 180
     - c0 to c4 of each lane (6 bits each, c0 lowest), output crossing
       m - 2, cycle 11 + w
   * - ``s_choice``
     - in
     - 6
     - choice bit of output crossing n per lane, cycle 16 + w
   * - ``m_peak_valid``
     - out
     - 1
     - group w of output crossing n = m - 3, cycle 15 + w
   * - ``m_peak_index``
     - out
     - 3
     - w
   * - ``m_peak_samples``
     - out
     - 360
     - x(n - 3) to x(n + 2) per lane, 60 bits a lane, x(n - 3) lowest
   * - ``m_peak_filter``
     - out
     - 342
     - f(n - 1), f(n), f(n + 1) per lane, 57 bits a lane, f(n - 1) lowest,
       two's complement
   * - ``m_peak_choice``
     - out
     - 6
     - choice bit of output crossing n - 1 per lane

Peak finder (``bcp_pulse_peak``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One stage per lane. The kind of crossing n is SAT_PEAK when it is the chosen
crossing of a saturated run, SAT_ZERO when a saturated sample lies within two
crossings of n otherwise, PEAK for a filter peak outside saturated ranges,
and NONE otherwise. The choice bit for n + 1 is set when n starts a run and
fails the SAT_HIGH and SAT_LOW test.

Crossing n starts a run when x(n) is 1023 and none of x(n - 3) to x(n - 1)
is. It is SAT_PEAK when it starts a run and passes the test with the
thresholds of the current row, or when the choice bit returned from n - 1
is set, whatever the thresholds of n. The kinds are tested in the order
SAT_PEAK, SAT_ZERO, PEAK, NONE. The excess is formed for every crossing,
whatever its kind, and ``m_choice`` is low in a cycle without a group.

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_peak_*``
     - in
     -
     - from the filter, cycle 15 + w
   * - ``peak_tables``
     - in
     - 234
     - per lane PEDESTAL (18:0), SAT_LOW (28:19), SAT_HIGH (38:29) of output
       crossing n, cycle 15 + w
   * - ``m_choice``
     - out
     - 6
     - to the filter, cycle 16 + w
   * - ``m_calib_valid``
     - out
     - 1
     - cycle 16 + w
   * - ``m_calib_index``
     - out
     - 3
     - w
   * - ``m_calib_kind``
     - out
     - 12
     - kind per lane (``BCP_PULSE_KIND_*``)
   * - ``m_calib_excess``
     - out
     - 114
     - max(0, f(n) - PEDESTAL) per lane, 19 bits unsigned

Calibration (``bcp_pulse_calib``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

GAIN is split into two 6-bit halves. The first stage multiplies the excess by
each half, the second adds the high product, shifted by six, to the low one,
and only bits 30:12 of the 31-bit sum are registered. The limit at 1023 comes
before the NOISE_CUT comparison, so a NOISE_CUT of 0 passes every ET. The
tower select gives 1023 for SAT_PEAK and the cut ET for PEAK, and 0 for the
other kinds and for every kind of a masked channel.

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_calib_*``
     - in
     -
     - from the peak finder, cycle 16 + w
   * - ``calib_gain``
     - in
     - 72
     - GAIN per lane, output crossing n, cycle 16 + w
   * - ``calib_noise_cut``
     - in
     - 60
     - NOISE_CUT per lane, cycle 19 + w
   * - ``calib_enable``
     - in
     - 6
     - channel enable per lane, cycle 20 + w
   * - ``m_tower_valid``
     - out
     - 1
     - cycle 21 + w
   * - ``m_tower_index``
     - out
     - 3
     - w
   * - ``m_tower_data``
     - out
     - 60
     - six ETs in the layout of a tower link word

Frame builder (``bcp_pulse_frame``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The builder assembles a frame for every ``frame_start`` and sends it in ten
consecutive cycles. It takes the towers that arrive in cycles 21 to 28, one to
eight cycles after ``frame_start``, and zeroes them when ``frame_marked`` is high. The CRC is
accumulated with ``bcp_crc32_d64`` as each word enters the output register,
and word 9 is the final CRC, or its complement for a marked frame.

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_tower_*``
     - in
     -
     - from the calibration unit, cycle 21 + w
   * - ``frame_start``
     - in
     - 1
     - cycle 20 of a kept frame slot of crossing m
   * - ``frame_bunch``
     - in
     - 12
     - bunch number of crossing m - 3, with ``frame_start``
   * - ``frame_marked``
     - in
     - 1
     - the frame is marked, held from cycle 21 to the next ``frame_start``
   * - ``m_link_data``
     - out
     - 64
     - block output port, word k in cycle 22 + k, zero between frames
   * - ``m_link_valid``
     - out
     - 1
     - block output port
   * - ``m_link_sof``
     - out
     - 1
     - block output port

The builder takes the tower of group w in cycle 21 + w only with
``s_tower_valid`` high and ``s_tower_index`` equal to w, and uses zeros
otherwise. Only a marked frame can lack a tower, and its towers are zeroed in
any case. ``frame_marked`` is latched in cycle 21, and the latched copy
decides word 9, so a flag that control changes with the ``frame_start`` of a
frame sent back to back does not reach the frame before it. A ``frame_start``
less than ten cycles after the previous one cuts the frame in progress and
starts the new one. Control never does this, and the bound checker reports it.

A marked frame carries zero towers, so the marked value of the check frame in
the specification (0x50B77E47, the complement of 0xAF4881B8) never appears on
the port. The unit testbench checks its own CRC against both values and the
port against that CRC.

Control (``bcp_pulse_control``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Control contains the AXI4-Lite slave, ``bcp_control_timing``, the shadow and
active channel tables (48 rows of 92 bits each, ``BCP_PULSE_ROW_*``) and
SAMPLE_PHASE, the commit scheduler, a queue of the last eight recorded
crossings (bunch number, bad and run-start flags), the frame-slot timer, the
counters and spy capture with its two ``bcp_ram_1p`` of 256 x 64 (sample
words 0 to 199, frame words 0 to 249). Each spy word has a written flag,
cleared by reset, and a word whose flag is clear reads as zero, because
memory contents survive reset.

The row buses are registered 8-to-1 selects of the tables by group, each
aligned to its stage. While a commit is pending, the shadow is frozen and is
used as the new set: a stage takes a shadow row when its output crossing is
the target or later, and an active row otherwise. The copy from shadow to
active is made when the commit completes, after the last stage that uses
the old set. A stage of output crossing T or later may run on either side of
the copy and sees the same values. When two passes overlap after a timing
resync, the rows of the later pass are given; the outputs of both passes are
marked. The comparison of the shadow and active coefficients that decides
whether T - 1 and T are marked is a registered reduction over the 1,440
coefficient bits, stable while the commit is pending.

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_timing_*``
     - in
     - 4
     - block timing port
   * - ``s_axil_*``
     - in/out
     -
     - block AXI4-Lite port
   * - ``phase_zero``, ``run_restart``, ``xing_record``
     - out
     - 1 each
     - to the sample unit
   * - ``sample_phase``, ``phase_change``
     - out
     - 4, 1
     - to the sample unit
   * - ``play_*``
     - in/out
     -
     - playback register and memory access, to the sample unit
   * - ``s_word_valid``, ``s_spy_word``
     - in
     - 1, 64
     - sample words for spy capture, cycle 11 + w
   * - ``s_bad_valid``, ``s_bad``, ``s_bad_run_start``
     - in
     - 1 each
     - cycle 20
   * - ``filter_coefs``, ``peak_tables``, ``calib_gain``,
       ``calib_noise_cut``, ``calib_enable``
     - out
     -
     - row buses as listed with their units
   * - ``frame_start``, ``frame_bunch``, ``frame_marked``
     - out
     - 1, 12, 1
     - to the frame builder
   * - ``s_link_data``, ``s_link_valid``, ``s_link_sof``
     - in
     - 64, 1, 1
     - the output port as sent, for spy capture

The generic rows of the table above stand for these ports:

.. list-table::
   :header-rows: 1
   :widths: 24 6 7 63

   * - port
     - dir
     - width
     - meaning and cycle
   * - ``s_timing_valid``, ``s_timing_bcr``, ``s_timing_ecr``,
       ``s_timing_accept``
     - in
     - 1 each
     - block timing port; ``ecr`` and ``accept`` go to the timing counter
       and are not used further
   * - ``play_enable``, ``play_length``
     - out
     - 1, 5
     - PLAY_CTRL bit 0 and PLAY_LENGTH
   * - ``play_active``
     - in
     - 1
     - PLAY_STATUS bit 0
   * - ``play_en``, ``play_we``, ``play_addr``, ``play_wdata``
     - out
     - 1, 1, 8, 64
     - playback memory access from the register port
   * - ``play_rdata``
     - in
     - 64
     - the word read, the cycle after ``play_en``

Control is split into ``bcp_pulse_control`` (timing, commit, pass line,
frame slots, counters, control and playback registers),
``bcp_pulse_control_axil`` (the AXI4-Lite handshake),
``bcp_pulse_control_tables`` (shadow and active tables, row buses) and
``bcp_pulse_control_spy`` (spy capture and its memories).

Every recorded crossing opens a pass, which travels down a line of
registers from cycle 7 to cycle 31 with its sequence number (modulo 8), its
commit flags and, from cycle 20, its slot outcome. Each event of the
crossing is taken from the line at a fixed cycle: the row bus loads at
cycles 10, 14, 15, 18 and 19, the spy decision at 10, the slot decision at
19, the marked flag and BAD_CROSSINGS at 20, the spy frame lookup at 21,
MARKED_FRAMES and DROPPED_FRAMES at 22, and the commit completion and the
spy frame count at 31. Two passes never share a cycle of the line, so a
shortened crossing needs no special handling there. A restart in phase 7 is
the earliest that leaves the crossing recorded, because one in phase 6 takes
the record's cycle. The next pass therefore starts at least seven cycles
later, and only word 7 of the older crossing's spy sample words can be cut.
The spy's clear of a second cut word is kept and is never reached.

The following behaviour is not fixed by the interface specification and
was chosen here.

- ``phase_zero`` and ``run_restart`` are high in the cycle of a restarting
  strobe (and of the first strobe after reset) through a gate from
  ``s_timing_valid``, because no register can be high in the strobe's own
  cycle. The other phase-0 cycles come from a register.
- ``sample_phase`` carries the value of the crossing in progress. It takes
  the committed value in the phase-0 cycle of the crossing after the
  target, again through a gate for a restarting strobe, and keeps it.
- The target is decided when its crossing closes in phase 5, but the commit
  is taken only with the issued record in phase 6. A restart in phase 6
  drops that record, so the commit stays armed and the new crossing, which
  has the same bunch number, becomes the target. COMMIT_STATUS and STATUS
  show armed low from the record's cycle, in which CANCEL is refused, and
  ``phase_change`` is gated by ``xing_record``.
- ``xing_record`` is decoded from ``s_timing_valid`` without a register in
  ``bcp_control_timing``, as in Burnisher-CP, so the strobe input reaches
  the pass line, the spy and the sample unit's entries in its own cycle.
- A transfer to the playback and spy registers and buffers reads the state
  of cycle H + 1 and changes the state from cycle H + 2, as Burnisher-CP's
  playback registers do. The playback memory is reached in cycle H + 2, and
  a playback word read is answered in cycle H + 3. A spy memory read is
  made in cycle H + 1 and answered in cycle H + 2. Control and channel
  registers are read and written in cycle H.
- A read answered with SLVERR returns zero data.
- ARM in the cycles between the first strobe and the first record takes the
  current bunch number as 0, the value that BUNCH reads then.
- A spy sample word whose slot cycle has ``s_word_valid`` low, and the
  words of an older crossing cut by a newer one, are stored as zero by
  clearing their written flags. A dropped slot clears the written flags of
  its ten frame words and sets a dropped flag of its frame, which reads as
  bits 32 and 33 of word 9.
- A STOP that leaves a running capture with every taken crossing already
  stored sets the done flag from cycle H + 2. The capture schedule makes
  this case unreachable.
- ``frame_marked`` changes only at the frame start of a sent slot, and
  ``frame_bunch`` holds its last value between frames.

Top (``bcp_pulse_top``)
~~~~~~~~~~~~~~~~~~~~~~~

The top holds no logic. Its ports are those of the interface specification,
with 16-bit AXI4-Lite addresses, and it connects the six units port to port
by the tables above. The sample unit's ``m_word_*`` drive the filter's
``s_word_*``, and ``m_word_valid`` and ``m_spy_word`` also go to control.
Each ``m_peak_*``, ``m_calib_*`` and ``m_tower_*`` bus drives the matching
``s_*`` bus of the next unit, and the peak finder's ``m_choice`` returns to
the filter's ``s_choice``. The frame builder's link outputs drive the block
port and control's ``s_link_*``. The file list ``rtl/bcp_pulse.f`` names the
one-port RAM wrapper with its model, ``bcp_crc32_d64`` and
``bcp_control_timing`` ahead of the six units.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - memory
     - logical size
     - implementation
   * - channel state
     - 48 x 99 bits
     - flops, six rings of ten entries in the filter
   * - channel tables, shadow and active
     - 2 x 48 x 92 bits
     - flops in control
   * - playback
     - 200 x 64
     - ``bcp_ram_1p`` 256 x 64 (one fakeram_256x64)
   * - spy sample words
     - 200 x 64
     - ``bcp_ram_1p`` 256 x 64
   * - spy frame words
     - 250 x 64
     - ``bcp_ram_1p`` 256 x 64

The three memories are declared 256 deep because the wrapper maps only
256-deep and 64-deep arrays onto macros; a 200-deep instance would stay in
flops. Each is reached either by the data path or by the register port, never
both at once, because control refuses register access while the data path
uses it, so the one-port wrapper is enough.

Verification
------------

The fixed output cycle is proved by the ``prove`` task of
``formal/latency/pulse.sby``, which ``make formal`` runs with the other
proofs. The harness wraps ``bcp_pulse_top``, keeps its own record of the
local crossings from the timing strobes and the CONTROL writes by the rules of
the interface specification (sections Crossings and timing, and Output frame),
with no record for a crossing whose restarting strobe arrives in its phase 6,
and asserts in every cycle that ``m_link_sof`` is high exactly in cycle
``P0(m) + 22`` of every recorded crossing m from the fourth after reset on,
unless that slot begins less than ten cycles after the last one sent, that
``m_link_valid`` is high exactly in the ten cycles from there, and that
``m_link_data`` is zero while ``m_link_valid`` is low. Reset can come in any
cycle after the first, the register master holds each valid and its payload
until the ready, and samples and every other register access (SAMPLE_PHASE,
commits, playback, spy capture, tables) are free, so the result holds for
every setting. The tower bus, ``frame_bunch`` and ``frame_marked`` are cut to
free values, because they reach only the contents of frame words, so the
filter, peak finder, calibration unit, tables and memories leave the model.
The proof is unbounded (``abc pdr``) and its task target
(``$(BUILD_DIR)/formal/latency.pulse.prove.result``) took 35 s beside one
simulator bench on a shared machine. Which crossing's frame a slot carries,
and the frame's contents, are left to the testbench.
