Control
-------

The control unit (``bcp_control``) holds the register interface, the local
timing, the commit scheduler, test-pattern playback and spy capture.
``bcp_control_axil`` is the AXI4-Lite slave and the register-bus master,
``bcp_control_timing`` keeps the local phase and issues the crossing records,
``bcp_control_play`` and ``bcp_control_spy`` hold the playback and spy
buffers, and ``bcp_control`` itself holds the control registers, the commit
state and the error summary. The 48 buffers, a playback and a spy buffer for
each of the 24 links, are the only memories of the unit.

Register access
~~~~~~~~~~~~~~~

The slave takes one transfer at a time. In its idle state all ready outputs
are low. When it sees ``awvalid`` and ``wvalid`` together it raises
``awready`` and ``wready`` for the next cycle, so the address and the data
are always accepted in the same cycle. Otherwise, if ``arvalid`` is high, it
raises ``arready``. A write that is presented together with a read is
therefore taken first, and the read is taken after the write response. Byte
strobes and the two low address bits are ignored.

The cycle of the address handshake is also the cycle in which the transfer is
decoded. A control register is read or written in that cycle, so a read
returns the value the register holds in that cycle and a write takes effect
at its end. The response follows in the next cycle and is held until
``bready`` or ``rready``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - byte address
     - destination
     - note
   * - 0x00000 to 0x00FFF
     - control registers
     - unlisted offsets answer SLVERR
   * - 0x01000 to 0x01FFF
     - receivers (``reg_sel`` bit 0)
     - SLVERR without a request when bits 11:6 are 24 or more
   * - 0x02000 to 0x02FFF
     - aligner (bit 1)
     -
   * - 0x03000 to 0x03FFF
     - side aligner (bit 11)
     -
   * - 0x04000 to 0x05FFF
     - mapper (bit 2)
     -
   * - 0x06000 to 0x06FFF
     - strip mapper (bit 8)
     -
   * - 0x07000 to 0x07FFF
     - pile-up unit (bit 9)
     - the unit answers SLVERR for its unlisted offsets
   * - 0x08000 to 0x09FFF
     - decision engine (bit 3)
     -
   * - 0x0A000 to 0x0A0FF
     - readout pipeline (bit 4)
     -
   * - 0x0A100 to 0x0AFFF
     - derandomizer (bit 5)
     -
   * - 0x0C000 to 0x0CFFF
     - jet finder (bit 6)
     -
   * - 0x0E000 to 0x0EFFF
     - energy unit (bit 7)
     -
   * - 0x10000 to 0x1FFFF
     - playback and spy (select 10, inside control)
     -
   * - 0x20000 to 0x2FFFF
     - strip link playback and spy (select 10, inside control)
     - the offsets of 0x10000 for strip link j in place of link i
   * - 0x30000 to 0x3FFFF
     - side input playback and spy (select 10, inside control)
     - the offsets of 0x20000 for side input k in place of strip link j
   * - anything else
     - none
     - SLVERR without a request

While a commit is pending, a write to a shadowed address is refused with
SLVERR and no request is made. The shadowed addresses are 0x02000,
0x02004 and 0x02010, 0x04000 to 0x048FC, 0x05000 to 0x05034, 0x06000 to
0x0627C, all of 0x07000 to 0x07FFF, all of 0x08000 to 0x09FFF, 0x0A000 to
0x0A00C, 0x0A014, 0x0A018 and 0x0A01C, 0x03000 to 0x03008, and all of
0x0C000 to 0x0CFFF and 0x0E000 to 0x0EFFF. Reads of these addresses are
always forwarded.

A forwarded transfer is issued on the register bus in the cycle after the
handshake, with ``reg_write`` or ``reg_read`` high for that one cycle. The
address, data and select are held until the selected unit acknowledges. Only
``reg_ack``, ``reg_err`` and ``reg_rdata`` of the selected unit are looked at.
An acknowledge up to 16 cycles after the request is accepted. When none has
arrived by then the transfer ends with SLVERR and the select is dropped, so an
acknowledge that comes later is ignored. Read data is returned as zero with
SLVERR.

Local timing
~~~~~~~~~~~~

``bcp_control_timing`` follows the rules of the interface specification,
section "Crossings and timing". Strobes are collected from phase 6 of one
crossing to phase 5 of the next and ORed. At the end of phase 5 the crossing
is closed and its record is registered. The record is issued on ``m_xing_*``
in phase 6, which is cycle P0(n) + 6, unless a restarting strobe arrives in
that cycle. A crossing closed without any strobe, and every strobe outside
phase 0, adds one to TIMING_ERRORS and sets ERROR_STATUS bit 0 at the end of
the strobe cycle (for a missing strobe, at the end of phase 5).

