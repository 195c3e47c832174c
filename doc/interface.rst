Burnisher-CP interface specification
====================================

Burnisher-CP is the cluster processor of one calorimeter region. It receives
twelve tower links, releases them together once per bunch crossing, maps their
576 tower slots onto a 19 by 11 by 2 environment, tests the 128 sliding 4x4x2
windows of the 16 by 8 core against 16 threshold sets, and sends one ten-word
result frame per crossing at a fixed latency. A pile-up estimate of each eta
ring, formed from the crossing's own towers, can be subtracted from the towers
before any sum is formed. Ten strip links deliver the
em layer of the window cores at four times finer eta granularity, from which
shower-shape codes add optional tests to the em sets. The same windows also
feed a jet finder, and the core towers feed energy sums, which leave in a
second ten-word jet frame in the same cycles. Two side inputs and a side
output join neighboring chips into a sorting tree: each chip merges its own
objects with the lists that its neighbors send it and passes the top eight
on in a side frame. Tower, strip, result, jet and side frames also enter a
256-crossing readout pipeline, from which each trigger accept copies slices
into a derandomizer that is drained over AXI4-Stream.

This document specifies everything that is seen at the ports and in the
registers. It is the reference for the testbench and the reference model. The
algorithm follows the *Cluster Processor Chip Specification*, section 3.3.4,
and the *Cluster Processor Module Project Specification*, section 1.1, except
where this document states otherwise.

Ports
-----

There is one clock and one synchronous, active-low reset. Every input is
sampled on the rising edge of ``clk``, and every output changes only after
it, except the outputs that follow ``rst_n`` (section Reset).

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
   * - ``s_link_data``
     - in
     - 768
     - link words, link *i* in bits 64i+63:64i
   * - ``s_link_valid``
     - in
     - 12
     - bit *i* marks a word of link *i*
   * - ``s_link_sof``
     - in
     - 12
     - bit *i* marks word 0 of a frame of link *i* (meaningful only with valid)
   * - ``s_strip_data``
     - in
     - 640
     - strip link words, strip link *j* (link 12 + *j*) in bits 64j+63:64j
   * - ``s_strip_valid``
     - in
     - 10
     - bit *j* marks a word of strip link *j*
   * - ``s_strip_sof``
     - in
     - 10
     - bit *j* marks word 0 of a frame of strip link *j* (meaningful only with
       valid)
   * - ``s_side_data``
     - in
     - 128
     - side link words, input A (link 22) in bits 63:0 and input B (link 23)
       in bits 127:64
   * - ``s_side_valid``
     - in
     - 2
     - bit 0 marks a word of input A, bit 1 a word of input B
   * - ``s_side_sof``
     - in
     - 2
     - bit k marks word 0 of a frame of side input k (meaningful only with
       valid)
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
     - event-counter reset, read with the strobe
   * - ``s_timing_accept``
     - in
     - 1
     - trigger accept, read with the strobe
   * - ``m_result_data``
     - out
     - 64
     - result frame word
   * - ``m_result_valid``
     - out
     - 1
     - a result word is present; never stalled
   * - ``m_result_sof``
     - out
     - 1
     - word 0 of a result frame
   * - ``m_jet_data``
     - out
     - 64
     - jet frame word
   * - ``m_jet_valid``
     - out
     - 1
     - a jet frame word is present; never stalled
   * - ``m_jet_sof``
     - out
     - 1
     - word 0 of a jet frame
   * - ``m_side_data``
     - out
     - 64
     - side frame word; zero between frames
   * - ``m_side_valid``
     - out
     - 1
     - a side frame word is present; never stalled
   * - ``m_side_sof``
     - out
     - 1
     - word 0 of a side frame
   * - ``m_readout_tdata``
     - out
     - 64
     - readout event word (AXI4-Stream)
   * - ``m_readout_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_readout_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_readout_tlast``
     - out
     - 1
     - last word of an event (the trailer)
   * - ``readout_busy``
     - out
     - 1
     - the derandomizer is nearly full; the accept source must stop
   * - ``s_axil_*``
     - in/out
     -
     - AXI4-Lite slave: 18-bit byte addresses, 32-bit data, ``awaddr``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``,
       ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``
   * - ``irq``
     - out
     - 1
     - error interrupt, high while an enabled error status bit is set

AXI4-Lite has no protection inputs; ``wstrb`` is ignored and every write
writes the whole register. Addresses are word aligned; the two low address
bits are ignored. The address and data of a write are always taken together,
in one cycle in which ``awvalid``, ``awready``, ``wvalid`` and ``wready`` are
all high. That cycle is called the handshake cycle H of the write, and the
effect of a write on the other ports is given relative to it. The handshake
cycle H of a read is the cycle in which ``arvalid`` and ``arready`` are both
high. A read of the control registers (base 0x00000) returns their values in
cycle H. A read of any other region outside the playback and spy regions
returns the values of one cycle from H + 1 to two cycles before ``rvalid``
rises. An error sets its status bits, and ``irq`` when one of them is
enabled, in cycle t + 1 after a timing error of cycle t, t + 2 after a tag
error or underflow of a read in cycle t or an accept truncated or lost in
its decision cycle t, t + 3 after a receiver error of a word presented in
cycle t, and t + 4 after an overflow, abort or cut caused by a word or
resync that the receiver takes in cycle t.

Reset
-----

From the first clock edge at which ``rst_n`` is sampled low until it is
sampled high again, the block accepts no transfer. Outputs take
their reset values no later than the cycle after that edge: ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low, ``s_axil_bvalid``,
``s_axil_rvalid``, ``m_result_valid``, ``m_jet_valid``, ``m_side_valid``,
``m_side_sof`` and ``m_readout_tvalid`` are low, ``m_side_data`` is zero,
link words, side link words and timing strobes are ignored, and
``readout_busy`` is high. Reset
returns every register to the value in the register map, clears every counter,
queue and store, drops link lock, forgets the timing phase, returns every
link to its port and ends any spy capture. The local list buffer is emptied,
so a crossing released before reset never gets a side frame. Memory contents
are not cleared and are never read before they are written. From the first
cycle after reset the ready outputs may rise, and a transfer presented in that
cycle is accepted by the normal handshake. ``readout_busy`` falls in the first
cycle after reset. An event that was on the readout port when reset began is
cut off without its trailer, so a consumer must discard a partial event that
is followed by a reset.

``readout_busy``, ``m_readout_tvalid`` with ``m_readout_tlast``, and the
ready and valid outputs of the AXI4-Lite port follow ``rst_n`` without a
register: they hold their reset values in every cycle in which ``rst_n`` is
low, including the cycle before the first edge that samples it. AXI4-Stream
and AXI4-Lite allow a valid output to fall at reset.

The block has one clock domain and one hardware reset. The softer restarts are
the per-link resync, the timing resync and the bunch-counter and
event-counter resets, each described with the function it restarts.

Crossings and timing
--------------------

A bunch crossing is ten cycles. The first timing strobe after reset sets the
local phase: the cycle in which ``s_timing_valid`` is high is phase 0 of the
first local crossing, and the phase then counts 0 to 9 on its own. Let
``P0(n)`` be the phase-0 cycle of local crossing *n*.

Every strobe is assigned to one crossing, the one whose phase 0 is nearest. A
strobe in phases 1 to 5 belongs to the current crossing (a tie at phase 5 goes
to the earlier crossing) and a strobe in phases 6 to 9 belongs to the next
crossing. The ``bcr``, ``ecr`` and ``accept`` bits of every strobe take effect
for the crossing it belongs to, and the bits of two strobes assigned to one
crossing are ORed. A strobe that is not in phase 0 does not move the phase and
adds one to the timing-error count. A crossing to which no strobe is assigned
adds one to the timing-error count as well, at its close at the end of cycle
P0(n) + 5. Crossing n is recorded in cycle P0(n) + 6 and is the *latest
recorded crossing* from that cycle until the next record, normally to cycle
P0(n + 1) + 5. Before the first record the latest recorded bunch number is 0.

Each local crossing has a bunch number, a sequence number and, when it carries
an accept, an event number.

- The bunch number of the first crossing is 0. Each later crossing takes the
  previous bunch number plus one, modulo 3564. A crossing whose bits include
  ``bcr`` has bunch number 0. A ``bcr`` that moves the count starts the
  recovery of the section Bunch-counter reset inside the orbit.
- The sequence number counts local crossings from reset, is never cleared by
  ``bcr`` and addresses the readout pipeline rows (its low eight bits).
- The event counter starts at 0 after reset. A crossing whose bits include
  ``ecr`` clears it before its accept is counted. An accept takes the counter
  value as its event number (24 bits, wrapping) and then adds one.

A timing resync command (CONTROL bit 0) makes the next strobe, in whatever
phase it arrives, phase 0 of a new crossing. The restarting strobe is the
first one presented in cycle H + 1 or later, where H is the handshake cycle of
the CONTROL write. A strobe in cycle H itself is still taken on the old phase.
A crossing that the resync ends before its phase 6 produces nothing, and the
new crossing takes its sequence number and the bunch number after that of the
latest recorded crossing. A restarting strobe in phase 6, after the close,
has the outcome given in section Collisions. A resync also restarts the
release schedule (see Release schedule changes). Strobes remain the only
source of crossing bits; a crossing begun by a resync strobe takes that
strobe's bits.

Link frames
-----------

Each link carries one frame of ten 64-bit words per crossing. ``s_link_valid``
may drop between the words of a frame; ``s_link_sof`` marks word 0.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 15:0
     - header; bits 11:0 are the bunch number (0 to 3563), bits 15:12 are
       reserved and carried to the readout unchanged
   * - 1 to 8
     - 59:0
     - six 10-bit towers; slot 6(w-1)+j of the link is word w, bits 10j+9:10j
   * - 9
     - 31:0
     - CRC-32 of words 0 to 8

All other bits are zero on the link and are ignored. A tower of 1023 is
saturated.

*Strip links.* Links 0 to 11 are the tower links on ``s_link_*`` and links 12
to 21 are the strip links on ``s_strip_*``, strip link *j* being link
12 + *j*. A strip link frame has the framing, header and CRC of a tower link
frame, and its port has the timing of ``s_link_*``. Words 1 to 8 each carry
two strip groups:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 1 to 8
     - 31:0
     - group 2(w-1)
   * - 1 to 8
     - 63:32
     - group 2(w-1)+1

A group is the four 8-bit strips of one tower's em layer, strip *k* (0 to 3,
lowest eta first) in bits 8k+7:8k of the group. A strip is an ET in the
tower's scale and saturates at 255. A strip link carries 16 groups.

*Side links.* Links 22 and 23 are the side inputs A and B on ``s_side_*``,
whose port has the timing of ``s_link_*``. A side link frame has the framing,
header and CRC of a tower link frame and carries a side frame (section Side
frame). Side inputs are released on a schedule of their own (section Side
release) and never reach the tower mapper, the strip mapper or the tower
and strip pipelines.

Every per-link function covers all 24 links in the same way: receiver, frame
lock, CRC and bunch-number checks, error counters, resync, playback and spy.
Where this document speaks of a link without qualification it means any of
the 24, except in sections Alignment and release, Disabled strip links,
Release schedule changes, Tower map and Strip map, which concern links 0 to
21 only. The strip links take part in the release, the zeroed-link masks and
the flags only while they are enabled (section Disabled strip links), and the
side inputs take part in the side release, the merge and the flags only
while they are enabled (section Disabled side inputs).

CRC-32
~~~~~~

Link and result frames use one CRC: the reflected CRC-32 of IEEE 802.3
(generator 0x04C11DB7, processed least significant bit first, so the
reflected constant is 0xEDB88320), seeded with 0xFFFFFFFF and inverted at the
end. Words 0 to 8 are fed in order, each least significant bit first, which
is the same as the usual byte-wise CRC-32 over the 72 bytes of the nine words
in little-endian byte order.

Check frame: word 0 = 0x0000000000000123; words 1 to 8 hold, in slot order,
tower k = (7k) mod 1024 for k = 0 to 47, which gives

.. code-block:: text

   word 1 = 0x008c1c0540e01c00    word 5 = 0x032cc42f4b62bca8
   word 2 = 0x0134460fc380c42a    word 6 = 0x03d4ee39ce0364d2
   word 3 = 0x01dc701a46216c54    word 7 = 0x047d184450a40cfc
   word 4 = 0x02849a24c8c2147e    word 8 = 0x0525424ed344b526

Its CRC is 0xAF4881B8, so word 9 = 0x00000000AF4881B8.

Receiver
~~~~~~~~

Each link has its own receiver.

*Lock.* An unlocked receiver hunts for a word with ``s_link_sof``. It locks
when the next start-of-frame follows exactly ten valid words after the
previous one; the frame that begins with that second start-of-frame is the
first frame passed on. A locked receiver expects start-of-frame on every tenth
valid word. A start-of-frame anywhere else, or a tenth-word position without
one, is a framing error: lock is lost, the frame in progress is aborted and
hunting starts again with that word.

*Resync.* A LINK_RESYNC write with handshake cycle H resyncs every link whose
bit is set. Words presented at ``s_link_*`` in cycle H - 1 or earlier are
handled by the receiver's old state. From the word presented in cycle H on the
receiver is unlocked, has no expected bunch number and hunts afresh, so a
start-of-frame presented in cycle H can be the first of the new lock. A
locked receiver that is inside a frame at that point aborts the frame. A
resync drops lock as a framing error does but is not counted as a lock loss.
A resync of a receiver that is not locked only restarts its hunt. Its buffer
was emptied when lock was lost and holds nothing, so the resync empties
nothing and gives no RESTART.

*CRC.* The CRC of words 0 to 8 is compared with word 9 bits 31:0.

*Expected bunch number.* After lock the receiver has no expected bunch
number. The first CRC-good frame loads it; from then on it advances by one per
frame, modulo 3564. A CRC-good frame whose header bunch number differs from
the expected one is a bunch-number error. After two such frames in a row the
count is reloaded from the second one, so the frame after it is expected to
carry that header plus one. A CRC-bad frame never loads or reloads the count
and is never a bunch-number error, and it ends a row, so two bunch-number
errors with a CRC-bad frame between them do not reload the count.

*Tag.* Every frame is tagged with its expected bunch number, or with its own
header bunch number while no expected number exists. The aligner uses only
the tag.

*Counters.* CRC errors count frames with a bad CRC, bunch-number errors count
CRC-good frames whose header differs from the expected number, and lock losses
count framing errors of a locked receiver. Each is 16 bits and saturates.

A frame is *clean* when its CRC is good, its header equals its tag, it was
released matching its crossing, and no word of it underflowed.

Alignment and release
---------------------

Each link has a 128-word elastic buffer. The aligner releases the frames of
one crossing from the buffers of every link together, once per crossing, at
a programmed release latency ``L`` (LATENCY register, 8 to 255 cycles):

.. code-block:: text

   R(B) = P0(B) + L

is the release cycle of the crossing with local bunch number B. Releases are
never closer than ten cycles.

*Arrival.* A link word presented at the port in cycle t can be released from
cycle t + 3 on. Release of crossing B reads word w of every link in cycle
R(B) + w, so a link's frame is released intact when every word w of it was
presented no later than cycle R(B) + w - 3. The smallest release latency that
a link pattern allows is the smallest L for which this holds for the latest
link, counting the tower links and the enabled strip links only. The side
inputs have a release of their own (section Side release).

*Tag match.* At R(B) each link's oldest buffered frame (its head) is compared
with B, modulo 3564 (a difference of 1 to 1781 ahead is newer, otherwise
older):

