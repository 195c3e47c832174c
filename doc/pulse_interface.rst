Pulse processor interface specification
=======================================

The pulse processor (``bcp_pulse_top``) is a companion block of Burnisher-CP.
It takes the digitized pulses of 48 calorimeter channels, one 10-bit sample
per channel and crossing, filters each channel, finds the crossing in which
each pulse peaks, converts the peak to a 10-bit tower ET and sends one tower
link frame per crossing in exactly the format that a Burnisher-CP tower link
receives. One pulse processor drives one tower link, so twelve of them feed
one Burnisher-CP. Burnisher-CP itself is not changed by the pulse processor.

This document specifies everything that is seen at the ports and in the
registers, and is the reference for the testbench and the reference model.
Where it refers to the Burnisher-CP interface specification, that document is
cited by section.

Ports
-----

There is one clock and one synchronous, active-low reset. Every input is
sampled on the rising edge of ``clk``, and every output changes only after
it, except the AXI4-Lite ready and valid outputs, which follow ``rst_n``
(section Reset).

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 400.8 MHz clock, ten cycles per bunch crossing
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_timing_valid``
     - in
     - 1
     - timing strobe, one per crossing, marks phase 0
   * - ``s_timing_bcr``
     - in
     - 1
     - bunch-counter reset, read with the strobe
   * - ``s_timing_ecr``
     - in
     - 1
     - event-counter reset; accepted and ignored
   * - ``s_timing_accept``
     - in
     - 1
     - trigger accept; accepted and ignored
   * - ``s_sample_data``
     - in
     - 64
     - sample word
   * - ``s_sample_valid``
     - in
     - 1
     - a sample word is present
   * - ``s_sample_sof``
     - in
     - 1
     - word 0 of a crossing (meaningful only with valid)
   * - ``m_link_data``
     - out
     - 64
     - tower link frame word; zero between frames
   * - ``m_link_valid``
     - out
     - 1
     - a frame word is present; never stalled
   * - ``m_link_sof``
     - out
     - 1
     - word 0 of a frame
   * - ``s_axil_*``
     - in/out
     -
     - AXI4-Lite slave: 16-bit byte addresses, 32-bit data, ``awaddr``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``,
       ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``

The timing port is Burnisher-CP's, so one timing fan-out serves both blocks.
``m_link_data``, ``m_link_valid`` and ``m_link_sof`` connect directly to one
link of Burnisher-CP's ``s_link_*``.

The AXI4-Lite port follows Burnisher-CP's rules: ``wstrb`` is ignored and
every write writes the whole register, the two low address bits are ignored,
and the address and data of a write are taken together in one cycle in which
``awvalid``, ``awready``, ``wvalid`` and ``wready`` are all high. That cycle
is the handshake cycle H of the write.

Reset
-----

From the first clock edge at which ``rst_n`` is sampled low until it is
sampled high again, the block accepts no transfer. Outputs take their reset
values no later than the cycle after that edge: ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low, ``s_axil_bvalid``,
``s_axil_rvalid``, ``m_link_valid`` and ``m_link_sof`` are low,
``m_link_data`` is zero, and sample words and timing strobes are ignored.
The AXI4-Lite ready and valid outputs are gated by ``rst_n`` itself, so they
are already low in the cycle in which ``rst_n`` is low, before the edge that
samples it. AXI4-Lite allows this.
Reset returns every register to the value in the register map, clears every
counter and the channel state, forgets the timing phase, cancels a pending
commit, returns the sample input to the port and ends any spy capture with
the done flag clear. Memory contents are not cleared, and a playback or spy
word that has not been written since reset reads, and plays, as zero. From the
first cycle after reset the ready outputs may rise, and a transfer presented
in that cycle is accepted by the normal handshake.

A frame that was being sent when reset began stops in the cycle after the
first reset cycle. Burnisher-CP's receiver sees the cut frame as a framing
error, drops lock and serves probation. The first frame after reset is that
of the first crossing, three crossings after the first strobe (section
Output frame).

The block has one clock domain and one hardware reset. The timing resync and
the bunch-counter reset are described with the timing.

Crossings and timing
--------------------