The record carries the bunch number, the sequence number (0 for the first
crossing after reset), the accept bit, the event number and the commit bit.
The event field is the counter value after any ``ecr`` of the crossing. It is
the accept's event number when the accept bit is set, and means nothing
otherwise. The bunch and sequence numbers hold their value until the next
record, and the other fields are defined only with ``m_xing_valid``.

BUNCH, EVENT and ACCEPT_COUNT change in the issue cycle of the record. BUNCH
therefore shows the bunch number of the last crossing whose record has been issued, and 0
before the first record. This value is the "latest recorded crossing" of the
interface specification, also used by the ARM check.

A write of CONTROL bit 0 sets a resync request at the end of the handshake
cycle, so the first strobe from the next cycle on restarts the phase. That
strobe
is phase 0 of a new crossing and ``m_timing_resync`` is high in the same cycle
(it is decoded from ``s_timing_valid`` without a register, because the
aligner acts on the strobe itself). Any bits collected for a crossing that has
not been closed are dropped, as is a crossing ended before its phase 6, and
the new crossing is numbered as the successor of the last recorded one. The
restarting strobe does not count as a timing error, and the ended crossing is
not counted as missing. A strobe in the same cycle as the CONTROL write is
not the restarting one. The timing module also remembers whether the crossing
being collected began with a restart, for the ``bcr`` rule below.

A restarting strobe in phase 6 ends a crossing that has already been closed,
and its registered record is dropped. ``m_xing_valid`` and ``m_xing_commit``
then stay low, and because the bunch number, sequence number, event counter
and accept count advance only with an issued record, the new crossing takes
the sequence number of the dropped one and the bunch number after that of
the last issued record. A ``bcr`` of the dropped crossing therefore does not
move the bunch count, although its recovery runs. The issue decision is decoded from
``s_timing_valid`` without a register, as ``m_timing_resync`` is. Records are
therefore at least seven cycles apart, as after a restart in phase 7. A
missing strobe and a ``bcr`` that moves the count are counted at the close,
so they stay counted when the record is dropped, as the collision table of
the interface specification gives.

Bunch-counter reset inside the orbit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the close of a crossing (P0(n) + 5) the timing module flags a ``bcr`` that
moves the count: the crossing's bits include ``bcr``, it is not the first
crossing after reset, and the bunch number it would otherwise take is not 0.
Unless the crossing is the first after a restart, the flag is a timing error,
so TIMING_ERRORS can rise by two in a cycle that also has a stray strobe.

The flag starts a search for the handshake cycle P0(n) + D of the interface
specification. A counter holds d, which is 6 in cycle P0(n) + 6 and rises by
one a cycle. The aligner drives its active latency on ``m_latency``, and the
control unit registers ``s_align_latency`` in every cycle, so in cycle
P0(n) + d the register holds the latency of P0(n) + d - 1. The search ends in
the first cycle in which d + 22 reaches that value. Bits 21:0 of the link
resync register are then set, so ``m_link_resync`` holds 0x3FFFFF in cycle
P0(n) + D + 1 as after a LINK_RESYNC handshake in P0(n) + D. The side inputs
are left to the side aligner, which finds Ds on its own schedule. The latency
is at most 255, so d stops by 233. The register resets to 40, as the
aligner's copy does.

The flag itself leaves the unit as ``m_bcr_recover`` in its cycle P0(n) + 5,
without a register, for every ``bcr`` that moves the count, commanded or
not. The side aligner counts its side resync from it.

Until crossing n - 2 is released, the active latency is the one it will be
released with, because a committed value becomes active only in the cycle
after a release. A latency raised by the release of crossing n - 2 or n - 1
can already be active in P0(n) + 5, however. To keep D at 6 there, the unit
keeps the sequence number of the last release reported on ``s_release`` and
``s_release_seq``. When the flag sees that this crossing is n - 1 or n - 2
(``m_xing_seq`` still holds n - 1 in the closing cycle), the search ends at
d = 6 whatever the latency. The number is valid only after the first release
since reset. The completion of a commit plays no part.

A new flag restarts the search, so a second ``bcr`` detected before the
first resync replaces it, and one detected in the firing cycle leaves both.
A LINK_RESYNC write in the firing cycle is merged by OR.

Commit
~~~~~~