.. list-table::
   :header-rows: 1

   * - head
     - outcome
     - status bits
   * - tag equal to B
     - released; words read in cycles R(B) to R(B)+9
     - PRESENT, CRC_OK and BCN_OK as the receiver found them
   * - tag newer than B, or no head
     - kept for a later release; the link releases zeros; a newer head is
       counted as a tag error
     - MISSING
   * - tag older than B
     - the buffer is emptied; the link releases zeros; counted as a tag
       error and as a restart
     - DROPPED, RESTART
   * - matching head whose word w is not yet written at R(B)+w
     - the rest of the frame is released as zeros and the buffer is emptied;
       counted
     - PRESENT, UNDERFLOW, RESTART; CRC_OK and BCN_OK 0

An older head empties the whole buffer so that the next complete frame is
compared afresh and waits for its own release, because dropping one frame a
crossing can leave a link one frame behind for ever.

*Overflow.* A link whose frames arrive s cycles before the latest cycle that
their release allows, word w of crossing B being presented in cycle
R(B) + w - 3 - s, is emptied and counted as an overflow when s is
SKEW_LIMIT + 23 or more, and never when s is SKEW_LIMIT + 22 or less.
*Abort.* A frame that the receiver aborts is removed from the buffer and
counted, also one that the buffer was discarding after an emptying. Lock loss
and resync empty the link's buffer. The release that carries RESTART after
an emptying is given in section Pipeline rows. A frame aborted while it is
being released completes as UNDERFLOW.
An emptying caused by a word or a resync that the receiver takes in cycle t
reaches the release reads in cycle t + 3, as that word itself would, so a
release that reads the link in cycle t + 3 or later is cut there and frames
not yet released are lost. An emptying that reaches the reads in cycle R(B)
itself empties the buffer before the tag compare, so the link is MISSING with
RESTART and counts no tag error. The aligner's own flush (section Release
schedule changes) reaches the reads of its own cycle, so a flush in cycle R(B)
has this outcome too. One that reaches the reads in R(B) + 1 cuts a release
whose head matched at word 0 (PRESENT, UNDERFLOW, RESTART). After a buffer is emptied,
words are discarded until the next word 0.

*Missing strobes* do not stop releases, because the local phase runs on.

Disabled strip links
~~~~~~~~~~~~~~~~~~~~

STRIP_ENABLE has one bit per strip link and is 0 after reset. It is a
shadowed real-time table, so a commit changes it for the token crossing and
every later release (section Configuration and commit).

The receiver of a disabled strip link works as every receiver does: it
locks, checks, tags, counts CRC errors, bunch-number errors and lock losses,
and shows them in its receiver registers. Everything after the receiver
leaves the link out:

- its buffer keeps no word, so it counts no tag error, underflow, overflow
  or abort and never calls for a larger release latency;
- every release gives it zero words and a status byte of 0;
- it is never zeroed, and its probation count is held at 2;
- its bit of the zeroed-link mask in the result frame is 0, and it never sets
  a link-error flag;
- its receiver errors set no bit of ERROR_STATUS or STRIP_ERROR_STATUS.

A status byte of 0 marks a disabled strip link, because every release of any
other link sets exactly one of PRESENT, MISSING and DROPPED. A disabled strip
link therefore changes no result frame, jet frame, event or latency, whatever
arrives on its port. With STRIP_ENABLE, SHAPE_ENABLE, FINE_SLICES and
PU_TABLE at their reset values, every result frame and jet frame holds
exactly what interface version 1.1 gave for the same inputs, and every event
holds what 1.1 gave for the same accept outcomes. The frames leave six cycles
later than in that version (section Latency), two for the shape codes and
four for the pile-up subtraction, and so do the result and jet rows of the
readout pipeline and the completion of a commit. An event that waits for its
result slice therefore leaves six cycles later, an accept that finds the
stores nearly full can be truncated where 1.1 kept it, and an ARM in those
six cycles can be refused where 1.1 accepted it.

*Enabling.* Let x be the token crossing of a commit that enables strip link
*j*. Its release of x finds an empty buffer: zeros with MISSING and RESTART.
The buffer keeps the words presented at the port from cycle R(x) - 1 on,
starting with the first word 0 among them, and the releases after x follow
the rules above. With the link's frames back to back at a slack s of 8 cycles
or less (word 0 of crossing m presented in cycle R(m) - 3 - s), and no error,
and a commit that leaves LATENCY unchanged, the link is zeroed in crossings
x, x + 1 and x + 2 by the probation rule (section Tower map) and used from
crossing x + 3 on. A commit that also changes LATENCY restarts every link
(section Release schedule changes), and the link serves its probation after
that restart like every other link. While it is zeroed its
mask bit is set and the windows it feeds carry the link-error flag.

*Disabling.* A commit that disables strip link *j* with token crossing x
empties its buffer at R(x), and the link is out from the release of x on,
which gives zeros with status byte 0. Aligner counts of the link stop there.

Release schedule changes
~~~~~~~~~~~~~~~~~~~~~~~~

A committed latency change takes effect after the release of the crossing that
carries the commit token. A timing resync takes effect at the strobe that sets
the new phase, and releases of crossings begun before it that have not started
are cancelled. In both cases, at the cycle ``F`` that is the later of the
effect cycle and the last release plus ten, the buffer of every link 0 to 21
is emptied and every such link's next release carries RESTART, except that a
disabled strip link's status byte stays 0. Words presented at the port before
cycle F - 2 are discarded. The side lanes follow on the side schedule
(section Side schedule changes).

Afterwards a crossing B is released at ``P0(B) + L`` only if that cycle is at
least ten cycles after the previous release; otherwise it is skipped. For a
latency change from L to a smaller L' this skips ``ceil((L - L') / 10)``
crossings. A skipped crossing produces no result frame, no side frame and no
pipeline row; the result port is idle in its place. Its readout pipeline row
reads as empty.

Bunch-counter reset inside the orbit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``bcr`` normally arrives with the crossing after bunch number 3563 and
changes nothing. A crossing n whose bits include ``bcr`` while the previous
crossing's bunch number is not 3563 moves the local count. The link sources
are expected to take the same ``bcr``, so their frames of crossing n and later
carry bunch numbers counted from 0 at crossing n. The receivers, however, would
go on tagging frames with the old count, and a head whose tag is newer than
the crossing being released is kept until the buffer overflows. The block
therefore recovers as follows:

1. Crossing n adds one to the timing-error count at the end of cycle
   P0(n) + 5, in addition to a stray strobe counted in the same cycle.
2. Every link 0 to 21 is resynced exactly as by a LINK_RESYNC write of
   0x3FFFFF whose handshake cycle is P0(n) + D, with D found as described
   below. The side inputs are resynced on the side schedule (section Side
   inputs after a bunch-counter reset). When
   crossing n - 2 is released, ``D = max(6, L - 22)``, where L is the
   latency at which it is released, ``R(n - 2) - P0(n - 2)``. Words
   presented in cycle P0(n) + D and later are seen by the fresh hunt.