A bunch crossing is ten cycles, and the local timing follows Burnisher-CP's
section Crossings and timing exactly. The first timing strobe after reset
sets the phase: the cycle in which ``s_timing_valid`` is high is phase 0 of
the first local crossing. ``P0(n)`` is the phase-0 cycle of local crossing
*n*. Every strobe belongs to the crossing whose phase 0 is nearest (phases 1
to 5 to the current crossing, 6 to 9 to the next). A strobe that is not in
phase 0 does not move the phase and adds one to the timing-error count, and so
does a crossing to which no strobe is assigned, which is counted at the end of
its cycle ``P0(n) + 5``. A crossing is recorded in its cycle ``P0(n) + 6``,
unless a restarting strobe arrives in that cycle (see Timing resync below).
Only recorded crossings are local crossings in the rest of this document. The
local crossings are numbered in order, and n + 1 is always the next recorded
crossing after n.

The bunch number of the first crossing is 0, and each later crossing takes the
previous one plus one, modulo 3564, or 0 when its strobe bits include
``bcr``. A ``bcr`` in a crossing whose predecessor's bunch number is not 3563
moves the count and adds one to the timing-error count, except in the first
crossing begun by a restarting strobe, where the restart was commanded and no
error is counted. It changes nothing
else in the pulse processor: the frames of that crossing and later carry the
new count, as Burnisher-CP expects of a link source in its section
Bunch-counter reset inside the orbit.

*Timing resync.* A write of CONTROL bit 0 with handshake cycle H makes the
first strobe presented in cycle H + 1 or later, in whatever phase it comes,
phase 0 of a new crossing (the restarting strobe, in cycle Q). A crossing that
it ends before its phase 6 is not recorded, and the new crossing takes the
bunch number after that of the latest recorded crossing, as in Burnisher-CP.
This includes a restarting strobe in cycle
``P0(n) + 6``: that cycle is phase 0 of the new crossing, so crossing n never
reaches its phase 6 and has no record, although it was closed at the end of
``P0(n) + 5``. A missing strobe and a ``bcr`` that moves the count in such a
crossing stay counted as timing errors, because they are counted at its close.
A crossing ended unrecorded has no sample slot results, is never bad, has no
frame and no frame slot, and is never captured by the spy. A recorded crossing
that the resync ends in its phases 7 to 9 is *shortened*. Recorded crossings
are therefore at least seven cycles apart. A restarting strobe in phase 0
shortens nothing, but it still begins a new run.

*Runs.* A run is a sequence of consecutive local crossings that begins with
the first crossing after reset, with a crossing begun by a restarting strobe,
or with the first crossing whose samples come from the other source after a
playback switch (section Playback), and lasts until the next such crossing.
The filter sees only samples of the run: samples of a crossing before the run
count as zero, as if they came before the first crossing after reset, and a
crossing of another run is never used.

Sample input
------------

Each local crossing has a sample slot of ten cycles that begins in cycle
``P0(n) + SP``, where SP is the crossing's SAMPLE_PHASE (0 to 9). Slot cycle
i is cycle ``P0(n) + SP + i``. A slot ends early where the next crossing's
slot begins, and at a restarting strobe: cycles from Q on belong to the
slots of the new run. A cycle in no slot is ignored.

The eight sample words of crossing n occupy slot cycles 0 to 7, word w in slot
cycle w. Word w carries channels 6w to 6w + 5, channel 6w + j in bits
10j + 9 : 10j, in the slot layout of a tower link word. Bits 63:60 are
ignored. A sample is unsigned, 0 to 1023, and a sample of 1023 is saturated.

A local crossing is *bad* when any of the following holds:

- in one of slot cycles 0 to 7 ``s_sample_valid`` is low (missing or short
  words);
- ``s_sample_sof`` is low with the word in slot cycle 0, or high with a word
  in slot cycles 1 to 7 (words out of phase);
- ``s_sample_valid`` is high in slot cycle 8 or 9 (doubled words, or words
  early for the next crossing);
- it is shortened by a timing resync;
- a restarting strobe comes in cycle ``P0(n) + SP + 7`` or earlier, after the
  crossing began, so its slot is cut before its last word;
- a commit changes SAMPLE_PHASE and n is the target crossing or the one after
  it (section Configuration and commit).

Every sample of a bad crossing is taken as zero by the filter and by the
saturated-pulse rule, and every frame whose window holds the bad crossing is
marked (section Bad data). Each bad crossing adds one to BAD_CROSSINGS. The
slot of a crossing that a timing resync ends unrecorded is not checked, and
its words are ignored.
While playback replaces the port, the played words always pass the slot
checks. Sample words before the first strobe after reset are ignored.

Filter
------

For each channel, output crossing n has