ARM is checked in the cycle it is performed against COMMIT_TARGET and BUNCH
as described above, against ``s_readout_margin_short``, the
derandomizer's registered margin check with the larger slice counts, and
against ``s_readout_side_too_many``, which the readout pipeline raises while
the shadow SIDE_SLICES is above the shadow RESULT_SLICES. ARM is refused
while either input is high in the handshake cycle. The target is the
first crossing whose record is issued after that cycle with a bunch number
equal to COMMIT_TARGET. Its record has ``m_xing_commit`` set. ``m_commit_armed`` rises with ARM and falls in the
cycle after the target record, so it is still high in the record cycle itself.
COMMIT_STATUS bit 0 and STATUS bit 1 read the armed state without that last
cycle. ``m_commit_pending`` rises with ARM and falls in the cycle after
``s_commit_done``, which also increments the completed-commit count.
``s_commit_done`` is ignored while no commit is pending or while it is still
armed.

A commit that changes SIDE_DELAY completes later, with word 9 of the token
crossing's side frame. ARM latches ``s_side_delay_change``, the side
aligner's flag that the shadow SIDE_DELAY differs from the active one, and
while the latched bit is set the commit completes on ``s_side_commit_done``
instead of ``s_commit_done``, which is then ignored. The shadow cannot change
while the commit is pending, so the level at ARM is the commit's own. The
latched bit also leaves the unit as ``m_commit_side_change`` and tells the
side merge to pulse ``side_commit_done`` for the token frame.

A CANCEL performed while the commit is armed and the target record has not
been issued is accepted and clears both states. This includes the cycle in
which the target crossing is closed, so its record then carries no commit.
From the record cycle of the target crossing until completion a CANCEL is
refused with SLVERR. COMMIT_CTRL with both bits set is refused, and a write
with neither bit set does nothing and answers OKAY.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

The receiver errors ``s_rx_error`` have 24 bits, the aligner errors
``s_align_error`` 22 and the side lane errors ``s_side_error`` two. Control
masks bits 21:12 with the active STRIP_ENABLE (``s_strip_enable`` from the
aligner) before they set anything, so a disabled strip link sets no bit. The
side bits are masked with ``s_side_keep``, the side aligner's register of
the side lanes that keep words. It takes the enable of each side release in
the cycle after it, so a commit that enables or disables a side input
changes it in cycle S(x) + 1 of its token crossing x. That is the cycle in
which the receiver's error and word of port cycle S(x) - 1 arrive, as the
interface specification requires (section Side lanes). The active
SIDE_ENABLE changes at R(x) + 3, up to 548 cycles earlier, and is not used.
An enabled strip link j sets STRIP_ERROR_STATUS bit j and an enabled side
input k bit 10 + k, and either sets ERROR_STATUS bit 1 for a receiver error
or bit 2 for an aligner or side lane error. STRIP_IRQ_ENABLE keeps bits
11:0, and ``irq`` also rises for STRIP_ERROR_STATUS AND STRIP_IRQ_ENABLE.

ERROR_STATUS bits are set at the end of any cycle in which their source pulses
(``s_rx_error`` and ``s_align_error`` per link, ``s_readout_error`` bit 0 for a
truncated event and bit 1 for a lost accept). A W1C write and a new error in
the same cycle leave the bit set. ``irq`` is the OR of ERROR_STATUS AND
IRQ_ENABLE, decoded from the two registers. IRQ_ENABLE keeps only the bits of
the ERROR_STATUS layout. A TIMING_ERRORS clear in the cycle of a timing error
leaves 1. LINK_RESYNC drives its bits 23:0 onto ``m_link_resync`` for the one
cycle after the handshake, and the receivers take it in that cycle together
with the link word presented in the handshake cycle. ``s_rx_locked`` is not
used.

Playback and spy
~~~~~~~~~~~~~~~~

Playback and spy capture sit under ``bcp_control`` in
``bcp_control_playspy``, which takes the requests of register-bus select bit
10 and hands the spy registers (0x100 to 0x1FF) and the spy windows (0xA000 and
up) to ``bcp_control_spy`` and everything else in the region to
``bcp_control_play``. Both answer in the cycle after the request, which is
cycle H + 2 of the handshake. Select bit 10 exists only inside the control
unit. Its requests are kept off ``m_reg_write`` and ``m_reg_read`` and its
bit of ``m_reg_sel`` is always 0, so the other units see selects 0 to 9 and
11, bit 9 being the pile-up unit's and bit 11 the side aligner's. A buffer is either played or captured or open to the register bus,
never two at once, which is why those accesses are refused while a link
plays or a capture runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - content
   * - ``bcp_control_play``
     - registers, holding register, record queue, one read pointer per link
       0 to 21, one slot queue per side input
   * - ``bcp_control_play_lane``
     - one link: playback buffer, written flags, slot decision, frame reads,
       bunch number and CRC, source select and resync pulse
   * - ``bcp_control_spy``
     - spy registers, capture state, 24 spy buffers, the crossings waiting
       for their side release