3. A later crossing n' that moves the count is detected in cycle
   P0(n') + 5. When that cycle is before P0(n) + D, only the resync of n' is
   made. Otherwise both are made.

The resync can come before the release of crossing n - 2, so D is found from
the active release latency of the aligner, the value that ALIGN_STATUS bits
7:0 report (40 after reset). D is the smallest d of 6 or more for which
``d >= A - 22``, A being the active latency in cycle P0(n) + d - 1. D is 6,
whatever the active latency, when crossing n - 2 or n - 1 has been released
in cycle P0(n) + 4 or earlier.

When crossing n - 2 is released, this D equals ``max(6, L - 22)`` with L its
latency, for any commit in flight. A committed LATENCY value becomes active in cycle R(x) + 1,
where x is the crossing whose release carries the commit token (section
Configuration and commit), and releases are at least ten cycles apart. The
active latency in a cycle t is therefore the latency of the first crossing
released in cycle t or later.

- For L of 28 or more, cycle P0(n) + L - 23 is R(n - 2) - 3 and its first
  crossing released is n - 2, so d = L - 22 is taken. For a smaller d, cycle
  P0(n) + d - 1 comes before R(n - 2) - 3, and its first crossing released is
  either n - 2, whose L exceeds d + 22, or an earlier crossing m, whose
  latency is at least d + 29 because R(m) is not before that cycle and P0(m)
  is P0(n) - 30 or earlier.
- For L of 25 to 27, cycle P0(n) + 5 is at most R(n - 2) and its first
  crossing released is n - 2, so A is L and D is 6.
- For L of 24 or less, crossing n - 2 is released by cycle P0(n) + 4, and D
  is 6.

A commit whose token crossing is n - 2, n - 1 or n, raising or lowering the
latency, makes its value active after R(n - 2), in no cycle that is read. A
commit whose token crossing x is n - 3 or earlier makes its value active from
R(x) + 1, at least nine cycles before R(n - 2), and L is the new value, also
when R(x) is after P0(n) + 5.

When a commit lowers the latency to L' and crossing n - 2 is skipped, the
rule gives ``D = max(6, L' - 22, R(x) + 2 - P0(n))``, with x the token
crossing. Every cycle up to R(x) has x or an earlier crossing as its first
release and gives no d, and from R(x) + 1 on A is L', the latency of every
crossing released after x. The resync is then made for the latency that
would have released crossing n - 2, but not before cycle R(x) + 2.

D is chosen so that no frame of crossing n - 2 or earlier reaches the fresh
hunt. The last word 0 of crossing n - 2 that can still be released intact is
presented in cycle R(n - 2) - 3 = P0(n) + L - 23. A hunt that started on it
would pass on the frame of crossing n - 1, which carries the old count, load
the expected bunch number from it and tag the frames after the ``bcr`` with
the old count again.

The first crossing after reset has bunch number 0 whatever its bits, so a
``bcr`` there counts nothing and resyncs nothing. When the first crossing
after a timing resync carries ``bcr`` and the latest recorded crossing's bunch
number is not 3563, the links are
resynced as in step 2, and the side inputs as after any such ``bcr``, but no
timing error is counted, because the restart was
commanded.

After the resync a link's buffer is empty and its receiver hunts. The receiver
locks on the first two start-of-frame words presented in cycle P0(n) + D or
later, and the frame of the second, of crossing n + J, is the first passed on.
Its tag is its own header. When the link source follows the ``bcr``, that tag
equals the local bunch number of n + J. Some release between the resync and
that of n + J carries RESTART, and no clean frame is released in between, so
by the rules of probation (section Tower map) the link is zeroed in crossings
n + J and n + J + 1 and used from crossing n + J + 2 on. What the releases
between the resync and that of n + J carry depends on where the resync cuts
the link's frames, within the rules of Alignment and release.

For a testbench this gives the following bound. Let every link present its
frames back to back from the frame of crossing n - 2 on (``s_link_valid``
high in every cycle, start-of-frame on every tenth word), with word 0 of the
frame of crossing m presented in cycle R(m) - 3 - s for a slack s of 0 or
more that is fixed per link and small enough that the buffer never
overflows. Let no crossing from n - 2 to the check carry a commit token or be
skipped, and let no other strobe error, ``bcr`` or resync occur. A commit
carried by an earlier crossing may still be pending, because crossing n - 2
and every later one are released at its latency, which is then L. Then

.. code-block:: text

   J = ceil((D + 3 + s - L) / 10) + 1

and every crossing from n + J + 2 on is released intact, clean and not
zeroed on that link. For L of 28 or more and a slack of at most 9 cycles on
every link, J is 0, so every crossing from n + 2 on is released intact and
used on every link. Each further ten cycles of slack add one crossing. A link
whose source does not take the ``bcr`` keeps the old count in its headers and
is not recovered.

Tower map
---------

*Positions.* The environment has 19 phi rows (0 to 18), 11 eta columns (0 to
10) and two layers (0 em, 1 hadronic). Position index

.. code-block:: text

   pos = (layer * 19 + phi) * 11 + eta        (0 to 417)

Core tower (p, e), p = 0 to 15, e = 0 to 7, is environment (p + 1, e + 1).

*Slot table.* Slots are numbered ``s = 48 * link + slot`` (0 to 575). Each slot has an enable bit and a
position (phi, eta, layer). Enabled slots feed distinct positions. A position
fed by no enabled slot reads zero. After reset slot s < 418 is enabled and
feeds position s, and slots 418 to 575 are disabled.

*Masks.* A masked position reads zero (418 mask bits, all clear after reset).

*Zeroing and probation.* Each link has a probation count. Reset sets it to 2
for every link. At each release of a crossing, for each link:

1. If the link's status has RESTART, its count becomes 2.
2. If the frame is clean, the link is used when the count is 0; otherwise the
   link is zeroed and the count drops by one.
3. If the frame is not clean, the link is zeroed and the count is unchanged.

A zeroed link contributes zeros to every position it feeds. So a CRC or
bunch-number error zeroes only its own frame, and after a restart the first
frame used is the third clean one. The result frame and every readout row
record which links were zeroed. The strip links follow the same rule with
counts of their own, except that a disabled strip link is never zeroed and
its count is held at 2.

Strip map
---------

*Positions.* Strip position (p, e), p = 0 to 16, e = 0 to 8, is the em tower
of core coordinates (p, e) of section Algorithm, that is environment position
(p + 1, e + 1) of the em layer. These
153 positions are every tower of the windows' 2x2 cores. Position index

.. code-block:: text

   q = 9 * p + e        (0 to 152)

*Group table.* Groups are numbered ``g = 16 * j + n`` (0 to 159), group n of
strip link j lying in word ``1 + n div 2``, bits 31:0 for even n and 63:32
for odd n. Each group has an enable bit and a position (phi, eta). Enabled
groups feed distinct positions, and the four strips of a group become the
four strips of its position, strip k to strip k. A position fed by no enabled
group reads zero. After reset group g < 153 is enabled and feeds position g
(phi g div 9, eta g mod 9), and groups 153 to 159 are disabled, so strip
links 0 to 8 feed 16 positions each and strip link 9 feeds positions 144 to
152 with its groups 0 to 8. The reset table changes nothing while
STRIP_ENABLE is 0.

Software reads and writes the group table (STRIP_GROUP). Beside it the block
keeps a position-indexed selector, which every accepted write updates in the
same access, and a write that would feed a position already fed by another
enabled group is refused and changes neither, so a position never has two
sources.

*Zeroing.* The strips of a position read zero when it has no source, when its
source link is disabled or zeroed in the crossing, or when the mask bit of
its em tower (tower map position (p + 1) * 11 + e + 1) is set. Strips are
otherwise used as received, with no other correction.

The strips of a crossing are mapped with the group table, the STRIP_ENABLE
value and the masks that are active for that crossing.

Pile-up subtraction
-------------------

The towers of a crossing are corrected for pile-up before any sum is formed.
The towers after mapping, masking and zeroing form the *raw image*. For each
eta ring the block estimates the pile-up of the crossing from the ring's own
core towers and subtracts it from every tower of the ring, which gives the
*corrected image*. A ring is one environment eta column ``c`` (0 to 10) of one
layer ``l``, that is the 19 positions of that column and layer, so there are
22 rings. Strips are never corrected.

*Estimate.* Ring (l, c) uses CEIL, SCALE and OFFSET of layer l and eta bin

.. code-block:: text

   b = COL_BIN(min(max(c - 1, 0), 7))

so environment column c = 1 to 8 takes the bin of core column c - 1, and the
columns 0, 9 and 10 outside the core take the bin of the nearest core column
(0, 7 and 7). With ``t(y)`` the raw tower of the ring in environment phi row
y:

.. code-block:: text

   sum  = sum over y = 1..16 of min(t(y), CEIL)                   (14 bits)
   n    = number of live positions among rows y = 1..16            (0 to 16)
   K(n) = 0 for n = 0, otherwise ceil(65536 / n)                  (17 bits)
   S    = min(1023, floor(sum * K(n) * SCALE / 2^23) + OFFSET)    (10 bits)

Rows 1 to 16 are the core phi rows. A position is *live* in a crossing when
an enabled slot feeds it, its mask bit is clear and the link of that slot is
not zeroed in the crossing. A position that is not live reads zero in the raw
image, so it adds nothing to the sum and is left out of n. K(1) to K(16)
are:

.. code-block:: text

   65536  32768  21846  16384  13108  10923   9363   8192
    7282   6554   5958   5462   5042   4682   4370   4096

K(n) is rounded up, so a ring whose live core towers all equal x, with x at
most CEIL, gets S = x + OFFSET (before the limit) at SCALE 128 for every n
from 1 to 16. A zeroed link therefore does not lower the estimate of a
uniform ring that it feeds. For other rings S can exceed the exact scaled
mean by at most one count. The product is exact. Because the sum is at most
n times 1023, sum * K(n) is below 2^27. With 16 live positions, S is floor(sum * SCALE / 2048) + OFFSET,
that is the mean of the clamped towers times SCALE / 128. With n = 0, S is
OFFSET.

*Subtraction.* Every tower t of the ring, including the phi rows 0, 17 and 18
outside the core, becomes

.. code-block:: text

   t' = 1023               when t = 1023
   t' = max(0, t - S)      otherwise

A saturated tower therefore keeps its saturation, and no tower reaches 1023
by the subtraction.

With PU_TABLE at its reset value (every field 0), S is 0 in every ring, the
corrected image equals the raw image and every result, frame and event is the
same as without the subtraction. Each crossing is corrected with the
PU_TABLE and COL_BIN values active for it (section Configuration and commit).

*Examples.* One ring, with the 16 core towers given and every one of them
live unless stated:

.. list-table::
   :header-rows: 1
   :widths: 40 8 8 8 8 8 8

   * - core towers
     - CEIL
     - SCALE
     - OFFSET
     - n
     - sum
     - S
   * - 16 of 20
     - 1023
     - 128
     - 0
     - 16
     - 320
     - 20
   * - 12 live of 20, 4 from a zeroed link
     - 1023
     - 128
     - 0
     - 12
     - 240
     - 20
   * - one of 1023, 15 of 0
     - 100
     - 128
     - 0
     - 16
     - 100
     - 6
   * - 16 of 1023
     - 1023
     - 255
     - 255
     - 16
     - 16368
     - 1023
   * - 3 live of 10, 10 and 11, 13 masked
     - 1023
     - 128
     - 0
     - 3
     - 31
     - 10
   * - one live of 300, 15 masked
     - 1023
     - 128
     - 0
     - 1
     - 300
     - 300
   * - 16 masked
     - 1023
     - 255
     - 7
     - 0
     - 0
     - 7

In the second row 240 * 5462 * 128 / 2^23 is 20.002, so S is the mean of 20,
which a K(12) rounded down to 5461 would have made 19. In the fourth row the
scaled mean is 2 038 and OFFSET makes it 2 293 before the limit. With S = 20,
towers of 1023, 1022, 100 and 15 become 1023, 1002, 80 and 0.

*Which image is used.* Every sum, test and reported value of section
Algorithm is formed from the corrected image: the em pairs, the hadronic
core, the rings, ``em_et``, ``tau_et``, the RoI core of the object word, C
and H of the shower shape, the jet ET and the RoI core that a jet set
compares, and the energy sums. Only the local-maximum test uses the raw image
(section Algorithm, Declustering). A tower of 1023 is the same in both images,
and a position reads zero in both when its link is zeroed, so the saturation
and link-error flags do not depend on the subtraction. The readout keeps the
link words as received, so the subtraction can be redone offline from the
tables.

Algorithm
---------

Notation: ``em(p, e)`` and ``had(p, e)`` are the towers of core coordinates
(p, e) in the corrected image (section Pile-up subtraction), for p = -1 to 17 and e = -1 to 9 (environment p + 1,
e + 1). Window (p, e), p = 0 to 15, e = 0 to 7, covers phi p-1 to p+2 and eta
e-1 to e+2, and its 2x2 core is (p..p+1, e..e+1).

.. list-table::
   :header-rows: 1

   * - sum
     - definition
     - width
   * - em pair 0 to 3
     - em(p,e)+em(p+1,e), em(p,e+1)+em(p+1,e+1), em(p,e)+em(p,e+1),
       em(p+1,e)+em(p+1,e+1)
     - 11
   * - hadronic core
     - sum of had over the 2x2 core
     - 12
   * - em ring, hadronic ring
     - sum over the 4x4 of that layer, less its 2x2 core
     - 14
   * - RoI core ``roi(p, e)``
     - sum of em and had over the 2x2 core
     - 14

*Cluster ET.* ``em_et`` is the largest em pair. ``tau_et`` is the largest em
pair plus the hadronic core, saturated at 4095. Cluster sums are saturated at
4095 and isolation sums (rings and hadronic core) at 1023 before comparison.

*Tests.* For threshold set k with the column's eta bin b, thresholds
``cluster``, ``em_iso``, ``had_iso`` and ``had_core``:

- em test: some em pair > cluster, and em ring < em_iso, hadronic ring <
  had_iso and hadronic core < had_core, and every shape test that
  SHAPE_ENABLE enables for set k passes (section Shower shape);
- tau test: some em pair plus the hadronic core > cluster (each of the four
  sums saturated at 4095), and em ring < em_iso and hadronic ring < had_iso.

Sets 0 to 7 use the em test. Sets 8 to 15 use the tau test when their SET_MODE
bit is set and the em test otherwise.

*Declustering.* The local-maximum test compares ``rroi(p, e)``, the RoI
core of window (p, e) formed like ``roi(p, e)`` from the raw image. A tower
near the chip edge is also seen by the neighboring chip, which may subtract
a different estimate from it, and the raw sums keep the two chips' decisions
consistent. Window (p, e) is a local maximum when

.. code-block:: text

   rroi(p,e) >  rroi(p+1,e-1), rroi(p+1,e), rroi(p+1,e+1), rroi(p,e+1)
   rroi(p,e) >= rroi(p-1,e-1), rroi(p-1,e), rroi(p-1,e+1), rroi(p,e-1)

with exact 14-bit sums. A window that passes a set on its corrected sums
therefore gives no hit when a raw neighbor is the local maximum, even if that
neighbor fails the set after the subtraction. The neighbor windows p = -1 and 16 and e = -1 and 8
lie in the environment and are compared like the others. The corners
(+1, -1) and (-1, +1) are each on one strict and one non-strict side, so of
any two neighbors exactly one comparison is strict: two windows within each
other's 3x3 neighborhood are never both local maxima, and every plateau of
equal sums that lies wholly inside the core has exactly one. A plateau that
reaches a neighbor window outside the core (p = 16 or e = 8) can have its
maximum there, in which case this chip reports none and the neighboring chip
reports it.

*Saturation.* A window with a tower of 1023 anywhere in its 4x4x2 area passes
every set's test without comparison and is flagged saturated. It must still be
a local maximum to hit.

*Hits.* Window (p, e) hits set k when it is a local maximum and passes set k.

*Link error.* A window is flagged when any of its 32 positions is fed by a
tower link zeroed in that crossing, or when any of its four core strip
positions is fed by an enabled strip link zeroed in that crossing. A masked
position flags nothing, because it reads zero whatever its link delivers,
and a strip position whose em tower is masked flags nothing for the same
reason.

Shower shape
~~~~~~~~~~~~

For window (p, e) the strips of its 2x2 core are summed over the core's two
phi rows. With ``strip(p, e, k)`` strip k of strip position (p, e) after
mapping and zeroing:

.. code-block:: text

   s(k) = strip(p, e, k)     + strip(p+1, e, k)          k = 0..3   (9 bits)
   s(k) = strip(p, e+1, k-4) + strip(p+1, e+1, k-4)      k = 4..7
   E8   = s(0) + ... + s(7)                                         (12 bits)

so k = 0 to 3 are the strips of eta column e and k = 4 to 7 those of column
e + 1, in eta order. Let s(-1) = s(8) = 0, and let M1 be the sum of k s(k)
over k = 0 to 7. The peak k* is chosen by these rules in turn:

1. the largest s(k);
2. among equal largest values, the larger neighbor sum s(k-1) + s(k+1);
3. among equal neighbor sums, the smaller W(k), the sum of s(m) (m - k)^2
   over m = 0 to 7, which is the candidate nearer the centroid of the
   profile. For two candidates a < b, a has the smaller or equal W exactly
   when 2 M1 <= (a + b) E8;
4. among equal W(k), the lower k.

Candidates left after rule 3 have equal E3 and W, so a profile and its mirror
image in eta give the same codes. Then

.. code-block:: text

   E3 = s(k*-1) + s(k*) + s(k*+1)                                   (11 bits)
   W  = W(k*) = sum over k = 0..7 of s(k) * (k - k*)^2              (17 bits)
   C  = em(p,e) + em(p+1,e) + em(p,e+1) + em(p+1,e+1)               (12 bits)
   H  = had(p,e) + had(p+1,e) + had(p,e+1) + had(p+1,e+1)           (12 bits)

C and H are the em and hadronic 2x2 core sums of the corrected image. The three 8-bit codes are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - code
     - value
   * - concentration
     - 255 when E8 = 0, otherwise min(255, floor(256 E3 / E8))
   * - width
     - 0 when E8 = 0, 255 when W >= 4 E8, otherwise floor(64 W / E8)
   * - hadronic fraction
     - 0 when C + H = 0, otherwise min(255, floor(256 H / (C + H)))

The concentration is 255 when E8 = 0 or E3 = E8, the hadronic fraction is
255 when C = 0 and H > 0, and the width is 255 when W >= 4 E8, which would
give a quotient of 256 or more (up to 3 136). These implications do not
reverse: 1, 0, 0, 200, 99, 0, 0, 0 has E3 < E8 and a concentration of 255,
0, 0, 0, 100, 3, 0, 0, 34 has W = 4 E8 - 1 and a width of 255, C = 1 and
H = 300 give a hadronic fraction of 255, and a single strip gives a width of
0 with E8 above 0.

*Shape tests.* Each set has, per eta bin, a minimum concentration, a maximum
width and a maximum hadronic fraction (THR_C), and three enable bits
(SHAPE_ENABLE: bit 0 concentration, bit 1 width, bit 2 hadronic fraction).
The tests are

.. code-block:: text

   concentration code >= minimum concentration
   width code         <= maximum width
   hadronic fraction  <= maximum hadronic fraction

with the thresholds of the column's eta bin b, as for the other thresholds,
and only the enabled ones apply, in the em test only. A set in tau mode
ignores its shape enables and thresholds, which keep their values. A window
with a strip of 255 anywhere in its 2x2 core (strip saturation) passes every
shape test without comparison and is still compared on its cluster and
isolation sums. Strip saturation sets no flag in the object: the object's
saturated bit keeps its meaning of a tower of 1023 in the 4x4x2 area. A
window with a saturated tower passes every set's test, shape tests included.

With SHAPE_ENABLE at 0 for every set, or with the reset thresholds (minimum
concentration 0, maximum width and hadronic fraction 255), every shape test
passes and every hit is the one without shape tests. With every strip zero
the concentration is 255 and the width 0, so only the hadronic fraction test
can fail.

*Examples.* Codes of windows with the given s(0) to s(7):

.. list-table::
   :header-rows: 1
   :widths: 36 8 10 10 10 13 13

   * - s(0) to s(7)
     - k*
     - E8
     - E3
     - W
     - concentration
     - width
   * - 0, 0, 0, 100, 100, 10, 0, 0
     - 4
     - 210
     - 210
     - 110
     - 255
     - 33
   * - 0, 0, 10, 100, 100, 0, 0, 0
     - 3
     - 210
     - 210
     - 110
     - 255
     - 33
   * - 510, 0, 0, 0, 0, 0, 0, 510
     - 0
     - 1020
     - 510
     - 24990
     - 128
     - 255
   * - 0, 0, 0, 80, 0, 20, 0, 0
     - 3
     - 100
     - 80
     - 80
     - 204
     - 51
   * - 0, 0, 25, 0, 100, 0, 25, 0
     - 4
     - 150
     - 100
     - 200
     - 170
     - 85
   * - 0, 0, 0, 70, 0, 0, 0, 30
     - 3
     - 100
     - 70
     - 480
     - 179
     - 255
   * - 0, 0, 100, 0, 100, 0, 0, 10
     - 4
     - 210
     - 100
     - 490
     - 121
     - 149
   * - 10, 0, 0, 100, 0, 100, 0, 0
     - 3
     - 210
     - 100
     - 490
     - 121
     - 149
   * - all zero
     - 0
     - 0
     - 0
     - 0
     - 255
     - 0

The first two rows are mirror images: the peaks of 100 at k = 3 and 4 tie,
and the neighbor sums 100 and 110 pick the peak beside the 10 in each. Taking
the lower k instead would give 243 and 42 for the first profile. In the third
row the two peaks tie with equal neighbor sums of 0, so k* is 0, and 64 W / E8
would be 1 568. It also has strips of 255, so the window passes every shape
test whatever its codes. In the next rows the two peaks of 100 tie with equal
neighbor sums of 0, and rule 3 picks the peak nearer the 10: with M1 = 670,
2 M1 = 1 340 is above (2 + 4) 210 = 1 260, so k* is 4, and the mirror image
with M1 = 800 gives 1 600 <= (3 + 5) 210 and k* = 3. Taking the lower k
would give the first profile k* = 2 and a width of 198 against its mirror's
149. For the hadronic fraction, C = 90 and H = 10 give
25, C = 300 and H = 20 give 16, C = 0 and H = 5 give 255, and C = H = 0
gives 0.

Objects
~~~~~~~

The 32 groups are the 2x2 blocks of windows (2i..2i+1, 2j..2j+1), with group
index ``g = i + 8 j``. A group contains at most one local maximum. It has an
object when that window hits any set. An object's sort key is its ``tau_et``
when it hits some set in tau mode and its ``em_et`` otherwise. Up to eight
objects are reported, largest key first, ties broken by the lower group index.
The overflow flag is set when more than eight groups have objects. The
multiplicity of set k is the number of windows that hit it, saturated at 7.

Jets
~~~~

A jet window is the 4x4x2 area of window (p, e), so there are 128 jet windows
on the same grid. Its jet ET is exact, at most 32 736:

.. code-block:: text

   jet_et(p, e) = roi(p, e) + em ring + hadronic ring        (15 bits)

There are eight jet sets. Set j has a 15-bit threshold ``jet_thr`` per eta
bin, taken for window column e from the bin of COL_BIN e as for the cluster
sets, and a size bit (JET_SIZE bit j). The compared sum of set j is
``jet_et`` when the size bit is 0 and ``roi`` when it is 1. A window passes
set j when its compared sum is greater than ``jet_thr``. A window with a
tower of 1023 anywhere in its 4x4x2 area passes every jet set without
comparison and is flagged saturated. Window (p, e) hits jet set j when it is a
local maximum by the declustering rule above and passes set j.

A group (the 2x2 blocks of windows defined under Objects) has a jet when its
local maximum hits any jet set. A jet reports ``jet_et``, or 32 767 when the
window is saturated, and that value is its sort key. Up to eight jets are
reported, largest key first, ties broken by the lower group index. The jet
overflow flag is set when more than eight groups have jets. The multiplicity
of jet set j is the number of windows that hit it, saturated at 7. A jet is
flagged with a link error when any of its 32 positions is fed by a tower link
zeroed in that crossing. Strip links never flag a jet.

Energy sums
~~~~~~~~~~~

The energy sums cover the 256 towers of the core, ``em(p, e)`` and
``had(p, e)`` for p = 0 to 15 and e = 0 to 7, of the corrected image. The environment outside the core is never counted. A core tower
counts when its ET is at least the noise cut of its layer for the eta bin of
COL_BIN e (NOISE_CUT), so a cut of 0 counts every tower. With ``c(t)`` the
tower t if it counts and 0 otherwise:

.. code-block:: text

   row(p) = sum over e = 0..7 and both layers of c(t)            (14 bits)
   ET     = sum over p of row(p)                                 (18 bits)
   Ex     = floor( sum over p of cos(p) * row(p) / 1024 )        (signed 20 bits)
   Ey     = floor( sum over p of sin(p) * row(p) / 1024 )        (signed 20 bits)

``cos(p)`` and ``sin(p)`` are the signed 12-bit weights of phi row p
(WEIGHT_COS and WEIGHT_SIN, -2048 to 2047, in units of 1/1024). The sums of
products are exact and floor rounds toward minus infinity, so Ex is the
exact sum shifted right arithmetically by ten bits. Ex and Ey cannot
overflow. The energy saturation flag is set when any core tower is 1023,
whether or not it counts, and the sums are still formed from the tower values.

Result frame
------------

Each released crossing produces one frame of ten words on ``m_result_*``,
``m_result_valid`` high for ten consecutive cycles and ``m_result_sof`` with
word 0. There is no backpressure.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - bunch number of the crossing
   * - 0
     - 59:12
     - multiplicity of set k in bits 3k+14:3k+12
   * - 1 to 8
     - 63:0
     - objects, largest first; unused words are zero
   * - 9
     - 31:0
     - CRC-32 of words 0 to 8
   * - 9
     - 32
     - overflow
   * - 9
     - 44:33
     - links zeroed in this crossing, link i in bit 33+i
   * - 9
     - 54:45
     - enabled strip links zeroed in this crossing, strip link j in bit
       45+j (0 for a disabled strip link)

Object word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 4:1
     - phi p of the window (0 to 15)
   * - 7:5
     - eta e of the window (0 to 7)
   * - 23:8
     - hit bits, set k in bit 8+k
   * - 35:24
     - em_et
   * - 47:36
     - tau_et
   * - 61:48
     - roi(p, e)
   * - 62
     - saturated
   * - 63
     - link error

Unnamed bits are zero.

Latency
~~~~~~~

Word 0 of the result frame of crossing B leaves in cycle ``R(B) + 40``,
identical for every crossing, every skew and every setting, including
STRIP_ENABLE, SHAPE_ENABLE and PU_TABLE at 0. At the smallest release latency
that the latest link allows, with that link's words back to back, this is 35
cycles after the cycle in which the latest link presents word 8. Four of
these cycles are the pile-up subtraction, which takes them whatever
the tables hold. The latest link is
the latest of the tower links and the enabled strip links.

Jet frame
---------

Each released crossing also produces one frame of ten words on ``m_jet_*``,
in exactly the cycles of that crossing's result frame: ``m_jet_valid`` is high
in the cycles in which ``m_result_valid`` is high and ``m_jet_sof`` with
``m_result_sof``. A crossing without a result frame has no jet frame. There
is no backpressure.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - bunch number of the crossing
   * - 0
     - 35:12
     - multiplicity of jet set j in bits 3j+14:3j+12
   * - 0
     - 36
     - jet overflow
   * - 0
     - 48:37
     - links zeroed in this crossing, link i in bit 37+i
   * - 0
     - 63:56
     - 0x1E, so that a jet slice is never all zero
   * - 1
     - 17:0
     - ET
   * - 1
     - 37:18
     - Ex, two's complement
   * - 1
     - 57:38
     - Ey, two's complement
   * - 1
     - 58
     - energy saturation
   * - 2 to 5
     - 63:0
     - jets, largest first, jet i in word 2 + i div 2, bits
       32(i mod 2)+31:32(i mod 2); unused jets are zero
   * - 6 to 8
     - 63:0
     - zero
   * - 9
     - 31:0
     - CRC-32 of words 0 to 8

Jet:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - phi p of the window (0 to 15)
   * - 6:4
     - eta e of the window (0 to 7)
   * - 21:7
     - jet ET, 32 767 when saturated
   * - 29:22
     - hit bits, jet set j in bit 22+j
   * - 30
     - saturated
   * - 31
     - link error

A jet always has at least one hit bit set, and a jet whose hit bits are all
zero is an unused one. Unnamed bits are zero.

Word 0 of the jet frame of crossing B leaves in cycle ``R(B) + 40``, the
cycle of result word 0, so its latency is the result frame's. Its
zeroed-link mask holds the tower links only.

Side links
----------

Side links join neighboring chips into a sorting tree. Each chip has two side
inputs, A and B (links 22 and 23 on ``s_side_*``), and one side output on
``m_side_*``. A chip's side output feeds one side input of a neighbor, and a
leaf has no side input in use. For every released crossing the chip merges
its own objects with the lists received for that crossing on its enabled
side inputs and sends the largest eight in a side frame, so the root of the
tree sends the eight largest objects of every chip below it.

SIDE_ENABLE (one bit per side input), SIDE_DELAY (0 to 511 cycles) and
CHIP_ID (8 bits) are shadowed real-time tables, all 0 after reset. A commit
changes them for the token crossing and every later one, as it changes
STRIP_ENABLE (section Configuration and commit). Each crossing carries the
values of its own tables to its side release.

With SIDE_ENABLE, SIDE_DELAY, CHIP_ID and SIDE_SLICES at their reset
values, every result frame, jet frame and event holds exactly what interface
version 1.3 gave for the same inputs and accept outcomes, every latency and
completion cycle of this document is that of 1.3, and the side port carries
the chip's own list in one side frame per released crossing. Register reads
differ from 1.3 in VERSION, in the registers that 1.4 adds, and in these
fields: SPY_STATUS bit 3, which at SIDE_DELAY 0 is set from cycle R(first)
to cycle R(last) + 53 of every capture, bits 23:22 of PLAY_ENABLE and
PLAY_RAW, and bits 11:10 of STRIP_IRQ_ENABLE.

Side frame
~~~~~~~~~~

A side frame has the framing of a link frame: ten words, valid and
start-of-frame, the bunch number in word 0 and the CRC-32 of words 0 to 8 in
word 9 (section CRC-32), so the receiver of a side input checks it as any
link frame.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - bunch number of the crossing
   * - 0
     - 12
     - overflow
   * - 0
     - 13
     - tree error
   * - 0
     - 14
     - input A zeroed
   * - 0
     - 15
     - input B zeroed
   * - 0
     - 63:16
     - multiplicity of set k in bits 3k+18:3k+16
   * - 1 to 8
     - 63:0
     - side objects in the side order; unused words are zero
   * - 9
     - 31:0
     - CRC-32 of words 0 to 8
   * - 9
     - 63:32
     - zero

Side object word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 4:1
     - phi p of the window (0 to 15)
   * - 7:5
     - eta e of the window (0 to 7)
   * - 23:8
     - hit bits, set k in bit 8+k
   * - 35:24
     - em_et
   * - 47:36
     - tau_et
   * - 55:48
     - chip ID of the chip that found the object
   * - 56
     - key: 1 when the key is tau_et, 0 when it is em_et
   * - 61:57
     - zero
   * - 62
     - saturated
   * - 63
     - link error

A chip makes its own side objects from the objects of its result frame: each
object word keeps every field but the RoI core, whose bits 61:48 are
replaced by the crossing's CHIP_ID in bits 55:48 and the key bit in bit 56.
The key bit is 1 when the object hits some set in tau mode (section
Objects). The key of any side object is its ``tau_et`` when bit 56 is set and
its ``em_et`` otherwise, and its group index is ``g = p div 2 + 8 (e div 2)``
from the phi and eta fields of the word.

A received side frame is used only by the merge and recorded only by spy
capture. Its words are passed with all 64 bits, and a received object word
is sent on unchanged when it is among the top eight.

Side order
~~~~~~~~~~

The objects of a merge are ordered by these rules in turn:

1. key, larger first;
2. chip ID, lower first;
3. group index, lower first;
4. input, the chip's own list first, then input A, then input B;
5. position in its input list, word 1 first.

Two objects of one input list differ in position and two objects of
different lists differ in input, so no two objects of a merge are equal in
this order, even when chips share a chip ID or a received list holds two
equal words. Within a chip's own list, where chip ID and input are common,
the order is that of the object selector: larger key first, then lower group
index. For example, with CHIP_ID 0 on a chip and on the chips that feed both
its inputs, and an object of key 100 in group 0 in each of the three lists,
the chip's own object goes to word 1, input A's to word 2 and input B's to
word 3.

Side release
~~~~~~~~~~~~

The side inputs are released on a schedule of their own, at the side release
of each crossing:

.. code-block:: text

   S(B)  = R(B) + 39 + SIDE_DELAY
   Ls    = L + 39 + SIDE_DELAY        so S(B) = P0(B) + Ls

where SIDE_DELAY is the value in B's tables and L the latency with which B
was released. Cycle R(B) + 39 is the first cycle in which the chip's own
sorted objects of B can be read, one cycle before word 0 of its result frame,
pile-up stages included. ``Ls`` is the side release latency.

Every released crossing has one side release, made at S(B), except a
crossing dropped by a SIDE_DELAY change (section Side delay changes). A
crossing that is not released has none. Side releases are therefore at least
ten cycles apart, and they follow the releases across schedule changes
(section Side schedule changes). A side release reads word w of both side
lanes in cycle S(B) + w. A side word presented at ``s_side_*`` in cycle t can
be released from cycle t + 3 on, so a side frame is released intact when
every word w of it was presented no later than cycle S(B) + w - 3.

From cycle R(B) + 39 to S(B) the chip's own list of B waits in a local list
buffer of 64 crossings, with its multiplicities, its overflow flag, the
zeroed-link masks of B's result frame, and the CHIP_ID and SIDE_ENABLE
values of B's tables. At SIDE_DELAY 511 at most 52 crossings wait in it.

Side lanes
~~~~~~~~~~

Each side input has a lane of the aligner's design (section Alignment and
release): a 128-word buffer and the tag match of the head against B at the
side release S(B), with the outcomes and status bits listed there, read with
S(B) in place of R(B). The skew limit of a side lane is fixed at 64 cycles,
whatever SKEW_LIMIT holds, so the overflow rule there applies with 64 in
place of SKEW_LIMIT. Aborts, lock losses and resyncs empty the lane as they
empty a link buffer, and an emptying caused by a word or a resync that the receiver takes
in cycle t reaches the side release reads in cycle t + 3. The status byte of
a side lane has the bits of the link status byte (section Pipeline rows).

Each side input has a probation count, 2 after reset, with the rules of
section Tower map applied at each side release: RESTART sets the count to
2, a clean frame is used when the count is 0 and otherwise lowers it by one,
and a frame that is not clean leaves it unchanged. Side input k is *used* for
crossing B when it is enabled in B's tables, its frame of B is released clean
(section Receiver) and its count is 0. An enabled side input that is not used
is *zeroed*: it contributes nothing to the merge, its zeroed flag (word 0
bit 14 for input A, bit 15 for input B) is set in the side frame of B, and
its status byte has ZEROED. After a restart the first frame used is the third
clean one.

A receiver or lane error of an enabled side input sets its bit of
STRIP_ERROR_STATUS (bit 10 for input A, bit 11 for input B) and bit 1 or 2
of ERROR_STATUS, as a tower link's error sets its ERROR_STATUS bits. A
receiver error is one of an enabled side input when the receiver finds it in
a cycle in which the input's lane keeps words, from cycle S(x) - 1 of the
token crossing x of the commit that enables the input up to cycle S(x) - 1
of the token crossing of the commit that disables it. The
lane counts are in the side region and the receiver counts in the receiver
registers of links 22 and 23 (section Register map).

Disabled side inputs
~~~~~~~~~~~~~~~~~~~~

A side input whose SIDE_ENABLE bit is clear is disabled. Its receiver works
as every receiver does and shows its state and counts in its receiver
registers. Everything after the receiver leaves it out, as for a disabled
strip link:

- its lane keeps no word, so it counts no tag error, underflow, overflow or
  abort;
- every side release gives it zero words and a status byte of 0;
- it is never zeroed, its probation count is held at 2, its zeroed flag is
  never set and it adds nothing to the merge or to any flag;
- its receiver errors set no bit of ERROR_STATUS or STRIP_ERROR_STATUS.

*Enabling.* Let x be the token crossing of a commit that enables side input
k. Its side release of x finds an empty buffer: zeros with MISSING and
RESTART. The lane keeps the words presented at the port from cycle
S(x) - 1 on, starting with the first word 0 among them. With the input's
frames back to back at a slack s of 8 cycles or less (word 0 of crossing m
presented in cycle S(m) - 3 - s), no error, and a commit that changes neither
LATENCY nor SIDE_DELAY, the input is zeroed in crossings x, x + 1 and x + 2
and used from crossing x + 3 on. While it is zeroed its zeroed flag and the
tree error flag are set.

*Disabling.* A commit that disables side input k with token crossing x
empties its lane at S(x), and the input is out from the side release of x
on, with zero words and a status byte of 0. Lane counts of the input stop
there.

Merge
~~~~~

At the side release of crossing B the chip merges up to three lists: its own
list of B and the list of each side input that is used for B. The objects of
a received list are its words 1 to 8 whose valid bit is set, wherever they
lie, each with its word index as its position. The merge does not rely on a
received list being sorted. Words 1 to 8 of the side frame hold the first
eight of all these objects in the side order, largest first, and the words
after the last object are zero.

Word 0 of the side frame of B holds:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - value
   * - multiplicity of set k
     - the sum of set k's multiplicities in the chip's own list and in each
       used list, saturated at 7
   * - overflow
     - set when the chip's own list has overflow (result frame word 9 bit
       32), a used list has overflow, or the merged lists hold more than
       eight valid objects
   * - tree error
     - set when B's result frame has a bit set in its zeroed-link masks
       (word 9 bits 54:33), an enabled side input is zeroed, or a used list
       has its tree error flag
   * - input A zeroed, input B zeroed
     - set when that input is enabled and zeroed in B