.. code-block:: text

   f(n) = c0 x(n-2) + c1 x(n-1) + c2 x(n) + c3 x(n+1) + c4 x(n+2)

where x(k) is the channel's sample of crossing k and c0 to c4 are the
channel's coefficients, signed 6-bit integers (-32 to 31). The sum is exact:
every product lies in -32,736 to 31,713 and f(n) in -163,680 to 158,565, so
f(n) is held as a signed 19-bit value with no rounding, limit or wrap. f(n) is
computed with the coefficients of output crossing n (section Configuration
and commit).

Peak rule
---------

Crossing n is a peak of a channel when

.. code-block:: text

   f(n) > f(n-1)  and  f(n) >= f(n+1)

A flat top of two or three equal filter values gives exactly one peak, at the
first of the equal values.

Calibration
-----------

A peak's ET is computed from f(n) and the channel's PEDESTAL (signed 19-bit),
GAIN (unsigned 12-bit) and NOISE_CUT (unsigned 10-bit) of output crossing n:

.. code-block:: text

   excess = max(0, f(n) - PEDESTAL)               0 to 420,709, 19 bits
   q      = floor(excess * GAIN / 4096)           the product is 31 bits
   ET     = min(q, 1023)
   ET     = 0 when ET < NOISE_CUT

The difference f(n) - PEDESTAL lies in -425,823 to 420,709 and is formed in
20 bits before the clamp, because 19 bits would wrap a large f(n) over a
negative PEDESTAL to a negative value. PEDESTAL is the filtered pedestal, the
pedestal of the samples times the sum of the channel's coefficients. A crossing that is not a peak has ET 0, and the
saturated-pulse rule below takes precedence over both.

Saturated pulses
----------------

A saturated sample makes the filter wrong, so a saturated pulse is identified
from its leading edge instead. The saturated samples of a channel form runs:
a saturated sample within three crossings of the last saturated sample of a
run extends that run, so two runs are always at least four crossings apart.
Let s be the first and e the last saturated crossing of a run. Then s is
saturated and none of x(s-3), x(s-2) and x(s-1) is.

The run's tower is crossing s when

.. code-block:: text

   x(s-1) > SAT_HIGH  and  x(s-2) > SAT_LOW

with the thresholds of output crossing s, and crossing s + 1 otherwise. The
choice is made once, at crossing s, and is carried to s + 1, so a change of
the thresholds between s and s + 1 never loses or doubles the tower. The
chosen crossing has ET 1023, whatever the filter, the calibration and
NOISE_CUT give. Every other crossing from s - 2 to e + 2 has ET 0, and the
filter's peaks among them are suppressed. Equivalently, crossing n has ET 0
when any of x(n-2) to x(n+2) is saturated, unless n is the chosen crossing of
a run. Two runs never claim each other's crossings: with e and the next run's
s' = e + 4, crossing e + 2 belongs to both ranges and has ET 0, and neither
chosen crossing lies in the other run's range.

SAT_HIGH and SAT_LOW are unsigned 10-bit per channel. Because x(s-1) and
x(s-2) are never saturated, a SAT_HIGH of 1022 or 1023 always chooses s + 1.

Bad data
--------

The peak test of crossing n reads f(n-1) to f(n+1), which use the samples of
crossings n-3 to n+3. A tower chosen at s + 1 also depends on x(s - 3),
because that sample decides whether s begins a run, so crossing n reads
samples as far back as n - 4. Output crossing n is *marked* when

- any crossing from n - 4 to n + 3 is bad;
- any crossing from n - 4 to n + 3 is not in n's run, which holds for the
  first four crossings of every run and the last three of every run that a
  timing resync or playback switch ends; or
- a commit changes a coefficient and n is its target T or T - 1 (section
  Configuration and commit).

A marked crossing has ET 0 in every channel, and its frame is sent with word
9 holding the complement of its CRC. Burnisher-CP's receiver then counts a
CRC error, zeroes the link for that crossing alone with its zeroed-link mask
bit and link-error flags set, and uses the next clean frame. A bad crossing
therefore never reaches Burnisher-CP as clean zeros. The CRC-bad frame does
not load or move the receiver's expected bunch number. Every marked frame
that is sent adds one to MARKED_FRAMES, so software can tell the marked
frames from link errors by comparing that count with Burnisher-CP's CRC error
count of the link.

A channel whose CHANNEL_ENABLE bit 0 is clear (masked) has ET 0 in every
crossing. The filter, peak and saturation rules still run on its samples and
have no visible effect.

Output frame
------------