*Record queue.* Every crossing record is stored in a queue of 64 entries
with its time on a free-running 10-bit cycle counter, its bunch number and
the PLAY_ENABLE and PLAY_RAW bits of its record cycle. Each link has a read
pointer to its oldest record. The record under the pointer, or the record
being issued when the link has none queued, is due when its age equals the
link's PLAY_DELAY. That is cycle S - 2 for the slot S = P0(n) + 8 + D, and
the pointer then moves on. The comparison is made one cycle ahead and
registered, with the record's samples, so the queue read stays off the buffer
address. At delay 0 the record is due in its own cycle and is taken from the
record outputs directly. Records are at least seven cycles apart (a timing
resync can end a crossing after its record), so a link holds at most 37
records and never falls behind. A PLAY_DELAY write moves the link's pointer
past every record issued up to its own cycle and restarts the ten-cycle rule,
so the delay of a slot is always the one of its sample.

*Slots.* At the due cycle the lane keeps the slot when at least ten cycles
have passed since its last kept slot, and otherwise drops it. A kept slot
whose sample differs from the link's source switches the source. A kept slot
with the enable bit starts a frame: frame 0 after a switch, else the next
frame of the pattern. A playing link whose slot is dropped is marked, and
its next kept frame carries the resync.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - cycle
     - work
   * - S - 3
     - oldest record found due (age D - 1) and registered
   * - S - 2
     - slot decision, buffer read of word 0
   * - S - 2 + w
     - buffer read of word w and of its written flag
   * - S - 1 + w
     - word w masked by its flag, bunch number into word 0 and the CRC of
       words 0 to 8 into word 9 (both skipped for a raw frame), CRC step
   * - S + w
     - word w on ``m_play_data`` with ``m_play_valid`` and ``m_play_sof``
   * - S
     - ``m_play_select`` shows the new source
   * - S + 1
     - ``m_play_resync``, ORed into ``m_link_resync``

``bcp_top`` selects the played word, valid and start-of-frame in front of
each receiver's input register, so the port path keeps its timing.

There are 22 lanes, lanes 12 to 21 for the strip links. The play block maps
offsets of the region at 0x20000 onto lanes 12 to 21 with the layout of the
region at 0x10000, and PLAY_ENABLE, PLAY_RAW and PLAY_ACTIVE keep bits 21:0.
Only the per-link registers and windows of strip links 0 to 9 exist in that
region. Its offsets 0x000 to 0x03F and 0x100 to 0x1FF (where the other region
has PLAY_ENABLE, PLAY_RAW, PLAY_ACTIVE and the spy registers), the
PLAY_LENGTH and PLAY_DELAY offsets of j = 10 to 15, the buffer windows of
j = 10 and 11, and every other unlisted offset answer SLVERR and change
nothing. In the region at 0x10000 the PLAY_LENGTH offsets of i = 12 to 15
answer SLVERR in the same way.
The record queue and its samples serve lanes 0 to 21, and the holding
register is shared by all 24 lanes. The spy writes the 22 buffers of links 0
to 21 together and refuses reads of all of them while a capture runs.

Lanes 22 and 23 are the side inputs, reached through the region at 0x30000
with the layout of the region at 0x20000 (PLAY_LENGTH and PLAY_DELAY of
k = 0 and 1, buffer and spy windows of k = 0 and 1). PLAY_ENABLE, PLAY_RAW
and PLAY_ACTIVE keep bits 23:0.

*Side slots.* A side slot is 39 + SIDE_DELAY cycles after the slot that the
same record gives a tower link, and can be up to 805 cycles after its sample,
so the shared record queue of 64 entries is too short. Each side lane keeps
its own queue of 128 samples in flops instead, each with the absolute due
time S - 2 on the 10-bit cycle counter, the bunch number, the enable and raw
bits and a resync flag. At most 82 are pending at once. The SIDE_DELAY of a
record is the one of its crossing's tables. The side aligner makes a new
value active only at R + 2 of the token crossing, after that crossing's
record, so control takes the shadow value from the register bus itself: a
write to SIDE_DELAY that the side aligner acknowledges without error loads a
copy, and the target record of a commit takes the copy as the record side
delay of it and every later record.