A list that is not used, whether disabled or zeroed, adds nothing to any
field. A chip with both side inputs disabled sends its own list: the objects
of its result frame as side objects in the same order, its own
multiplicities and overflow, and a tree error flag that is set exactly when
its result frame records a zeroed link.

Side output
~~~~~~~~~~~

Word 0 of the side frame of crossing B leaves on ``m_side_*`` in cycle

.. code-block:: text

   S(B) + 16

and words 1 to 9 in the nine cycles after, for every side release that is
made. ``m_side_valid`` is high for the ten words and ``m_side_sof`` with word
0, and ``m_side_data`` is zero between frames. There is no backpressure. At
SIDE_DELAY 0 word 0 leaves in cycle R(B) + 55, 15 cycles after word 0 of the
result frame. When side releases are ten cycles apart the side frames follow
each other with no idle cycle.

This side output delay of 16 cycles is the same for every crossing and
setting, with the side inputs enabled or disabled. At the smallest SIDE_DELAY that the latest enabled side input
allows, with that input's words back to back, word 0 leaves 19 cycles after
the input presents its word 0.

Chains of chips
~~~~~~~~~~~~~~~

A chip C (the child) feeds a side input of chip P (the parent) over a side
link whose delay is d cycles, from the child's ``m_side_*`` to the parent's
``s_side_*``. Word w of the child's side frame of crossing B leaves in cycle
S_C(B) + 16 + w and is presented to the parent in cycle S_C(B) + 16 + w + d.
The parent releases it intact when that is no later than S_P(B) + w - 3, and
its lane must not hold it longer than the skew limit allows. With P0_C(B)
and P0_P(B) the phase-0 cycles of crossing B at the two chips, and each
chip's own L and SIDE_DELAY:

.. code-block:: text

   s = P0_P(B) + L_P + SIDE_DELAY_P - (P0_C(B) + L_C + SIDE_DELAY_C) - 19 - d

   0 <= s <= 64

where s is the slack of the child's frames at the parent's side input. For
chips on one timing, with equal P0 for every crossing, and one LATENCY this
is

.. code-block:: text

   SIDE_DELAY_C + 19 + d  <=  SIDE_DELAY_P  <=  SIDE_DELAY_C + 83 + d

Both inputs of a parent are released at one S_P(B), so both of its children
must meet the rule with the parent's one SIDE_DELAY. A child whose subtree
is shallower than its sibling's takes a larger SIDE_DELAY than its own
inputs need, and a leaf can take any SIDE_DELAY. Giving every chip h hops
above the deepest leaves SIDE_DELAY = h (19 + d) meets the rule with s = 0 at
every hop. A tree of depth 7 then needs 7 (19 + d) at its root, which is
within 511 for link delays d up to 54 cycles. At d = 50 the root's
SIDE_DELAY is 7 x (19 + 50) = 483.

Side schedule changes
~~~~~~~~~~~~~~~~~~~~~

A committed latency change or a timing resync (section Release schedule
changes) changes the side schedule with the release schedule. A crossing
released before the change keeps its side release. A crossing whose release
is cancelled, or that is skipped, has no side release. At cycle

.. code-block:: text

   Fs = F + 39 + SIDE_DELAY

with F the flush cycle of section Release schedule changes and SIDE_DELAY
that of the last crossing released before F, both side lanes are emptied and
the next side release of each carries RESTART, except that a disabled side
input's status byte stays 0. Words presented at ``s_side_*`` before cycle
Fs - 2 are discarded. While SIDE_DELAY is the same for the crossings released
before and after F, every side release of a crossing released before F is at
least ten cycles before Fs and every later one is at or after Fs, so the side
lanes are emptied between the same two crossings as the link buffers. The
side inputs then serve probation like the tower links. A commit that changes
LATENCY and SIDE_DELAY together has its token crossing released before F on
the new SIDE_DELAY, so Fs uses the new value.

When a commit lowers SIDE_DELAY and its token crossing T is released in
cycle F or later while S(T) comes before Fs, both side lanes are emptied in
cycle S(T) instead of Fs, words presented at ``s_side_*`` before cycle
S(T) - 2 are discarded, and the side release of T carries RESTART, except
that a disabled side input's status byte stays 0. Every kept side release of
an older crossing is then at least ten cycles before S(T) (section Side
delay changes), and the side inputs serve probation from T.

A change of SIDE_DELAY alone empties no lane (section Side delay changes).

Side delay changes
~~~~~~~~~~~~~~~~~~

Let a commit change SIDE_DELAY from Do to Dn, and let T be its token
crossing. T and every later crossing take their side release on the new
delay, ``S(B) = R(B) + 39 + Dn``. A crossing B released before T keeps its
side release R(B) + 39 + Do, with its side frame and its side row, only when
that cycle is at least ten cycles before S(T):

.. code-block:: text

   R(B) + Do  <=  R(T) + Dn - 10

Otherwise B is dropped: it has no side release, no side frame and no side
row, and the frames that the side lanes hold or receive for it are left to
the lane rules of the next side release that is made. Every dropped side
release would have been in cycle R(T) + 30 or later, and the drops are
decided in cycle R(T) + 2. Raising the delay drops nothing and leaves a gap
of Dn - Do cycles with no side frame. Side frames never overlap.

A commit that changes SIDE_DELAY completes when word 9 of T's side frame
leaves, in cycle ``C = S(T) + 25 = R(T) + 64 + Dn``, which is always later
than word 9 of T's result frame. A commit that leaves SIDE_DELAY unchanged
completes with word 9 of T's result frame, exactly as in interface 1.3
(section Configuration and commit).

*Examples.* LATENCY unchanged, releases ten cycles apart and no crossing
skipped:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - change
     - outcome
   * - 511 to 0
     - S(T) = R(T) + 39. Crossing T - j has its old side release in
       R(T) - 10j + 550, which is kept when j is 53 or more. Crossing T - 53
       is the last sent on the old delay, with word 0 in R(T) + 36. Crossings
       T - 52 to T - 1 are dropped, and their side rows read as empty. Word
       0 of T's side frame leaves in R(T) + 55, and the commit completes in
       R(T) + 64: a shadow write with handshake in R(T) + 64 is refused and
       one in R(T) + 65 is accepted.
   * - 0 to 511
     - S(T) = R(T) + 550. Every older crossing keeps its side release, the
       last, T - 1, with word 0 in R(T) + 45 and word 9 in R(T) + 54. The
       side port is idle from R(T) + 55 to R(T) + 565, word 0 of T's side
       frame leaves in R(T) + 566, and the commit completes in R(T) + 575. No
       side row is missing, but the side rows of T and later are written 511
       cycles later than before.

Side inputs after a bunch-counter reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``bcr`` that moves the count in crossing n (section Bunch-counter reset
inside the orbit) also resyncs both side inputs, exactly as a LINK_RESYNC
write of 0xC00000 whose handshake cycle is P0(n) + Ds. The chips that feed
the side inputs are expected to take the same ``bcr``. A disabled side
input's resync changes only its receiver state.

Ds is found as D is for the tower links, on the side schedule, with the side
release latency in place of L. When the side release of crossing n - 2 is
made,

.. code-block:: text

   Ds = Ls - 22,        Ls = S(n - 2) - P0(n - 2) = L + 39 + SIDE_DELAY