The frame of crossing n is a tower link frame of Burnisher-CP's section Link
frames:

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - bunch number of crossing n; bits 63:12 zero
   * - 1 to 8
     - 59:0
     - six ETs, channel 6(w-1) + j in bits 10j + 9 : 10j of word w;
       bits 63:60 zero
   * - 9
     - 31:0
     - CRC-32 of words 0 to 8, or its complement when the frame is marked;
       bits 63:32 zero

The CRC is that of Burnisher-CP's section CRC-32. With the check frame of
that section, word 9 of a clean frame is 0x00000000AF4881B8 and that of a
marked frame 0x0000000050B77E47.

*Frame slots.* Every local crossing m has a frame slot that begins in cycle
``P0(m) + 22``. The slot of crossing m carries the frame of crossing m - 3,
word k in cycle ``P0(m) + 22 + k`` (k = 0 to 9), with ``m_link_valid`` high
in the ten cycles and ``m_link_sof`` high with word 0. The frame of crossing n
therefore starts in cycle

.. code-block:: text

   P0(n + 3) + 22

for every crossing and every setting. The slots of the first three crossings
after reset carry no frame, so frames are sent for every crossing from the
first one after reset. A slot that would begin less than ten cycles after the
previous slot that was sent is dropped: its frame is not sent, the port is
idle in its place, and DROPPED_FRAMES counts one. A slot is only dropped when
the crossing before it was shortened by a timing resync, and the frame it
would have carried is then always a marked one. Frames therefore never
overlap, and Burnisher-CP sees at most a missing frame, never a framing
error, from a resync.

*Latency.* The last sample that the frame of crossing n depends on is word 7
of crossing n + 3, in cycle ``P0(n + 3) + SP + 7``. Word 0 of the frame
leaves 15 - SP cycles later: 15 cycles at SAMPLE_PHASE 0 and 6 cycles at
SAMPLE_PHASE 9, within the target of 16 cycles at every setting. The output
cycle does not depend on SAMPLE_PHASE because the block waits for the latest
phase. The pipeline from the registered sample word to the output register
is 13 stages, each with at most one multiply or one level of two-input adders
or comparators (the schedule is in the pulse processor design document).

*Burnisher-CP's release latency.* With the two blocks on one timing
distribution and a link delay of d cycles, word w of the frame of crossing B
reaches Burnisher-CP in cycle ``P0(B) + 52 + d + w``. The frame is released
intact when Burnisher-CP's LATENCY is at least 55 + d.

Configuration and commit
------------------------

The channel tables (COEF, PEDESTAL, CALIB, SAT and CHANNEL_ENABLE of every
channel) and SAMPLE_PHASE are shadowed: software writes and reads the shadow,
and the logic uses an active copy. A commit copies every shadow to its
active copy, as in Burnisher-CP, and the shadow keeps its contents.

1. Software writes COMMIT_TARGET with a bunch number T and writes ARM. ARM is
   refused with SLVERR if a commit is pending, if the phase is not set, if T
   is above 3563, or if ``(T - current) mod 3564 < 2``, where current is the
   bunch number of the latest recorded crossing.
2. From ARM until the commit completes, the commit is pending, and every
   write to a shadowed register is refused with SLVERR and changes nothing.
3. The target is the first local crossing with bunch number T whose record is
   made in cycle H + 2 or later, H being the handshake cycle of the ARM. A
   crossing with bunch number T that a timing resync ends unrecorded is not
   the target, so the commit stays armed, and the new crossing, which takes
   bunch number T unless its strobe carries ``bcr``, becomes the target.
4. The commit is defined by output crossing. Every output crossing from T on
   is computed entirely with the new tables: its f values, its peak test,
   its saturated-run choice, its calibration and its channel enables. Every
   output crossing before T is computed entirely with the old tables. Each
   f(k) is computed once, with the coefficients of output crossing k, so the
   peak tests of T - 1 and T would need filter outputs under both sets. When
   the shadow coefficients differ from the active ones in any bit of any
   channel, crossings T - 1 and T are therefore marked, and only those two.
   A commit that changes no coefficient marks nothing.
5. A saturated run whose first crossing s is T - 1 makes its choice with the
   old SAT_HIGH and SAT_LOW and carries it to T. Its tower, at T - 1 or T,
   has ET 1023 in either case.