When that target record changes the side delay, each side lane drops in the
same cycle every queued sample whose slot is less than ten cycles before the
new sample's slot. Each queued sample is compared one cycle ahead, against
the next cycle's time and control's copy of the shadow SIDE_DELAY, into a
flag per entry, so that the record's cycle only counts the flags. This gives
the same drops because records are at least two cycles apart and the copy
cannot change while a commit is pending. The samples are in time order, so
the dropped ones are the newest, and the tail pointer moves back by their
number. The count of
pending enabled samples falls by the dropped enabled ones at the end of that
cycle, which is the cycle P0(t) + 6 in which the specification ends their
pending state. The new sample carries the resync flag when anything was
dropped, so a link that plays in its slot is resynced there, as after a slot
dropped by the ten-cycle rule. The lane then applies the ten-cycle rule
unchanged. A PLAY_DELAY write empties the queue as it moves a tower link's
read pointer.

PLAY_ACTIVE is the OR of the link's source, a count of queued records whose
sample had the enable bit, a flag for the cycle after such a sample, and the
two cycles between a switch back and its slot. The count rises at the end of
the sample cycle and falls at the end of the due cycle S - 2, for a kept and
a dropped slot alike. The source changes in S - 1, so a switch to playback
joins the count without a gap, and a switch back keeps the bit through S. A
dropped slot, including one that a timing resync crowds within ten cycles of
the previous kept slot, therefore holds the bit until S - 2, as the interface
specification requires. At delay 0 the due cycle is the sample cycle itself,
so the count never rises for a dropped slot, and the flag alone sets the bit
for the one cycle after the sample.

*Memories.* Each lane has one 256 x 64 ``bcp_ram_1p`` (``fakeram_256x64`` in
the macro build) and 256 written flags in flops, cleared by reset and set by
a PLAY_BUF_HI write. A buffer read returns the word ANDed with its flag, so
unwritten words read and play as zero. The spy has 22 more of the same
memory, written all at once, and one high-water count of the words stored
since reset, because captures always fill the buffers from word 0. A spy word
at or above the count reads as zero.

*Spy capture.* The aligner reports its release decision (``s_release``, cycle
R) with the sequence number of the released crossing. After ARM the spy
waits for the first record with the start bunch number and keeps its sequence
number. The first release of that crossing or a later one starts the capture,
and every release while running claims a crossing until SPY_CROSSINGS are
claimed or STOP is seen. The aligned words of the tower links
(``s_aligned_data``) and of the strip links (``s_aligned_strip_data``) are
registered once, so that word 9 meets the row records of both mappers for the
same crossing in cycle R + 12, and are written in order from word 0. A tower
link takes its ZEROED bit and the map version from the tower mapper's row
(``s_row_*``), a strip link from the strip mapper's row (``s_strip_row_*``).
A disabled strip link needs no special case, because the aligner releases it
as zeros with a status byte of 0 and the strip mapper never reports it
zeroed. A crossing counts as stored two cycles after its word 9, at the end
of R + 14, and the capture ends when every
claimed crossing is stored and no more will be claimed. Status reads and the
refusal of buffer reads use the release decision of their own cycle, so they
see a capture as running from R(first).

*Side spy.* Each claimed crossing is written, with its sequence number and
its slot in the capture, to a table of 64 entries, and the tower mapper's
map version is added when its word 9 is stored. The side aligner's words
(``s_side_aligned_*``, word w in S + 2 + w, with the crossing's bunch and
sequence number held through the release) are compared with the table at
word 0. Every entry is compared at once, and the base address and map
version of the one equal entry are selected by an AND-OR over the entries,
apart from the word index, which arrives late and only chooses between that
selection and the held base. A match is written, one cycle late, at words
10k to 10k + 9 of both side buffers, with the status byte of the side lane
in word 9. The match and every older entry leave the table, so the entry of
a crossing whose side release was dropped goes at the next side release that
is made. A side word reads as zero until it has been written since reset, by
a written flag per word shared by the two side buffers, because a dropped
side release leaves a gap in them.

SPY_STATUS bit 3 is the running state ORed with two down counters. In cycle
R + 3 of every claimed crossing, when ``s_side_delay`` already holds that
crossing's SIDE_DELAY, the first counter is loaded with 50 + SIDE_DELAY, so
it reaches 0 after cycle S + 14 of the last claimed crossing, whether its
side release was made or dropped. It is loaded even when it holds more,
because an earlier crossing of the capture whose side release is dropped by
a lowered SIDE_DELAY would otherwise hold the bit past S + 14 of the last
one. An ARM moves the first counter into the second when it holds more, so
the bit still covers the capture before it. The table is cleared whenever
bit 3 is clear. Reads of the side spy windows are refused while bit 3 is
set.