of that crossing. Ls is at least 47, so Ds is at least 25 and the rule's
lower limit of 6 never applies. In general Ds is the smallest d of 6 or more
for which ``d >= As - 22``, where As is the side release latency of the first
crossing whose side release is in cycle P0(n) + d - 1 or later, or, when no
side release is due, the active LATENCY plus 39 plus the active SIDE_DELAY.
The argument of section Bunch-counter reset inside the orbit carries over,
because side releases are in crossing order and at least ten cycles apart:
cycle P0(n) + Ls - 23 is S(n - 2) - 3, and for any smaller d the first side
release in or after cycle P0(n) + d - 1 is that of n - 2, whose Ls exceeds
d + 22, or that of an earlier crossing, whose side release latency is at
least d + 29. The last word 0 of crossing n - 2 that can still be released
intact is presented in cycle S(n - 2) - 3, so no frame of crossing n - 2 or
earlier reaches the fresh hunt. A later crossing n' that moves the count is
detected in cycle P0(n') + 5. When that cycle is before P0(n) + Ds, only the
side resync of n' is made. Otherwise both are made.

The bound of section Bunch-counter reset inside the orbit holds on the side
schedule. Let every enabled side input present its frames back to back from
the frame of crossing n - 2 on, with word 0 of crossing m presented in cycle
S(m) - 3 - s for a slack s that is fixed per input and at most 64, and let no
crossing from n - 2 to the check carry a commit token, be skipped or have its
side release dropped, with no other strobe error, ``bcr`` or resync. Then

.. code-block:: text

   Js = ceil((Ds + 3 + s - Ls) / 10) + 1 = ceil((s - 19) / 10) + 1

and every crossing from n + Js + 2 on is released intact, clean and used on
that input. For a slack of at most 9 cycles Js is 0, so the side inputs are
used again from crossing n + 2, the crossing from which the tower links are
used for L of 28 or more and the same slack. Each further ten cycles of slack
add one crossing. Crossings n - 2 to n + Js + 1 are zeroed on the side
inputs and carry the tree error flag. The resync reaches the side release
reads in cycle S(n - 2) + 1 and cuts the side release of n - 2 after word 0,
crossings n - 1 to n + Js - 1 find no frame, and crossings n + Js and
n + Js + 1 serve probation.

Readout
-------

Pipeline rows
~~~~~~~~~~~~~

Each released crossing is written as one row of each pipeline, at row address
``seq mod 256``, where seq is its local sequence number. A row is *empty* when
its crossing was skipped or has not been written since reset; the row of
crossing X is written by its release, so slices of X can be read once X, or
any later crossing, has been written. Rows are addressed by crossings, not by
writes, so a distance in rows always equals a distance in crossings.

A tower row holds, for every tower link, the frame as released (zeros for a link
that released zeros), with:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 15:0
     - header as received
   * - 0
     - 63:16
     - the crossing's slot-enable bits of this link, slot j in bit 16+j
   * - 1 to 8
     - 59:0
     - towers as received (not masked or zeroed)
   * - 9
     - 31:0
     - CRC as received
   * - 9
     - 39:32
     - link status byte (below)
   * - 9
     - 51:40
     - bunch number of the released crossing
   * - 9
     - 59:52
     - map version: the number of commits the mapper has applied, modulo 256

Link status byte:

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - meaning
   * - 0
     - PRESENT
     - a frame whose tag matched was released
   * - 1
     - CRC_OK
     - its CRC was good
   * - 2
     - BCN_OK
     - its header equalled its tag, also for a CRC-bad frame
   * - 3
     - UNDERFLOW
     - a word was read before it was written
   * - 4
     - MISSING
     - no frame was released (head newer or buffer empty)
   * - 5
     - DROPPED
     - the head was older and the buffer was emptied
   * - 6
     - RESTART
     - the buffer was emptied. A release that finds an older head,
       underflows or is cut carries RESTART itself, and the next release
       does not for that emptying. Any other emptying (lock loss, resync of
       a locked receiver, abort, overflow, flush) gives RESTART to the first
       release that reads word 0 in or after the cycle in which it reaches
       the reads, so an emptying between two releases gives it to the next
       one. Reset gives no RESTART.
   * - 7
     - ZEROED
     - the link's towers or strips were zeroed in this crossing, or the
       side input is enabled and was not used in it

A strip row holds, for every strip link, the frame as released in the same
layout, with these differences:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 31:16
     - the crossing's group-enable bits of this link, group n in bit 16+n;
       all zero when the link is disabled in the crossing
   * - 0
     - 63:32
     - zero
   * - 1 to 8
     - 63:0
     - strips as received (not masked or zeroed)
   * - 9
     - 39:32
     - link status byte; 0 when the link is disabled in the crossing

Word 9 holds the CRC as received in bits 31:0, and the bunch number and the
map version in bits 51:40 and 59:52, as in a tower row.

A result row holds the ten words of the crossing's result frame, and a jet
row, in the same row address of a pipeline of its own, holds words 0 to 5 of
the crossing's jet frame.

A side row, in the same row address of a side pipeline of 256 rows, holds
words 0 to 8 of the crossing's side frame (576 bits). It is written as word 9
of the side frame leaves, in cycle S(B) + 25, which is 15 + SIDE_DELAY cycles
after the result row of the same crossing and at most 526 cycles after it.
Side rows are written in increasing crossing order only. A crossing that has
no side frame, because it was skipped or dropped by a SIDE_DELAY change,
writes no side row, and its side row reads as empty by the rule for skipped
crossings. Side rows settle on their own: a side slice of crossing X can be
read once the side row of X, or of any later crossing, has been written.

Accepts and slices
~~~~~~~~~~~~~~~~~~

An accept in local crossing A (sequence number ``seq_A``) with the active
tower offset ``Ot``, result offset ``Or``, tower slice count ``Nt`` and result
slice count ``Nr`` reads

.. code-block:: text

   tower slice k  (k = 0 .. Nt-1):  crossing seq_A - Ot + k
   strip slice k  (k = 0 .. Nf-1):  crossing seq_A - Ot + k
   result slice k (k = 0 .. Nr-1):  crossing seq_A - Or + k
   jet slice k    (k = 0 .. Nj-1):  crossing seq_A - Or + k
   side slice k   (k = 0 .. Nx-1):  crossing seq_A - Or + k

where ``Nf`` is the active strip slice count (FINE_SLICES), ``Nj`` the
active jet slice count and ``Nx`` the active side slice count (SIDE_SLICES).
Strip slices use the tower offset, and jet and side slices the result
offset, so side slice k belongs to the crossing of result slice k. Offsets
range from 0 to 255, Nt and Nr from 1 to 5, Nf, Nj and Nx from 0 to 5, and
Nx is at most Nr (section Configuration and commit). Slices of crossings not
yet written are copied when they are written; a slice never expires before it
is copied. Without an intervening ``bcr``, tower slice k carries bunch number
``(bunch_A - Ot + k) mod 3564``.

Derandomizer
~~~~~~~~~~~~

Slices are stored in a tower store of 64 slices, a result store of 256 slices
and an event queue of 64 events. Tower and strip slices share the tower
store, one entry each, and ``Ng = Nt + Nf`` below is the number of tower
entries an accept needs. Result, jet and side slices share the result store,
one entry each, and ``Ns = Nr + Nj + Nx`` is the number of result entries an
accept needs. An accept reserves Ng tower entries, Ns result entries and a queue
entry when it is sampled. The entries are freed when the event has left the
port.

- An accept that finds fewer than Ng free tower entries or fewer than Ns free
  result entries produces a truncated event: header and trailer only, with
  the truncated flag.
- An accept that finds the event queue full is lost. It is counted (LOST) and
  flagged in the header of the next accepted event.
- ``readout_busy`` is high while the free tower entries are fewer than
  (BUSY_EVENTS + 1) * Ng, or the free result entries fewer than
  (BUSY_EVENTS + 1) * Ns, or the free queue entries fewer than
  BUSY_EVENTS + 1. While a commit is armed, Ng here is the larger of the
  active Nt + Nf and the shadow Nt + Nf, and Ns the larger of the active
  Nr + Nj + Nx and the shadow Nr + Nj + Nx.

So an accept that arrives while busy is low is never truncated, and an
accept source that stops within BUSY_EVENTS accepts after busy rises never
truncates or loses one. The promise holds across a commit, because ARM is
refused unless the stores hold the margin for the larger counts (see
Configuration and commit), busy uses the larger counts while the commit is
armed, and accepts take the new counts only from the target crossing on. A
BUSY_EVENTS write changes the number of accepts that the promise allows from
its effect cycle below.

The second promise holds for accepts in crossings of normal length. A timing
resync can end an accepted crossing A after seven cycles. The strobe of the
next accept then comes before A is decided in ``P0(A) + 8``, and
``readout_busy`` in that strobe cycle does not count A's entries. Such a
source can therefore send one accept more than BUSY_EVENTS after the cycle in
which busy would have risen, and that accept can be truncated. Busy still
rises before any truncation.

The accept of crossing A is decided in cycle ``P0(A) + 8``. Entries of events
whose trailer was transferred in cycle ``P0(A) + 7`` or earlier are free for
it. ``readout_busy`` in cycle t is computed from the free entries at the end
of cycle t - 1 and from BUSY_EVENTS, Nt, Nf, Nr, Nj and Nx as they are in
cycle t - 1:

- A BUSY_EVENTS write with handshake cycle H holds the new value from cycle
  H + 2, so ``readout_busy`` uses the old value up to cycle H + 2 and the new
  one from cycle H + 3.
- An ARM with handshake cycle H makes the commit armed from cycle H + 1, so
  ``readout_busy`` uses the larger counts from cycle H + 2.
- For the target crossing T the commit is armed up to cycle P0(T) + 6 and
  the new counts are active from cycle P0(T) + 7, so ``readout_busy`` uses
  the larger counts up to cycle P0(T) + 7 and the new active counts from
  cycle P0(T) + 8. This holds also when the target crossing is skipped by the
  aligner.
- A CANCEL with handshake cycle H ends the armed state from cycle H + 1, so
  ``readout_busy`` uses the active counts again from cycle H + 2.

Crossings before the first local crossing after reset are empty, as are
crossings skipped by the aligner.

*Side slices.* A side slice waits for its side row, which is written 15 +
SIDE_DELAY cycles after the result row of its crossing, after the result
row of the crossing 52 later and before that of the crossing 53 later at
SIDE_DELAY 511. The event waits in the event queue meanwhile and
holds its Ns result entries, and no limit other than these two is reached by
the wait, because every queued event has at most one record of side slices
waiting and the pipeline keeps 64 such records, one for each queue entry. With Nx at 5, Ns is at
most 15, and (BUSY_EVENTS + 1) times 15 is at most 240, so side slices never
make the stores always short for an ARM. A source that keeps sending accepts
while side slices wait fills the queue or the result store sooner, and
``readout_busy`` rises by the rules above before any accept is truncated or
lost. The acceptance figures of the readout are measured with Nx = 0.

Event format
~~~~~~~~~~~~

Events leave in accept order, each exactly once, with ``m_readout_tlast`` on
the trailer. ``m_readout_tvalid`` may drop inside an event, for example while a slice is
not yet copied, and no word is ever lost. The header leaves once every slice
of its event has been copied. An event is

1. the header,
2. Nt tower slices (none if truncated), in order k = 0 ..,
3. Nf strip slices (none if truncated), in order k = 0 ..,
4. Nr result slices of ten words (none if truncated),
5. Nj jet slices of six words (none if truncated),
6. Nx side slices of nine words (none if truncated),
7. the trailer.

Header:

.. list-table::
   :header-rows: 1

   * - bits
     - content
   * - 23:0
     - event number
   * - 35:24
     - bunch number of the accepted crossing
   * - 38:36
     - tower slices in this event
   * - 41:39
     - result slices in this event
   * - 42
     - truncated
   * - 43
     - one or more accepts were lost since the previous event
   * - 44
     - one or more tower, strip, result, jet or side slices of this event
       come from empty rows
   * - 47:45
     - jet slices in this event
   * - 50:48
     - strip slices in this event
   * - 53:51
     - side slices in this event
   * - 55:54
     - zero
   * - 63:56
     - 0xB1

Packed tower slice:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - bunch number of the slice's crossing (0 if empty)
   * - 0
     - 19:12
     - map version of the crossing (0 if empty)
   * - 0
     - 20
     - empty
   * - 0
     - 38:32
     - number of tower words that follow the status words (n)
   * - 0
     - 63:56
     - 0xC5
   * - 1 to 4
     - 59:0
     - link j in word 1 + j div 3, bits 20(j mod 3)+19:20(j mod 3): received
       bunch number (header bits 11:0) in the low 12 bits, status byte in the
       high 8 bits; zeros if empty
   * - 5 to 4+n
     - 59:0
     - towers of the enabled slots of the crossing, link 0 slot 0 first, links
       in order, six to a word (tower m of a word in bits 10m+9:10m), the last
       word padded with zeros

An empty slice has words 0 to 4 only.

Packed strip slice:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - bunch number of the slice's crossing (0 if empty)
   * - 0
     - 19:12
     - map version of the crossing (0 if empty)
   * - 0
     - 20
     - empty
   * - 0
     - 38:32
     - number of group words that follow the status words (n)
   * - 0
     - 63:56
     - 0xF5
   * - 1 to 4
     - 59:0
     - strip link j in word 1 + j div 3, bits 20(j mod 3)+19:20(j mod 3):
       received bunch number (header bits 11:0) in the low 12 bits, status
       byte in the high 8 bits; zeros if empty; word 4 holds strip link 9 in
       bits 19:0 and zeros above
   * - 5 to 4+n
     - 63:0
     - groups whose bit is set in the row's group-enable bits, strip link 0
       group 0 first, links in order, groups in order, two to a word (group m
       of a word in bits 32m+31:32m), the last word padded with zeros

A strip slice packs only the groups of strip links enabled in its crossing,
because a disabled link's row has no group-enable bit set. With every strip
link enabled and the reset group table it is 82 words, and with every strip
link disabled it is five words. An empty strip slice has words 0 to 4 only.

A result slice is the ten words of the
result frame, or ten zero words if empty. A jet slice is words 0 to 5 of the
jet frame, or six zero words if empty. A side slice is words 0 to 8 of the
side frame, or nine zero words if empty, in order k = 0 .. after the jet
slices. A side slice of nine zero words is either empty or the side frame of
a crossing with bunch number 0, no flag, no multiplicity and no object. It
is empty when the result slice of the same index is empty or carries a
bunch number other than 0. When that result slice carries bunch number 0,
only header bit 44 tells the two apart, and only when no other slice of the
event is empty.

Trailer:

.. list-table::
   :header-rows: 1

   * - bits
     - content
   * - 15:0
     - number of words in the event, header and trailer included
   * - 39:16
     - event number
   * - 63:56
     - 0xE0

Test-pattern playback and spy capture
-------------------------------------

Playback and spy capture are reached through the registers of base 0x10000,
the per-link registers and buffers of the strip links through those of base
0x20000, and those of the side inputs through those of base 0x30000.
A transfer to these regions whose handshake is in cycle H acts in cycle H + 1:
a read returns the state of that cycle, and a write changes the state from
cycle H + 2 on.

Playback
~~~~~~~~

Each of the 24 links has a playback buffer of 256 words of 64 bits. A link
that plays sends a stored pattern to its receiver in place of its port, with
valid and start-of-frame, ten words a crossing, so the receiver, the aligner
and the mappers treat it as they treat a link. While a link plays, the words
presented at its port are ignored. Strip links play exactly as tower links
do, and a disabled strip link that plays changes only its receiver state and
counts. Side inputs play in the same way on the side schedule (below), a
played side frame reaches only the side lane and the merge, and a disabled
side input that plays changes only its receiver state and counts.

*Pattern.* A pattern is PLAY_LENGTH frames (1 to 25). Frame f of the pattern
is buffer words 10f to 10f+9. The frames are played in order, starting with
frame 0 when the link switches to playback, and frame 0 follows the last frame
again with no gap. A buffer word that has not been written since reset is
played as zero.

*Frame slots.* Only local crossings that issue a record have frame slots. The
slot of link i for crossing n is cycle ``P0(n) + 8 + D``, where D is the
link's PLAY_DELAY (0 to 255 cycles). A slot less than ten cycles after the
link's previous kept slot is dropped, so frames never overlap, even across a
timing resync. A playing link sends one frame in each kept slot: word w of
the frame enters the receiver in the slot cycle plus w, exactly as a word
presented at the port in that cycle would. The rules of Alignment and release
then apply to these words as to port words. In particular the frame of
crossing n is released intact when the release latency L is at least 11 + D,
and with ``D = L - 11 - s`` a link's frames arrive s cycles ahead of the
latest arrival that the release allows, which lets software play a skew s
between links.

*Side slots.* The slot of side input k (link 22 + k) for crossing n is the
slot above moved by the side schedule's offset:

.. code-block:: text

   P0(n) + 8 + D + 39 + SIDE_DELAY

where D is the input's PLAY_DELAY and SIDE_DELAY is the value of crossing
n's tables: the value committed with the target crossing of a commit holds
for the slots of the target crossing and every later one. Because S(n) is
P0(n) + L + 39 + SIDE_DELAY, the frame of crossing n is released intact at
its side release when L is at least 11 + D, and ``D = L - 11 - s`` gives a
slack of s, at every release latency, SIDE_DELAY and playback delay. When a
commit changes SIDE_DELAY with target crossing t, a pending slot of a
crossing before t is kept only if it is at least ten cycles before the slot
of t, and is otherwise dropped in the sample cycle of t, ``P0(t) + 6``. The
slot of t is then at least ten cycles after the last kept slot, and the
ten-cycle rule above applies to all later slots. While every crossing from the
first dropped one to t is released at one latency, a lowered SIDE_DELAY thus
drops the slots of exactly the crossings whose side releases it drops, and a
raised one leaves a gap. When a LATENCY change or a timing resync comes within
the 52 crossings before t, a kept slot can carry the frame of a crossing
whose side release is dropped, and the lane flush of section Side schedule
changes removes it.

*Samples.* PLAY_ENABLE, PLAY_RAW and PLAY_DELAY are sampled in cycle
``P0(n) + 6`` of every local crossing n that issues a record, and the sample
belongs to the link's slot of crossing n. Every link has slots, whether it
plays or not, and a slot's delay is the PLAY_DELAY of its sample. A dropped
slot discards its sample. A PLAY_DELAY write, which is accepted only while the
link is idle, discards the link's slots of crossings whose record was issued
in cycle H + 1 or earlier, so the ten-cycle rule compares only slots of the
new delay.

*Bunch number and CRC.* In normal mode the frame played in the slot of
crossing n carries the bunch number of crossing n in word 0 bits 11:0, and
the CRC-32 of its words 0 to 8, as played, in word 9 bits 31:0. All other bits
are played as stored. When the slot's sample has PLAY_RAW bit i set, every
word of that frame is played as stored, so a pattern can carry CRC, header
and bunch-number faults.

*Switching.* In each kept slot, link i switches when the slot's sample of
PLAY_ENABLE bit i differs from the link's current source. From the slot cycle
on, the receiver sees the new source, and it is resynced as by a LINK_RESYNC
write whose handshake cycle is the slot cycle (section Receiver): the word
entering in the slot cycle is the first it hunts on, a frame in progress is
aborted, and the aligner empties the link's buffer. Links whose bits change
in one write therefore switch on the same crossing, each at its own delay,
and a receiver never sees part of a played frame. The receiver hunts on the
first played frame and locks on the second, which is the first it passes on.
In normal mode, with the release latency at least 11 + D and no other resync
or restart of the link meanwhile, the link serves probation on the second and
third played frames and uses the fourth.

A playing link whose slot is dropped is resynced in its next kept slot in the
same way, without a switch, and its pattern goes on with the next frame. A
LINK_RESYNC of a playing link resyncs its receiver and does not restart the
pattern.

*Access.* A slot is pending from its sample until its slot cycle, or, when
it is dropped, until two cycles before its slot cycle, where the drop is
decided. PLAY_ACTIVE bit i is set from the cycle after a sample that sees bit
i set, and is cleared in the cycle after a cycle in which link i is on its
port with no pending slot whose sample saw bit i set. When both rules act in
one cycle, as at a PLAY_DELAY of 0 when the slot is dropped and so is never
pending, the bit is set, and it is cleared one cycle later. A slot dropped
by a SIDE_DELAY change is pending until cycle P0(t) + 6, where that drop is
decided.
While PLAY_ENABLE bit i or PLAY_ACTIVE bit i is set, link i's
buffer words, PLAY_LENGTH and PLAY_DELAY can be neither read nor written: such
an access is refused with SLVERR and changes nothing. So the buffer,
PLAY_LENGTH and PLAY_DELAY of a link never change while it has a frame to
play.

*Buffer words.* A buffer word is reached as two registers, the low half (bits
31:0) and the high half (bits 63:32). A write of a low half is held in one
holding register shared by all playback buffers. A write of a high half
writes the whole word, the held low half with the written high half. The
holding register is 0 after reset. A read of either half returns the stored
word, never the holding register, and a word that has not been written since
reset reads as zero.

Spy capture
~~~~~~~~~~~

Each of the 24 links has a spy buffer of 256 words of 64 bits. A capture
records, for all 24 links at once, the frames released for SPY_CROSSINGS
released crossings (1 to 25): for links 0 to 21 the release of the crossing,
and for the side inputs its side release. Crossing k of a capture is stored
in words 10k to 10k+9 of every link's buffer:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0 to 8
     - 63:0
     - the word as released (zeros for a link that released zeros)
   * - 9
     - 31:0
     - word 9 bits 31:0 as released
   * - 9
     - 39:32
     - link status byte of the crossing, ZEROED included
   * - 9
     - 51:40
     - bunch number of the released crossing
   * - 9
     - 59:52
     - map version of the crossing
   * - 9
     - 63:60
     - zero

A disabled strip link is stored as released: zero words 0 to 8 and word 9
bits 31:0, a status byte of 0, and the bunch number and map version of the
crossing. Words beyond those of the last capture keep what an earlier
capture stored.

A side input is stored as its side lane releases it at S(x), with the bunch
number and map version of crossing x in word 9, a disabled side input as a
disabled strip link is. Its words are stored in cycles S(x) + 2 to
S(x) + 14. A crossing whose side release is dropped by a SIDE_DELAY change
stores nothing in the side buffers, and its words keep what they held.

*Arming.* A SPY_CTRL write with ARM arms a capture with the bunch number S in
SPY_START. The start crossing is the first local crossing with bunch number S
whose record is issued in cycle H + 2 or later, H being the handshake cycle
of the ARM. The capture begins with the release of the start crossing or, if
the aligner skips it, with the first crossing released after it. It then
records every released crossing, skipped crossings taking no space, until
SPY_CROSSINGS crossings are stored. ARM clears the done flag, the count of
captured crossings and the bunch number field of SPY_STATUS. ARM is refused
with SLVERR while a capture is armed or running. SPY_START and SPY_CROSSINGS
cannot be written while a capture is armed or running (SLVERR).

*Running.* Let R(x) be the cycle in which the release of crossing x reads
word 0. A capture is armed until cycle R(first) - 1 and running from cycle
R(first) to cycle R(last) + 14, where
first and last are the first and the last crossing it stores. The count of
captured crossings includes crossing x from cycle R(x) + 15, and the done
flag is set in cycle R(last) + 15. SPY_STATUS bits 27:16 hold the bunch number
of the first stored crossing from cycle R(first) + 15. The count and the done
flag follow the releases, not the side releases.

The side buffers are still being written after that. SPY_STATUS bit 3 (side
running) is set from cycle R(first) to cycle S(last) + 14 of every capture,
where S(last) is the side release cycle of the last crossing of the capture
or, when that
side release is dropped, the cycle it had before the drop. Every side
release of the capture's crossings is stored by then. ARM does not wait for
bit 3.

*Stopping.* A SPY_CTRL write with STOP, acting in cycle H + 1, ends an armed
capture that is not yet running with nothing stored and the done flag clear.
It ends a running capture after the crossings whose release began in cycle
H + 1 or earlier, so only whole crossings are stored, and the done flag is set
as above. If the last of those crossings was stored before cycle H + 1, which
can happen while the aligner skips crossings, the capture ends in cycle H + 1
and the done flag is set from cycle H + 2. STOP with no capture armed or running, or a SPY_CTRL write with
neither bit set, does nothing and answers OKAY. A write with both bits set is
refused with SLVERR.

*Reading.* A spy word is read as two registers, like a playback word. While a
capture is running, every read of a spy buffer is refused with SLVERR, and
while SPY_STATUS bit 3 is set, every read of a side input's spy buffer. Spy
reads do not depend on PLAY_ENABLE or PLAY_ACTIVE. A spy word that no capture
has written since reset reads as zero. Writes are refused with SLVERR.

Configuration and commit
------------------------

Tables that shape the data are shadowed: software writes and reads the shadow,
and the logic uses an active copy. The shadowed registers are the slot table,
the masks, the thresholds, SET_MODE, COL_BIN, LATENCY, SKEW_LIMIT, the jet
thresholds, JET_SIZE, NOISE_CUT, WEIGHT_COS, WEIGHT_SIN, STRIP_ENABLE, the
strip group table, the shape thresholds (THR_C), SHAPE_ENABLE, the
pile-up table (PU_TABLE), SIDE_ENABLE, SIDE_DELAY, CHIP_ID and the seven
readout settings (FINE_SLICES and SIDE_SLICES among them). A commit copies
every shadow to its active copy; the shadow keeps its contents.

1. Software writes COMMIT_TARGET with a bunch number T and writes ARM, with
   handshake cycle H. ARM is refused with SLVERR if a commit is pending, if
   the phase is not set, if T is above 3563, if T is less than two crossings
   ahead of the latest recorded crossing of cycle H, that is
   ``(T - latest) mod 3564 < 2``, if the shadow SIDE_SLICES is above the
   shadow RESULT_SLICES, or if the readout stores are short of the margin
   for the larger slice counts. The stores are short when, with the free
   entries at the end of cycle H - 1 (the free entries from which
   ``readout_busy`` of cycle H is computed), BUSY_EVENTS as it is in
   cycle H - 1 and Ng and Ns the larger of the active and shadow counts, the
   rule for ``readout_busy`` (section Derandomizer) gives high. Software
   retries a refused ARM once the readout has drained. When (BUSY_EVENTS + 1)
   times the larger Ng exceeds 64, or times the larger Ns exceeds 256, the
   stores are always short, so BUSY_EVENTS must be lowered before such a
   commit. With Nt = Nf = 5, Ng is 10 and BUSY_EVENTS can be at most 5.
2. From ARM until the commit completes, the commit is *pending*: every write
   to a shadowed register is refused with SLVERR and changes nothing.
3. The first local crossing with bunch number T after ARM is the target. The
   readout settings change for accepts in the target crossing and later.
4. The target crossing carries the commit token. When it is released, or, if
   it is skipped, the first crossing released after it, that released
   crossing and every later one use the new real-time tables, and LATENCY and
   SKEW_LIMIT take effect after its release. The real-time tables include
   the jet thresholds, JET_SIZE, NOISE_CUT, the weights, STRIP_ENABLE, the
   strip group table, THR_C, SHAPE_ENABLE, PU_TABLE, SIDE_ENABLE, SIDE_DELAY
   and CHIP_ID, and every unit that uses
   COL_BIN takes the new bins with that crossing. That crossing is side
   released on the new SIDE_DELAY, and its side objects, merge and flags
   use the new CHIP_ID and SIDE_ENABLE (section Side delay changes for the
   older crossings). Every sum, test
   and frame of the crossing before it uses only the old tables, although
   the units still work on it when the token crossing reaches them.
5. The commit completes in cycle C, when word 9 of that crossing's result
   frame leaves, or, for a commit that changes SIDE_DELAY, when word 9 of
   that crossing's side frame leaves, which is later (section Side delay
   changes). COMMIT_STATUS then shows it done and shadow writes are
   accepted again: a shadow write whose handshake is in cycle C or earlier is
   refused, and one whose handshake is in cycle C + 1 or later is accepted.
   A commit that leaves SIDE_DELAY unchanged completes in the cycle of
   interface 1.3, whatever else it changes.