6. SAMPLE_PHASE is a property of the sample slots rather than of an output
   crossing. The slot of crossing T uses the old value and the slots of
   T + 1 and later the new one. When the value changes, crossings T and T + 1
   are bad, so the source may switch its phase on either of them. Output
   crossings T - 3 to T + 5 are then marked, and every output crossing that
   is not marked uses samples taken at one phase. A source that switches at
   T to an earlier phase sends T's words in slot cycles of T - 1 (section
   Sample input), so T - 1 is bad as well and T - 4 is marked too.
7. The commit completes in cycle C = ``P0(T + 3) + 31``, when word 9 of the
   frame of crossing T leaves (or would leave, if the slot is dropped).
   COMMIT_STATUS then shows it done: a shadow write whose handshake is in
   cycle C or earlier is refused, and one in cycle C + 1 or later is
   accepted.

CANCEL removes an armed commit whose target crossing has not been recorded.
A CANCEL whose handshake is in cycle ``P0(T) + 5`` or earlier removes it, and
from cycle ``P0(T) + 6`` until completion CANCEL is refused with SLVERR.
CANCEL with nothing pending does nothing and answers OKAY.

Playback and spy capture
------------------------

A register transfer to the playback and spy registers and buffers whose
handshake is in cycle H acts in cycle H + 1.

Playback
~~~~~~~~

The playback buffer holds up to 25 crossings of sample words, 200 words of 64
bits, pattern crossing c in words 8c to 8c + 7. When PLAY_CTRL bit 0 is high
in the first cycle of a crossing's slot, the whole slot is played instead of
taken from the port: pattern word 8c + w in slot cycle w, with valid in slot
cycles 0 to 7 and start-of-frame in cycle 0, and nothing in cycles 8 and 9.
A PLAY_CTRL write with handshake cycle H that changes bit 0 switches from the
slot whose first cycle is H + 2 or later. The first played slot after a
switch plays pattern crossing 0, each played slot the next one, and pattern
crossing PLAY_LENGTH - 1 is followed by 0 again. While a slot is played, the
port is ignored.

The first crossing whose slot comes from the other source, after a switch in
either direction, begins a new run (section Crossings and timing), so the
frames whose window straddles the switch are marked and no frame mixes port
and played samples. A switch happens only between slots, never inside one.

PLAY_STATUS bit 0 (active) is set in cycle ``P0(k) + SP + 1`` when the slot of
crossing k is played and cleared in the same cycle of the first slot that is
not, and reset clears it. While PLAY_CTRL bit 0 or PLAY_STATUS bit 0 is set,
playback buffer words and PLAY_LENGTH can be neither read nor written: such
an access is refused with SLVERR and changes nothing.

A buffer word is reached as two registers, the low half (bits 31:0) and the
high half (bits 63:32). A write of a low half is held in a holding register,
and a write of a high half writes the whole word, the held low half with the
written high half. The holding register is 0 after reset. A read of either
half returns the stored word, and a word that has not been written since reset
reads and plays as zero.

Spy capture
~~~~~~~~~~~

A capture records, for SPY_CROSSINGS consecutive local crossings (1 to 25),
the eight sample words of each crossing and its own frame, which is sent in
the slot three crossings later.
Crossing k + i of a capture that starts with crossing k is stored in spy
sample words 8i to 8i + 7 and spy frame words 10i to 10i + 9.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - buffer word
     - bits
     - content
   * - sample 8i + w
     - 59:0
     - the data of slot cycle w as used (port or played), zero when valid
       was low or the slot was cut before it
   * - sample 8i + w
     - 60
     - ``s_sample_valid`` in slot cycle w (1 for a played word)
   * - sample 8i + w
     - 61
     - ``s_sample_sof`` with valid in slot cycle w
   * - sample 8i + w
     - 62
     - the slot was played
   * - sample 8i + w
     - 63
     - zero
   * - frame 10i + j
     - 63:0
     - word j (0 to 9) of the frame of crossing k + i as sent
   * - frame 10i + 9
     - 32
     - the frame was marked
   * - frame 10i + 9
     - 33
     - the frame's slot was dropped; bit 32 is then set, because such a
       frame is always marked, and words 10i to 10i + 8 and bits 31:0 of
       word 10i + 9 are zero

*Arming.* A SPY_CTRL write with ARM arms a capture with the bunch number in
SPY_START. The start crossing k is the first local crossing with that bunch
number whose record is made in cycle H + 2 or later. ARM clears the done
flag, the count of captured crossings and the bunch number field of
SPY_STATUS. ARM is refused with SLVERR while a capture is armed or running,
and SPY_START and SPY_CROSSINGS cannot be written while a capture is armed or
running (SLVERR).