Reset
~~~~~

Every control register, counter and state bit is reset. The ready and valid
outputs of the AXI4-Lite port are gated with ``rst_n``, so they are low in
every cycle of reset including the first. A transfer in progress is dropped
without a response, and an outstanding register-bus request is forgotten. A
transfer presented in the first cycle after reset is accepted by the normal
handshake in the cycle after.

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/control`` drives the unit alone. Its expected values
come from a cycle model written from the interface specification and the
timing given above: the strobe assignment, crossing numbering, commit rules,
register access types and region decode. A stand-in for the aligner keeps
the records and releases each crossing at P0 + L, at least ten cycles after
the previous release, driving ``s_align_latency`` and, in the ``bcr`` tests,
``s_release`` and ``s_release_seq``. A LATENCY write that its unit accepts
loads the shadow, which becomes active in cycle R(x) + 1 of the crossing x
whose release carries the commit token. Records that the new latency has
passed are skipped, and a skipped token passes to the next release.
Six register-bus units answer after 1 to 8 cycles (some after 9 to 16, some
never), with random errors and read data, and check that each request holds
still until its answer. A ready output of the AXI4-Lite port may be high
only in the cycle after its valid was offered out of reset. The bound checker
``bcp_control_sva`` covers the AXI4-Lite and register-bus handshakes, record
spacing, the commit flags, the ``bcr`` recovery search and pulse, and the
strip and side error bits. The error inputs of the side inputs, their lane
flags (``s_side_keep``), ``s_side_delay_change``,
``s_readout_side_too_many`` and a ``s_side_commit_done`` that follows
``s_commit_done`` by a set number of cycles are driven by the bench and
modelled with the rest.
Each directed test lists the cases it must reach and fails if one is not
reached.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - content
   * - reset_values
     - reset value and access type of every control register against the
       register map, unlisted offsets, error status and ``irq``
   * - regions
     - every region boundary (the pile-up region at 0x07000 among them), the
       receiver link check, unit errors, late answers and the 16-cycle
       timeout
   * - shadow
     - shadowed writes refused while pending, neighbours forwarded, accepted
       again after completion
   * - arm
     - every ARM refusal, CANCEL before, during and after the target crossing,
       completion count
   * - wrap
     - ARM around bunch 3563 to 0, including the refusal across the wrap
   * - strobes
     - strobes in every phase 1 to 9, a lone strobe at phases 4 to 7, missing
       and doubled strobes, ``bcr`` and ``ecr`` with accepts
   * - resync
     - timing resync with the strobe in every phase, dropped bits of an ended
       crossing
   * - bcr_move
     - ``bcr`` that moves the count at several points of the orbit, at the
       first crossing after reset and after a timing resync, with a stray
       strobe in the closing cycle and with a second ``bcr`` before the
       resync, at latencies 8, 28, 40 and 255 set through commits; checks
       TIMING_ERRORS and the cycle of ``m_link_resync``
   * - bcr_commit
     - ``bcr`` between the release of a latency commit's token crossing and
       the commit's completion, up and down, with the new latency first
       active in P0(n) + 4 and in P0(n) + 5
   * - bcr_latency
     - ``bcr`` with the token crossing of a latency commit at n, n - 1,
       n - 2, n - 3 and earlier, raised and lowered, with crossing n - 2
       released before P0(n) + 5, after it and skipped; besides the model,
       the resync cycle is checked against the latency with which the
       stand-in released crossing n - 2
   * - arm_margin
     - ARM with ``s_readout_margin_short`` high and low in the handshake
       cycle and in the cycles around it
   * - same_cycle
     - write and read presented in one cycle, local and forwarded
   * - reset_mid
     - reset before the handshake, while a unit answers and while the response
       waits, then a transfer in the first cycle after reset
   * - reset_same_cycle
     - a SCRATCH write and a read of it presented together in the first cycle
       after reset, so the read must return the written value
   * - clear_race
     - TIMING_ERRORS clear and ERROR_STATUS W1C in the cycle of a new error
   * - saturate
     - TIMING_ERRORS saturation at 0xFFFF
   * - random
     - mixed traffic over the whole map with strays, accepts, commits and
       resets
   * - strip_errors
     - receiver and aligner errors of each strip link with STRIP_ENABLE at
       reset and after commits of 0x155, 0x3FF and 0, ``irq`` from
       STRIP_IRQ_ENABLE alone, W1C in the cycle of a new error and random
       errors on every link
   * - strip_resync
     - LINK_RESYNC of each strip link alone, of side inputs A and B alone
       and together (bits 22 and 23) and of mixed masks, and the ``bcr``
       recovery resync of links 0 to 21 at latencies 40, 57 and 8
   * - strip_regions
     - receiver addresses of the strip links and side inputs, the strip
       mapper select, the shadowed strip and side registers (SIDE_ENABLE,
       SIDE_DELAY, CHIP_ID, SIDE_SLICES), and the answers of the region at
       0x20000
       after reset (PLAY_LENGTH, PLAY_DELAY, buffer and spy windows, unlisted
       offsets) with no register-bus request
   * - pileup_regions
     - VERSION 0x00010400, the pile-up region on select bit 9 alone with its
       neighbours, an SLVERR of the unit passed on, every write of the
       region (unlisted offsets included) refused without a request while a
       commit is pending and its reads forwarded, writes accepted again after
       completion, and playback and spy addresses answered without a request
   * - side_errors, side_errors_b
     - receiver and lane errors of each side input with SIDE_ENABLE 0, 1, 2
       and 3, STRIP_ERROR_STATUS bits 10 and 11 and ERROR_STATUS bits 1 and
       2, ``irq`` from STRIP_IRQ_ENABLE bit 10 or 11 alone, W1C in the cycle
       of a new error and random errors on every link
   * - side_error_window
     - receiver and lane errors of both side inputs around commits that
       enable and disable them at SIDE_DELAY 511, with a stand-in for the
       side aligner's tables and lanes: errors before and after R + 3 of the
       token crossing, in S - 59, in S and S + 1 (the last cycle before and
       the first after the lanes change) and after them
   * - side_commit, side_commit_b
     - commits with ``s_side_delay_change`` high and low at ARM and changed
       after it, ``s_side_commit_done`` before, with and up to 400 cycles
       after ``s_commit_done``, COMMIT_STATUS and refused SIDE_DELAY and
       SIDE_SLICES writes until completion
   * - side_too_many
     - ARM with ``s_readout_side_too_many`` and ``s_readout_margin_short`` in
       every combination, then random toggles of the side input around ARMs
       and CANCELs
   * - bcr_recover, bcr_recover_b
     - the ``bcr_move`` sequence, with a monitor apart from the model that
       requires ``m_bcr_recover`` in the cycle before every record of bunch 0
       that follows a record other than 3563, and nowhere else