CANCEL removes an armed commit before the record of its target crossing. A
CANCEL whose handshake is in cycle P0(T) + 5 or earlier removes it. From
cycle P0(T) + 6, in which the target crossing's record is made, until
completion CANCEL is refused with SLVERR. CANCEL with nothing pending does
nothing and answers OKAY.

Register map
------------

Unless a register's own text says otherwise, a range check applies to the
whole written word, so bits above a checked field must be zero. In a register
without a stated range, bits outside the named fields are ignored on writes
and read as zero. Access types: RW read and write, RO read only (writes are
refused with SLVERR), WO write only (reads return 0), W1C write one to clear,
CLR any write clears. An address not listed answers SLVERR to reads and
writes. Shadowed registers are marked S.

Control, base 0x00000:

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
     - 0x42435031
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010400
     - interface version (1.4, with side links)
   * - 0x008
     - CONTROL
     - WO
     - 0
     - bit 0 timing resync
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 phase set, bit 1 commit armed, bit 2 commit pending, bit 3
       readout busy
   * - 0x010
     - BUNCH
     - RO
     - 0
     - 11:0 bunch number of the latest recorded crossing
   * - 0x014
     - EVENT
     - RO
     - 0
     - 23:0 event number the next accept will take
   * - 0x018
     - TIMING_ERRORS
     - CLR
     - 0
     - 15:0 timing-error count, saturating
   * - 0x01C
     - LINK_RESYNC
     - WO
     - 0
     - bit i resyncs link i (0 to 23)
   * - 0x020
     - COMMIT_TARGET
     - RW
     - 0
     - 11:0 target bunch number; refused while pending
   * - 0x024
     - COMMIT_CTRL
     - WO
     - 0
     - bit 0 ARM, bit 1 CANCEL (both set: refused)
   * - 0x028
     - COMMIT_STATUS
     - RO
     - 0
     - bit 0 armed (target not yet begun), bit 1 pending, 15:8 commits
       completed modulo 256
   * - 0x02C
     - ERROR_STATUS
     - W1C
     - 0
     - bit 0 timing error, bit 1 receiver error, bit 2 aligner error, bit 3
       truncated event, bit 4 lost accept, bits 27:16 error on link i (0 to
       11)
   * - 0x030
     - IRQ_ENABLE
     - RW
     - 0
     - same layout
   * - 0x034
     - ACCEPT_COUNT
     - RO
     - 0
     - accepts since reset, 32 bits wrapping
   * - 0x03C
     - SCRATCH
     - RW
     - 0
     - free for software
   * - 0x040
     - STRIP_ERROR_STATUS
     - W1C
     - 0
     - bit j error on link 12 + j, bits 11:0: strip link j in bits 9:0,
       side inputs A and B in bits 10 and 11
   * - 0x044
     - STRIP_IRQ_ENABLE
     - RW
     - 0
     - same layout

``irq`` is high while ERROR_STATUS & IRQ_ENABLE or STRIP_ERROR_STATUS &
STRIP_IRQ_ENABLE is not 0. A receiver or aligner error of an enabled strip
link, or a receiver or side lane error of an enabled side input, sets its
STRIP_ERROR_STATUS bit and ERROR_STATUS bit 1 or 2, as a tower link's sets
its ERROR_STATUS bits. A disabled strip link or side input sets neither.
ERROR_STATUS has no room for links 12 to 23 and keeps its layout.

Receiver of link i, base 0x01000 + 0x40 i (i = 0 to 23):

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - RX_STATUS
     - RO
     - 0
     - bit 0 locked, bit 1 expected bunch number valid, 27:16 expected bunch
       number
   * - 0x04
     - CRC_ERRORS
     - RO
     - 0
     - 15:0
   * - 0x08
     - BCN_ERRORS
     - RO
     - 0
     - 15:0
   * - 0x0C
     - LOCK_LOSSES
     - RO
     - 0
     - 15:0
   * - 0x10
     - RX_CLEAR
     - CLR
     - 0
     - clears the three counters of this link

Aligner, base 0x02000:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - LATENCY
     - RW S
     - 40
     - 7:0 release latency, 8 to 255; other values refused
   * - 0x004
     - SKEW_LIMIT
     - RW S
     - 64
     - 6:0 skew limit, 0 to 64; other values refused
   * - 0x008
     - ALIGN_STATUS
     - RO
     - 0x00004028
     - 7:0 active latency, 14:8 active skew limit, bit 16 releasing, 29:20
       active STRIP_ENABLE
   * - 0x010
     - STRIP_ENABLE
     - RW S
     - 0
     - bit j enables strip link j (link 12 + j), bits 9:0
   * - 0x100 + 0x20 i
     - TAG_ERRORS (i = 0 to 21)
     - RO
     - 0
     - 15:0 older or newer heads of link i
   * - 0x104 + 0x20 i
     - UNDERFLOWS
     - RO
     - 0
     - 15:0
   * - 0x108 + 0x20 i
     - OVERFLOWS
     - RO
     - 0
     - 15:0
   * - 0x10C + 0x20 i
     - ABORTS
     - RO
     - 0
     - 15:0
   * - 0x110 + 0x20 i
     - ALIGN_CLEAR
     - CLR
     - 0
     - clears the four counters of link i

Side links, base 0x03000:

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 12 46

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - SIDE_ENABLE
     - RW S
     - 0
     - bit 0 enables input A (link 22), bit 1 input B (link 23); other
       values refused
   * - 0x004
     - SIDE_DELAY
     - RW S
     - 0
     - 8:0 side delay in cycles, 0 to 511; other values refused
   * - 0x008
     - CHIP_ID
     - RW S
     - 0
     - 7:0 chip ID of this chip's side objects; other values refused
   * - 0x00C
     - SIDE_STATUS
     - RO
     - 0x0000000C
     - 1:0 active SIDE_ENABLE, bit 2 input A and bit 3 input B has a
       probation count above 0, 16:8 active SIDE_DELAY, 31:24 active
       CHIP_ID
   * - 0x100 + 0x20 k
     - TAG_ERRORS (k = 0 to 1)
     - RO
     - 0
     - 15:0 older or newer heads of side input k (link 22 + k)
   * - 0x104 + 0x20 k
     - UNDERFLOWS
     - RO
     - 0
     - 15:0
   * - 0x108 + 0x20 k
     - OVERFLOWS
     - RO
     - 0
     - 15:0
   * - 0x10C + 0x20 k
     - ABORTS
     - RO
     - 0
     - 15:0
   * - 0x110 + 0x20 k
     - ALIGN_CLEAR
     - CLR
     - 0
     - clears the four counters of side input k

The side lane counters have the meaning of the aligner's. The active fields
of SIDE_STATUS take the committed values in cycle R(x) + 3, x being the
token crossing, and the probation bits change at the end of word 9 of each
side release, so the bit of an input that a commit disables is set from
word 9 of the token crossing's side release on.

Tower mapper, base 0x04000:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000 + 4 s
     - SLOT (s = 0 to 575)
     - RW S
     - see above
     - bit 0 enable, 5:1 phi, 9:6 eta, bit 10 layer
   * - 0x1000 + 4 k
     - MASK (k = 0 to 13)
     - RW S
     - 0
     - bit b masks position 32k + b (bits above position 417 read 0)
   * - 0x1100
     - MAP_VERSION
     - RO
     - 0
     - 7:0 commits applied
   * - 0x1104
     - PROBATION
     - RO
     - 0xFFF
     - bit i: link i (0 to 11) has a probation count above 0

A SLOT write is refused when it enables a slot with phi above 18 or eta above
10, or with a position that another enabled slot already feeds. The shadow
slot table therefore never feeds a position twice. Writing a disabled entry
is always accepted. Bits 31:11 of SLOT are ignored on writes and read as
zero.

Strip mapper, base 0x06000:

.. list-table::
   :header-rows: 1
   :widths: 14 20 8 12 46

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000 + 4 g
     - STRIP_GROUP (g = 0 to 159)
     - RW S
     - see Strip map
     - bit 0 enable, 5:1 phi, 9:6 eta
   * - 0x400
     - STRIP_PROBATION
     - RO
     - 0x3FF
     - bit j: strip link j has a probation count above 0; counts change at
       the end of word 9 of each release, so the bit of a link that a
       commit disables is set from word 9 of the token crossing on

A STRIP_GROUP write is refused when it enables a group with phi above 16 or
eta above 8, or with a position that another enabled group already feeds, and
the refused write changes nothing. A write with any of bits 31:10 set is
refused whether it enables the group or not. Any other write of a disabled
entry is accepted. A write that enables a group at the position it already
feeds is accepted and leaves the position fed by that group.

Pile-up subtraction, base 0x07000:

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 12 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000 + 0x80 l + 4 b
     - PU_TABLE (layer l 0 to 1, bin b 0 to 24)
     - RW S
     - 0
     - 9:0 CEIL, 17:10 SCALE, 25:18 OFFSET

Layer 0 is em and layer 1 hadronic. Every value of a field is accepted, and
an offset not listed (b above 24 in either layer) answers SLVERR.

Decision engine, base 0x08000:

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 12 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000 + 0x100 k + 8 b
     - THR_A (set k, bin b 0 to 24)
     - RW S
     - 0x03FF0FFF
     - 11:0 cluster, 25:16 em isolation
   * - 0x004 + 0x100 k + 8 b
     - THR_B
     - RW S
     - 0x03FF03FF
     - 9:0 hadronic isolation, 25:16 hadronic core
   * - 0x1000
     - SET_MODE
     - RW S
     - 0
     - bit k = 1 puts set k (8 to 15) in tau mode; bits 7:0 read 0
   * - 0x1010 + 4 c
     - COL_BIN (c = 0 to 7)
     - RW S
     - c
     - 4:0 eta bin of window column c, 0 to 24; other values refused
   * - 0x1040 + 4 k
     - SHAPE_ENABLE (set k 0 to 15)
     - RW S
     - 0
     - bit 0 concentration, bit 1 width, bit 2 hadronic fraction test of set
       k
   * - 0x1400 + 0x80 k + 4 b
     - THR_C (set k, bin b 0 to 24)
     - RW S
     - 0x00FFFF00
     - 7:0 minimum concentration, 15:8 maximum width, 23:16 maximum
       hadronic fraction

In SHAPE_ENABLE and THR_C every value of a field is accepted.

Readout, base 0x0A000:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - TOWER_OFFSET
     - RW S
     - 0
     - 7:0
   * - 0x004
     - RESULT_OFFSET
     - RW S
     - 0
     - 7:0
   * - 0x008
     - TOWER_SLICES
     - RW S
     - 1
     - 2:0, 1 to 5; other values refused
   * - 0x00C
     - RESULT_SLICES
     - RW S
     - 1
     - 2:0, 1 to 5; other values refused
   * - 0x010
     - PIPE_STATUS
     - RO
     - 0x00110000
     - active values: 7:0 tower offset, 15:8 result offset, 18:16 tower
       slices, 22:20 result slices, 26:24 jet slices, 30:28 strip slices
   * - 0x014
     - JET_SLICES
     - RW S
     - 0
     - 2:0, 0 to 5; other values refused
   * - 0x018
     - FINE_SLICES
     - RW S
     - 0
     - 2:0 strip slices, 0 to 5; other values refused
   * - 0x01C
     - SIDE_SLICES
     - RW S
     - 0
     - 2:0 side slices, 0 to 5; other values refused; ARM is refused while
       it is above RESULT_SLICES
   * - 0x020
     - SIDE_PIPE_STATUS
     - RO
     - 0
     - 2:0 active side slices
   * - 0x100
     - BUSY_EVENTS
     - RW
     - 2
     - 3:0, 1 to 15; other values refused; effect cycle under Derandomizer
   * - 0x104
     - RO_STATUS
     - RO
     - see fields
     - 6:0 events queued, 14:8 free tower entries (tower and strip slices),
       24:16 free result entries, bit 31 busy
   * - 0x108
     - EVENTS
     - RO
     - 0
     - events sent, 32 bits wrapping
   * - 0x10C
     - TRUNCATED
     - RO
     - 0
     - truncated events, 32 bits wrapping
   * - 0x110
     - LOST
     - RO
     - 0
     - lost accepts, 32 bits wrapping
   * - 0x114
     - BUSY_CYCLES
     - RO
     - 0
     - cycles with ``readout_busy`` high, 32 bits wrapping
   * - 0x118
     - RO_CLEAR
     - CLR
     - 0
     - clears EVENTS, TRUNCATED, LOST and BUSY_CYCLES

Jet finder, base 0x0C000:

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 12 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000 + 0x80 j + 4 b
     - JET_THR (set j 0 to 7, bin b 0 to 24)
     - RW S
     - 0x7FFF
     - 14:0 threshold
   * - 0x400
     - JET_SIZE
     - RW S
     - 0
     - bit j = 1 makes set j compare the RoI core instead of the jet ET

Energy sums, base 0x0E000:

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 12 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000 + 4 b
     - NOISE_CUT (bin b 0 to 24)
     - RW S
     - 0
     - 9:0 em cut, 25:16 hadronic cut
   * - 0x100 + 4 p
     - WEIGHT_COS (row p 0 to 15)
     - RW S
     - 0
     - 11:0 cos(p), two's complement
   * - 0x140 + 4 p
     - WEIGHT_SIN (row p 0 to 15)
     - RW S
     - 0
     - 11:0 sin(p), two's complement