*Running.* A capture of crossings k to l = k + SPY_CROSSINGS - 1 is armed
until cycle ``P0(k) + 10`` and running from cycle ``P0(k) + 11`` to cycle
``P0(l + 3) + 31``. SPY_STATUS bits 27:16 hold the bunch number of crossing k
from cycle ``P0(k) + 11``. The count of captured crossings includes crossing
x from cycle ``P0(x + 3) + 32``, and the done flag is set in cycle
``P0(l + 3) + 32``. While a capture is running, every read of a spy buffer is
refused with SLVERR. Writes to the spy buffers are always refused. A spy word
that no capture has written since reset reads as zero, and words beyond those
of the last capture keep what an earlier capture stored.

*Stopping.* A SPY_CTRL write with STOP, acting in cycle H + 1, ends an armed
capture that is not yet running with nothing stored and the done flag clear.
It ends a running capture after the crossings whose first sample word was
stored in cycle H + 1 or earlier (the first sample word of crossing x is
stored in cycle ``P0(x) + 11``), which are completed with their frames, and
the done flag is set when the last of those frames is stored. STOP with no
capture armed or running, or a SPY_CTRL write with neither bit set, does
nothing and answers OKAY. A write with both bits set is refused with SLVERR.

Counters and errors
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - counter
     - counts
   * - TIMING_ERRORS
     - strobes out of phase, crossings without a strobe, and ``bcr`` that
       moves the count, as in Burnisher-CP
   * - BAD_CROSSINGS
     - bad local crossings, whatever the reason, from cycle ``P0(m) + 21`` of
       bad crossing m
   * - MARKED_FRAMES
     - frames sent with the CRC complemented, from the cycle after their
       word 0
   * - DROPPED_FRAMES
     - frame slots dropped after a shortened crossing, from the cycle after
       the dropped word 0 cycle

Every counter is 16 bits, saturates at 65535, and is cleared by any write.
A write in the cycle in which the counter counts leaves it at 1. Each counter
also sets its bit of ERROR_STATUS in the cycle in which it counts, and the
bit stays set until software writes one to it.

Register map
------------

Every address not listed answers SLVERR to reads and writes. A range check
applies to the whole written word, so bits above a checked field must be
zero. Only SAMPLE_PHASE, PLAY_LENGTH, SPY_START and SPY_CROSSINGS have a
range check. In every other register bits outside the named fields are
ignored on writes and read as zero, and every value of a field is accepted
except both bits of COMMIT_CTRL or SPY_CTRL together. A PEDESTAL write of
0xFFFFF000 therefore stores -4096 and reads back as 0x0007F000. Access types: RW read and write, RO read only (writes are refused with
SLVERR), WO write only (reads return 0), W1C write one to clear, CLR any write
clears. Shadowed registers are marked S and are refused with SLVERR while a
commit is pending.

Control, base 0x0000:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x42435050
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - interface version 1.0
   * - 0x008
     - CONTROL
     - WO
     - 0
     - bit 0 timing resync
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 phase set, bit 1 commit armed, bit 2 commit pending
   * - 0x010
     - BUNCH
     - RO
     - 0
     - 11:0 bunch number of the latest recorded crossing
   * - 0x014
     - TIMING_ERRORS
     - CLR
     - 0
     - 15:0
   * - 0x018
     - COMMIT_TARGET
     - RW
     - 0
     - 11:0 target bunch number; refused while pending
   * - 0x01C
     - COMMIT_CTRL
     - WO
     - 0
     - bit 0 ARM, bit 1 CANCEL (both set: refused)
   * - 0x020
     - COMMIT_STATUS
     - RO
     - 0
     - bit 0 armed (target not yet recorded), bit 1 pending, 15:8 commits
       completed modulo 256
   * - 0x024
     - ERROR_STATUS
     - W1C
     - 0
     - bit 0 timing error, bit 1 bad crossing, bit 2 marked frame, bit 3
       dropped frame slot
   * - 0x028
     - BAD_CROSSINGS
     - CLR
     - 0
     - 15:0
   * - 0x02C
     - MARKED_FRAMES
     - CLR
     - 0
     - 15:0
   * - 0x030
     - DROPPED_FRAMES
     - CLR
     - 0
     - 15:0
   * - 0x034
     - SAMPLE_PHASE
     - RW S
     - 0
     - 3:0 phase of sample word 0, 0 to 9; other values refused
   * - 0x03C
     - SCRATCH
     - RW
     - 0
     - free for software