The bench in ``dv/unit/control_play`` drives the whole control unit with
regular strobes, timing resyncs and a stand-in for the aligner and the mappers
(releases at P0 + L, some skipped, with random words, status, zeroed links and
map versions). The strip words come from a generator of their own, so the
tower words of a seed do not depend on the strip links, and a random set of
strip links is released as disabled (zeros, status 0, not zeroed). Both rows
carry the same map version, so the bench cannot tell which row a link's
version was taken from. Its expected values come from a cycle model of the
interface specification, section Test-pattern playback and spy capture, with
its own byte-wise CRC-32, which is checked against the check frame before
every run. It compares ``m_play_select``, ``m_play_valid``, ``m_play_sof``,
``m_play_data``, ``m_link_resync`` and the PLAY_ACTIVE bits in every cycle,
and every response of the three regions, and it fails on any request that
reaches the register bus of a unit other than the side aligner. The PLAY_ACTIVE bits are taken
from the playback block, where a read in the same cycle would take them, and
the model sets and clears them by the rule of the specification, with a
dropped slot pending until two cycles before its slot cycle, or until the
sample cycle of the target crossing for a side slot dropped by a new
SIDE_DELAY. The bench answers the side aligner's select on the register
bus, so that SIDE_DELAY writes reach control's copy, completes each commit
60 cycles after its target record, and stands in for the side aligner too:
each released crossing gets a side release at R + 39 + SIDE_DELAY with
random words and status, unless a lowered side delay drops it, and
``s_side_delay`` takes the crossing's value at R + 3. The bound checkers
``bcp_control_play_lane_sva``, ``bcp_control_play_sva`` and
``bcp_control_spy_sva`` cover the one-port use of the buffers, frame spacing
and form, the record queue, the register answer, the lanes that each region
reaches and the capture counts. ``bcp_control_spy_sva`` also checks that a
claimed crossing takes a free entry of the side spy table, that at most 56
entries are in use and that a side frame meets at most one of them.
``bcp_control_side_queue_sva``, bound to each side lane, checks that the
queue never wraps or pops an empty entry, that the drops of a target record
are exactly those of the ten-cycle rule computed in the record's cycle and
are the newest samples, and that records are at least two cycles apart and a
dropping record carries the shadow SIDE_DELAY of the cycle before. In both
benches ``bcp_control_sva`` checks the side delay of every record against a
model of the SIDE_DELAY shadow written through the side aligner and made
active by the commit token.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - content
   * - registers
     - reset value, access type and range of every playback and spy register,
       unlisted offsets, the holding register, a low-half write with a read of
       the same word in one cycle, unwritten and refused buffer words
   * - play, play_b
     - all links playing at delays 0 to 255 and 25-frame patterns, raw frames,
       enables changed in mid-frame, refused accesses to playing links,
       LINK_RESYNC of playing links
   * - play_resync
     - timing resyncs with strobes in other phases while links play, dropped
       slots and the resync in the next kept slot
   * - play_crowd, play_crowd_b
     - timing resyncs whose strobe comes 1 to 3 cycles after a record, so
       every link's next slot is dropped, on four links at delays 0, 1, 6 and
       23, with the enables changed around the crowded samples; PLAY_ACTIVE
       is checked in every cycle
   * - delay_pair
     - two PLAY_DELAY writes of an idle link a few cycles apart, with a
       record before, between and after them, then the link plays and its
       slots are checked
   * - spy, spy_b
     - captures of 1 to 25 crossings at latencies 8 to 60, refused ARM, STOP
       while armed and while running, skipped start crossings, status and
       refused reads around the start, buffer contents
   * - reset_mid
     - reset in mid-playback and mid-capture, a transfer in the first cycle
       after reset
   * - random_1, random_2
     - mixed traffic over the region with resets and timing resyncs
   * - strip_registers
     - reset value, access type and range of the strip link registers at
       0x20000, its unlisted offsets (PLAY_ENABLE, PLAY_RAW and the spy
       registers among them), strip buffer words, spy windows, and refusals
       while strip links play
   * - strip_play, strip_play_b
     - the content of play for the ten strip links alone, with timing
       resyncs while they play
   * - strip_spy, strip_spy_b
     - captures of links 0 to 21 with disabled strip links, strip windows
       read and refused around the start, STOP while armed and running
   * - mixed_play, mixed_play_b
     - tower and strip links playing together, each at its own delay, with
       raw frames, LINK_RESYNC of all 22 links and timing resyncs
   * - hold_cross
     - a low half written at one base and the high half at the other, both
       directions, then played
   * - strip_reset_mid
     - reset_mid on strip links, with the first access to the region at
       0x20000
   * - random_strips_1, random_strips_2
     - random over links 0 to 21 and both of their regions, lone low halves
       included
   * - side_registers
     - reset value, access type and range of the side input registers at
       0x30000, its unlisted offsets, PLAY_ENABLE and PLAY_RAW bits 23:22,
       refusals while side inputs play, and the holding register shared with
       the tower and strip buffers
   * - side_play, side_play_b, side_play_c
     - side inputs playing at playback delays 0 to 255 and release latencies
       12 to 80 through commits of SIDE_DELAY 0, 1, 3, 19, 20, 37, 255, 256,
       480, 500 and 511, raised and lowered, with slots dropped by a lowered
       side delay (enabled ones among them) and the resync of the next kept
       slot, raw frames, tower link 2 playing beside them, and timing resyncs
   * - side_spy, side_spy_b
     - captures of 1 to 25 crossings at release latencies 8 to 80 and
       SIDE_DELAY 0 to 511, with a lowered side delay committed inside some
       captures so that side releases are dropped, SPY_STATUS bit 3 polled
       until it clears, side windows refused while it is set and read after
       it, and an ARM while bit 3 is still set
   * - side_spy_drop
     - captures from T - 3, T being the token crossing of a SIDE_DELAY 300
       to 0 commit, so that the side releases of T - 3 to T - 1 are dropped:
       captures that end at T or later, and captures that end at T - 1 with
       a new capture armed at once, while bit 3 still waits for the dropped
       side release, with SPY_STATUS polled until bit 3 clears

The runs are made with ``make unit U=control``, which runs every line of
``dv/unit/control/runs`` under the simulator and under Verilator, and with
``make unit U=control_play``. The
register header ``include/bcp_regs.h`` is checked with ``gcc -Wall -Wextra
-Werror -std=c99 -Iinclude dv/unit/control/header_check.c``, which also compares
its addresses and slot reset values with the register map.