In these two regions every value of a field is accepted, and an offset not
listed answers SLVERR. The weights are 0 after reset, so Ex and Ey are 0 until
software loads the weights of the chip's own phi rows.

Playback and spy, base 0x10000:

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 10 48

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - PLAY_ENABLE
     - RW
     - 0
     - bit i: link i (0 to 23) plays its pattern; bits 31:24 are ignored
       and read 0
   * - 0x004
     - PLAY_RAW
     - RW
     - 0
     - bit i: link i plays its words as stored; bits 31:24 are ignored and
       read 0
   * - 0x008
     - PLAY_ACTIVE
     - RO
     - 0
     - bit i: link i is switched to playback
   * - 0x040 + 4 i
     - PLAY_LENGTH (i = 0 to 11)
     - RW
     - 1
     - 4:0 frames in the pattern of link i, 1 to 25; other values refused
   * - 0x080 + 4 i
     - PLAY_DELAY (i = 0 to 11)
     - RW
     - 0
     - 7:0 delay of link i's frame slots, 0 to 255
   * - 0x100
     - SPY_START
     - RW
     - 0
     - 11:0 bunch number of the start crossing, 0 to 3563; other values
       refused
   * - 0x104
     - SPY_CROSSINGS
     - RW
     - 1
     - 4:0 crossings to capture, 1 to 25; other values refused
   * - 0x108
     - SPY_CTRL
     - WO
     - 0
     - bit 0 ARM, bit 1 STOP (both set: refused)
   * - 0x10C
     - SPY_STATUS
     - RO
     - 0
     - bit 0 armed, bit 1 running, bit 2 done, bit 3 side running, 12:8
       crossings captured, 27:16 bunch number of the first captured crossing
   * - 0x4000 + 0x800 i + 8 a
     - PLAY_BUF_LO (i = 0 to 11, a = 0 to 255)
     - RW
     - 0
     - bits 31:0 of playback word a of link i
   * - 0x4004 + 0x800 i + 8 a
     - PLAY_BUF_HI
     - RW
     - 0
     - bits 63:32 of playback word a of link i; a write stores the word
   * - 0xA000 + 0x800 i + 8 a
     - SPY_BUF_LO (i = 0 to 11, a = 0 to 255)
     - RO
     - 0
     - bits 31:0 of spy word a of link i
   * - 0xA004 + 0x800 i + 8 a
     - SPY_BUF_HI
     - RO
     - 0
     - bits 63:32 of spy word a of link i

Strip link playback and spy, base 0x20000. Strip link j (link 12 + j, j = 0
to 9) has the registers of a tower link at the same offsets with j in place
of i:

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 10 48

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x040 + 4 j
     - PLAY_LENGTH
     - RW
     - 1
     - as for a tower link
   * - 0x080 + 4 j
     - PLAY_DELAY
     - RW
     - 0
     - as for a tower link
   * - 0x4000 + 0x800 j + 8 a
     - PLAY_BUF_LO
     - RW
     - 0
     - bits 31:0 of playback word a of strip link j
   * - 0x4004 + 0x800 j + 8 a
     - PLAY_BUF_HI
     - RW
     - 0
     - bits 63:32 of playback word a of strip link j; a write stores the word
   * - 0xA000 + 0x800 j + 8 a
     - SPY_BUF_LO
     - RO
     - 0
     - bits 31:0 of spy word a of strip link j
   * - 0xA004 + 0x800 j + 8 a
     - SPY_BUF_HI
     - RO
     - 0
     - bits 63:32 of spy word a of strip link j

PLAY_LENGTH cannot extend to link 21 at base 0x10000, because links 16 to 21
would overlap PLAY_DELAY, and the buffers of links 12 and up would overlap
the spy buffers, so every per-link register of the strip links has this
region. The holding register for low halves is shared with the tower links.
The rules of section Test-pattern playback and spy capture apply with bit
12 + j of PLAY_ENABLE, PLAY_RAW and PLAY_ACTIVE, and a transfer to this
region has the timing of one to base 0x10000.

Side link playback and spy, base 0x30000. Side input k (link 22 + k, k = 0
to 1) has the registers of a strip link at base 0x20000 at the same offsets
with k in place of j: PLAY_LENGTH at 0x040 + 4 k, PLAY_DELAY at 0x080 + 4 k,
PLAY_BUF_LO and PLAY_BUF_HI at 0x4000 + 0x800 k + 8 a and 0x4004 + 0x800 k +
8 a, and SPY_BUF_LO and SPY_BUF_HI at 0xA000 + 0x800 k + 8 a and 0xA004 +
0x800 k + 8 a (a = 0 to 255), with the access types and reset values of
those registers. Every other offset of the region answers SLVERR. The rules
of section Test-pattern playback and spy capture apply with bit 22 + k of
PLAY_ENABLE, PLAY_RAW and PLAY_ACTIVE, the holding register for low halves
is shared with the other links, and a transfer to this region has the timing
of one to base 0x10000.

A clearing write with handshake cycle H clears every count of the events
before those below, and the counter counts these events and every later one:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - write
     - first events counted again
   * - TIMING_ERRORS
     - a stray strobe in cycle H, and a crossing closed at the end of cycle H
   * - RX_CLEAR
     - an error of a word presented in cycle H
   * - ALIGN_CLEAR
     - a tag error or underflow of a read in cycle H + 1, and an overflow,
       abort or cut caused by a word presented, or a resync taken, in cycle
       H - 1
   * - RO_CLEAR
     - cycle H + 1 in BUSY_CYCLES, an event whose trailer is transferred in
       cycle H + 1 in EVENTS, and an accept decided in cycle H + 1 in
       TRUNCATED and LOST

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
   * - shadow write while a commit is pending
     - SLVERR, nothing changes
   * - ARM while a commit is pending
     - SLVERR
   * - ARM while the stores are short of the margin for the larger slice
       counts
     - SLVERR, nothing changes
   * - CANCEL after the target crossing has begun
     - SLVERR, the commit proceeds
   * - SLOT write that would feed a position twice
     - SLVERR, nothing changes
   * - commit target crossing carries an accept
     - the accept uses the new readout settings; its slices hold the
       crossings as they were processed, each with the tables active for it
   * - commit target crossing skipped by a schedule change
     - the token rides the first crossing released after it
   * - accept while the stores are too full
     - truncated event, header and trailer only
   * - accept while the event queue is full
     - lost, counted, flagged in the next event header
   * - accept and bcr in one crossing
     - the accept carries bunch number 0
   * - bcr in a crossing that follows a bunch number other than 3563
     - bunch number 0, one timing error, every link resynced (section
       Bunch-counter reset inside the orbit)
   * - restarting strobe in cycle P0(n) + 6, after crossing n has closed
     - n has no record, frame, row or event; a missing strobe and a ``bcr``
       that moves the count in n are counted as timing errors and that
       ``bcr`` resyncs the links and side inputs, as for a recorded
       crossing; the new crossing takes the sequence number of n and,
       unless its own bits include ``bcr``, the bunch number after that of
       n - 1, so the ``bcr`` of n does not move the count
   * - accept and ecr in one crossing
     - the accept carries event number 0
   * - two strobes assigned to one crossing
     - their bits are ORed; one accept at most
   * - per-link resync in mid-frame
     - the frame is aborted, the link relocks and serves probation
   * - timing resync in mid-frame
     - no frame is cut; releases resume on the new phase after the buffers
       are emptied
   * - reset in mid-event
     - the event is cut off without a trailer; all events are discarded
   * - counter cleared while counting
     - reads 1
   * - playback buffer, PLAY_LENGTH or PLAY_DELAY access to a link whose
       PLAY_ENABLE or PLAY_ACTIVE bit is set
     - SLVERR, nothing changes
   * - PLAY_ENABLE changed in mid-frame
     - the link switches in the slot whose sample sees the change, never
       inside a played frame; the switch resyncs the receiver as a
       LINK_RESYNC does, with the same counts
   * - PLAY_ENABLE set and cleared again before a sample sees it
     - nothing happens
   * - LINK_RESYNC of a playing link
     - the receiver is resynced, the pattern goes on
   * - timing resync while a link plays
     - slots closer than ten cycles are dropped, and the link is resynced in
       its next kept slot
   * - bcr inside the orbit while a link plays
     - the played bunch numbers follow the local count, and the link
       recovers as every link does (section Bunch-counter reset inside the
       orbit)
   * - PLAY_BUF_LO write and read of the same word presented in one cycle
     - the write only loads the holding register, so the read returns the
       stored word
   * - link plays while its port also presents words
     - the port words are ignored until the link switches back
   * - spy ARM while a capture is armed or running
     - SLVERR, the capture goes on
   * - spy buffer read while a capture is running
     - SLVERR
   * - spy start crossing skipped by a schedule change
     - the capture begins with the first crossing released after it
   * - reset in mid-playback or mid-capture
     - every link returns to its port, the capture ends with the done flag
       clear, and buffer words read as zero until written again
   * - jet, energy or JET_SLICES write while a commit is pending
     - SLVERR, nothing changes
   * - commit that changes COL_BIN, jet or energy tables
     - the token crossing uses the new tables in its result frame, its jet
       frame and its energy sums, and the crossing before it the old ones in
       all three
   * - commit target crossing carries an accept, with JET_SLICES in the
       commit
     - the accept uses the new jet slice count; its jet slices hold the jet
       frames as they were produced
   * - JET_SLICES at 0
     - events carry no jet slices and header bits 47:45 are 0
   * - reset in mid-frame
     - the result, jet and side frames in progress stop together and the
       three ports are idle from the cycle after the first reset cycle
   * - a local maximum that hits a jet set but no cluster set, or the
       reverse
     - it is a jet or an object only, the two selections are independent
   * - STRIP_GROUP, STRIP_ENABLE, THR_C, SHAPE_ENABLE or FINE_SLICES write
       while a commit is pending
     - SLVERR, nothing changes
   * - STRIP_GROUP write that would feed a position twice, or that enables a
       group with phi above 16 or eta above 8
     - SLVERR, nothing changes
   * - STRIP_ENABLE changed by a commit in mid-traffic
     - the crossing before the token crossing x uses the old value
       everywhere and x the new one; a newly enabled strip link releases
       zeros with MISSING and RESTART in x and serves probation (used from
       x + 3 at a slack of 8 cycles or less when LATENCY does not change),
       with its mask bit and the link-error flag of its windows set while it
       is zeroed; a newly disabled one is out from x; no frame of another
       link is cut, and the release schedule changes only when the same
       commit changes LATENCY (section Disabled strip links)
   * - enabled strip link resynced, or switched to or from playback
     - as for a tower link: the frame is aborted, the link relocks and serves
       probation, and while it is zeroed its mask bit and the link-error
       flag of its windows are set
   * - disabled strip link resynced, played, faulty or silent
     - only its receiver state and receiver counters change
   * - spy capture with disabled strip links
     - each is stored as released, zeros with a status byte of 0
   * - commit target crossing carries an accept, with FINE_SLICES or the
       strip group table in the commit
     - the accept uses the new strip slice count and the new Ng for
       truncation; each strip slice is packed with the group-enable bits of
       its own crossing
   * - FINE_SLICES at 0
     - events carry no strip slices and header bits 50:48 are 0
   * - shape thresholds of a set in tau mode
     - ignored and kept; they apply again when the set returns to em mode
   * - strip of 255 in a window's 2x2 core
     - every shape test passes; no flag is set
   * - reset in mid-crossing
     - the result and jet frames in progress stop together; every link,
       strip links included, drops lock and serves probation after reset;
       STRIP_ENABLE, SHAPE_ENABLE and FINE_SLICES return to 0 and the group
       table and THR_C to their reset values
   * - PU_TABLE write while a commit is pending
     - SLVERR, nothing changes
   * - commit that changes PU_TABLE or COL_BIN
     - the token crossing is corrected with the new tables in every use
       (result frame, jet frame, energy sums and shape codes), and the
       crossing before it with the old ones in all of them; no crossing
       mixes old and new CEIL, SCALE, OFFSET or bins
   * - commit target crossing carries an accept, with PU_TABLE in the
       commit
     - the tower and strip slices hold the link words as received; the
       result and jet slices hold the frames as produced, the token
       crossing's with the new tables
   * - tower of 1023 in a ring whose S is above 0
     - it stays 1023, and its windows are saturated as without the
       subtraction
   * - ring with no live core position
     - S is OFFSET
   * - reset in mid-crossing, with the subtraction on
     - as for any reset in mid-crossing; PU_TABLE returns to 0
   * - register access in the first cycle after reset
     - accepted by the normal handshake; a read returns the reset value of
       the register map, VERSION 0x00010400, PU_TABLE 0, SIDE_ENABLE,
       SIDE_DELAY, CHIP_ID and SIDE_SLICES 0 and SIDE_STATUS 0x0000000C
       among them
   * - SIDE_ENABLE, SIDE_DELAY, CHIP_ID or SIDE_SLICES write while a commit
       is pending
     - SLVERR, nothing changes; a commit that changes SIDE_DELAY is pending
       until word 9 of its token crossing's side frame has left
   * - ARM with the shadow SIDE_SLICES above the shadow RESULT_SLICES
     - SLVERR, nothing changes
   * - SIDE_ENABLE changed by a commit in mid-traffic
     - the crossing before the token crossing x is merged with the old value
       and x with the new one, at their own side releases; a newly enabled
       input releases zeros with MISSING and RESTART at S(x) and serves
       probation (used from x + 3 at a slack of 8 cycles or less when
       neither LATENCY nor SIDE_DELAY changes), with its zeroed flag and the
       tree error flag set while it is zeroed; a newly disabled one is out
       from x and sets no flag; no side frame is cut, and the side schedule
       changes only when the same commit changes LATENCY or SIDE_DELAY
   * - SIDE_DELAY changed by a commit in mid-traffic
     - the token crossing and every later one on the new delay; an older
       crossing is sent only when its side release is at least ten cycles
       before the token crossing's, otherwise it has no side frame and no
       side row (section Side delay changes)
   * - CHIP_ID changed by a commit
     - the token crossing's own side objects carry the new chip ID, and
       every object received from another chip keeps its own
   * - enabled side input resynced, switched to or from playback, or
       spied
     - as for a tower link: a resync or switch aborts the frame, the input
       relocks and serves probation, and while it is zeroed its zeroed flag
       and the tree error flag are set; a capture records its side releases
       and changes nothing
   * - disabled side input resynced, played, faulty or silent
     - only its receiver state and receiver counters change
   * - side input list with equal keys, chip IDs and groups on several
       inputs
     - ranked by input and then by position, every object kept once
   * - received side list that is unsorted or has unused words between
       objects
     - every valid word is ranked where the side order puts it
   * - commit target crossing carries an accept, with SIDE_SLICES in the
       commit
     - the accept uses the new side slice count and the new Ns for
       truncation; each side slice holds the side frame as sent for its
       crossing, or is empty when that crossing's side frame was dropped
   * - SIDE_SLICES at 0
     - events carry no side slices and header bits 53:51 are 0
   * - bcr inside the orbit with side inputs enabled
     - both side inputs are resynced in cycle P0(n) + Ds and used again
       from the crossing given in section Side inputs after a bunch-counter
       reset
   * - timing resync or LATENCY change with side inputs enabled
     - crossings released before the change keep their side frames; the
       side lanes are emptied in cycle Fs and serve probation
   * - side spy buffer read while SPY_STATUS bit 3 is set
     - SLVERR
   * - reset in mid-crossing, with side inputs enabled
     - as for any reset in mid-crossing; the side frame in progress stops
       with the result frame, the local list buffer and both side lanes
       are emptied, no crossing released before reset gets a side frame or
       side row, both side inputs drop lock, and SIDE_ENABLE, SIDE_DELAY,
       CHIP_ID and SIDE_SLICES return to 0