Playback and spy, base 0x0100:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x100
     - PLAY_CTRL
     - RW
     - 0
     - bit 0 play the buffer instead of the port
   * - 0x104
     - PLAY_STATUS
     - RO
     - 0
     - bit 0 active
   * - 0x108
     - PLAY_LENGTH
     - RW
     - 1
     - 4:0 pattern crossings, 1 to 25; other values refused; refused while
       PLAY_CTRL bit 0 or PLAY_STATUS bit 0 is set
   * - 0x110
     - SPY_CTRL
     - WO
     - 0
     - bit 0 ARM, bit 1 STOP (both set: refused)
   * - 0x114
     - SPY_START
     - RW
     - 0
     - 11:0 bunch number of the start crossing, 0 to 3563; other values
       refused
   * - 0x118
     - SPY_CROSSINGS
     - RW
     - 1
     - 4:0 crossings to capture, 1 to 25; other values refused
   * - 0x11C
     - SPY_STATUS
     - RO
     - 0
     - bit 0 armed, bit 1 running, bit 2 done, 12:8 crossings captured, 27:16
       bunch number of the first captured crossing

Channel c (0 to 47), base 0x1000 + 0x20 c, all shadowed:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - COEF
     - RW S
     - 0x0A55F4C2
     - c0 in 5:0, c1 in 11:6, c2 in 17:12, c3 in 23:18, c4 in 29:24, each
       signed 6-bit (reset 2, 19, 31, 21, 10)
   * - 0x04
     - PEDESTAL
     - RW S
     - 2656
     - 18:0 signed 19-bit two's complement
   * - 0x08
     - CALIB
     - RW S
     - 68
     - 11:0 GAIN, 25:16 NOISE_CUT (reset 68 and 0)
   * - 0x0C
     - SAT
     - RW S
     - 0x0190003C
     - 9:0 SAT_LOW, 25:16 SAT_HIGH (reset 60 and 400)
   * - 0x10
     - CHANNEL_ENABLE
     - RW S
     - 1
     - bit 0 channel enabled

Buffers, one register per half word (low half at 8i, high half at 8i + 4):

.. list-table::
   :header-rows: 1
   :widths: 22 24 10 44

   * - range
     - name
     - access
     - words
   * - 0x2000 to 0x263C
     - PLAY_BUF_LO, PLAY_BUF_HI
     - RW
     - playback words 0 to 199
   * - 0x3000 to 0x363C
     - SPY_SAMPLE_LO, SPY_SAMPLE_HI
     - RO
     - spy sample words 0 to 199
   * - 0x4000 to 0x47CC
     - SPY_FRAME_LO, SPY_FRAME_HI
     - RO
     - spy frame words 0 to 249

The register header ``include/bcp_pulse_regs.h`` gives these addresses,
fields and reset values for software.

The pulse shape
---------------

The testbench draws pulses from one fixed shape. A pulse of amplitude A
(in ADC counts) that peaks in crossing p adds ``floor(A h(k) / 64)`` to the
sample of crossing p + k:

.. list-table::
   :header-rows: 1

   * - k
     - -2
     - -1
     - 0
     - 1
     - 2
     - 3
   * - h(k)
     - 4
     - 40
     - 64
     - 44
     - 20
     - 6

and nothing outside k = -2 to 3. A sample is the pedestal (32 ADC counts
unless a test states otherwise), plus the contributions of every pulse that
covers the crossing, plus the test's noise, limited to 0 to 1023. Pulses may
overlap.

The reset values of the channel tables form a matched filter for this shape
with the default pedestal. The coefficients (2, 19, 31, 21, 10) follow h(-2)
to h(2), and their sum is 83, so PEDESTAL is 32 x 83 = 2656. An isolated
pulse gives f(p) - PEDESTAL = 3876 A / 64 before the rounding of the samples,
and a GAIN of 68 makes the ET close to A. For A = 500 the samples from p - 2
to p + 3 are 63, 344, 532, 375, 188 and 78, f(p - 1), f(p) and f(p + 1) are
26847, 32909 and 27149, and the ET of crossing p is
floor(30253 x 68 / 4096) = 502. For A = 1200 crossing p is the first
saturated sample, x(p - 1) = 782 is above SAT_HIGH (400) and x(p - 2) = 107
above SAT_LOW (60), so crossing p has ET 1023. The shape has no sample at
p - 3, so when crossing p - 1 is the first saturated one, x(p - 3) is at the
pedestal, below SAT_LOW, and crossing p is chosen again.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - AXI4-Lite write and read presented in the same cycle
     - the write is performed first; a read of the same address returns the
       new value (for PLAY_BUF_LO see below)
   * - table or SAMPLE_PHASE write while a commit is pending
     - SLVERR, nothing changes
   * - ARM while a commit is pending
     - SLVERR
   * - CANCEL after the target crossing is recorded
     - SLVERR, the commit proceeds
   * - commit that changes a coefficient, with a pulse peaking in T - 1 or T
     - frames T - 1 and T are marked and the peak is lost; T - 2 and T + 1
       are computed entirely with the old and the new set
   * - commit that changes only PEDESTAL, GAIN, NOISE_CUT, SAT_HIGH, SAT_LOW
       or CHANNEL_ENABLE, with a peak in T - 1 or T
     - no frame is marked; a peak in T - 1 uses the old values and one in T
       the new ones
   * - commit whose target T is the first crossing s of a saturated run, or
       s + 1
     - the choice is made at s with the thresholds of s (new for s = T, old
       for s = T - 1) and carried to s + 1; the run gives exactly one tower
       of 1023
   * - commit that changes SAMPLE_PHASE
     - crossings T and T + 1 are bad, frames T - 3 to T + 5 are marked, and
       slots from T + 1 on use the new phase
   * - timing resync during a sample slot
     - the slot ends at the restarting strobe; a recorded crossing is bad when
       the strobe comes by its slot cycle 7 or shortens it; the new run's
       first slot begins at Q + SP; frames of the last three recorded
       crossings of the old run and the first four of the new one are marked
   * - timing resync strobe in phases 1 to 6
     - the crossing it ends is not recorded: its words are ignored, it is
       neither bad nor counted in BAD_CROSSINGS, and it has no frame slot;
       the new crossing takes its bunch number, and an armed commit or spy
       capture whose start it would have been starts with the new crossing
       when that has the same bunch number
   * - timing resync that shortens a crossing (phases 7 to 9)
     - the crossing is bad; the next frame slot, under ten cycles after the
       last, is dropped and counted
   * - timing resync strobe in phase 0
     - no crossing is shortened and no slot is dropped, but a new run begins;
       at SAMPLE_PHASE 3 or more the strobe comes by slot cycle 7 of the
       crossing before it, which is therefore bad
   * - ``bcr`` in a crossing that follows a bunch number other than 3563
     - bunch number 0, one timing error (none in the first crossing of a
       timing resync), no new run; frames of that crossing and later carry
       the new count
   * - two strobes assigned to one crossing
     - their bits are ORed
   * - PLAY_CTRL bit 0 changed in mid-traffic
     - the slot whose first cycle sees the change is the first from the new
       source and begins a new run; no slot mixes sources
   * - PLAY_CTRL bit 0 set and cleared again between two slots
     - nothing happens
   * - playback buffer or PLAY_LENGTH access while PLAY_CTRL bit 0 or
       PLAY_STATUS bit 0 is set
     - SLVERR, nothing changes
   * - PLAY_BUF_LO write and read of the same word in one cycle
     - the write only loads the holding register, so the read returns the
       stored word
   * - sample words on the port while the slot is played
     - ignored
   * - spy ARM while a capture is armed or running
     - SLVERR, the capture goes on
   * - spy buffer read while a capture is running, or any spy buffer write
     - SLVERR
   * - counter written while counting
     - reads 1
   * - a crossing marked for several reasons
     - one marked frame, counted once; a bad crossing is counted once in
       BAD_CROSSINGS whatever number of reasons make it bad
   * - sample words before the first strobe after reset
     - ignored
   * - reset in mid-crossing or mid-frame
     - the frame in progress stops in the cycle after the first reset cycle;
       registers, tables and counters return to their reset values, the
       channel state is cleared, a pending commit is cancelled, playback
       returns to the port and a capture ends with the done flag clear; the
       first frame after reset is that of the first new crossing, in the
       slot of the crossing three later, and is marked
   * - register access in the first cycle after reset
     - accepted by the normal handshake; a read returns the reset value of
       the register map (ID 0x42435050, COEF 0x0A55F4C2, PEDESTAL 2656,
       CALIB 68, SAT 0x0190003C, CHANNEL_ENABLE 1, SAMPLE_PHASE 0); a write
       to a shadowed register is accepted, because no commit is pending
