Side aligner
------------

The side aligner (``bcp_side_align``) releases the frames of side inputs A
and B (links 22 and 23) on the side schedule and holds the chip's own sorted
list of every released crossing until that crossing's side release. It
consists of two lanes of the link aligner (``bcp_link_align_lane``, unchanged,
with the overflow threshold tied to 88 words), the side release scheduler
(``bcp_side_align_sched``), the local list buffer, a small queue of crossing
tables, the probation counts and the side register region. Its outputs feed
the side merge, which sends word 0 of the side frame in S + 16.

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - cycle
     - work
   * - R + 2
     - with aligned word 0 the crossing's SIDE_DELAY, CHIP_ID, SIDE_ENABLE
       and side release latency are queued, and at a token the shadows are
       copied to the active set and the drop limit S(T) - 10 is set
   * - R + 39
     - list taken from the object selector, side objects formed, list
       written to the buffer and release record stored with S = R + 39 +
       SIDE_DELAY
   * - S
     - side release: tag match of both lanes, lane read of word 0 and list
       buffer read (at SIDE_DELAY 0 the list is taken straight from the
       input)
   * - S + w
     - lane read of word w
   * - S + 2 + w
     - ``m_valid``, ``m_index`` and ``m_data``, with the list fields held
       from S + 2 to the next release
   * - S + 11
     - ``m_status`` with ZEROED and ``m_used``, with word 9, and the
       probation counts and SIDE_STATUS bits 3:2 change

``m_side_release`` is high in cycle S. ``m_side_resync`` is high for one
cycle in P0(n) + Ds + 1, the cycle in which control's resync output is high
for a LINK_RESYNC write whose handshake cycle is P0(n) + Ds.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - port
     - width
     - function
   * - ``s_rx_*``
     - 2 each
     - receiver outputs of links 22 and 23, as for the aligner (data 128,
       tag 24)
   * - ``s_list_valid``, ``s_list_objects``, ``s_list_keys``,
       ``s_list_mults``, ``s_list_overflow``, ``s_list_bunch``,
       ``s_list_seq``, ``s_list_token``, ``s_list_zeroed``
     - 1, 512, 8, 48, 1, 12, 10, 1, 22
     - the object selector's list in R + 39 (``m_keys`` of the selector
       gives the key bit of each slot)
   * - ``s_aligned_valid``, ``s_aligned_index``, ``s_aligned_bunch``,
       ``s_aligned_token``
     - 1, 4, 12, 1
     - the aligner's output, used at word 0
   * - ``s_flush``
     - 1
     - the aligner's ``m_flush``, high in the flush cycle F
   * - ``s_align_latency``
     - 8
     - active LATENCY (the aligner's ``m_latency``)
   * - ``s_bcr_recover``
     - 1
     - from control, high in P0(n) + 5 of a crossing n whose ``bcr`` moves
       the count
   * - ``commit_pending``
     - 1
     - shadow writes are refused while high
   * - ``s_reg_*``, ``m_reg_*``
     -
     - register bus, select bit ``BCP_RB_SIDE_ALIGN``
   * - ``m_side_resync``
     - 2
     - resync of receivers 22 and 23
   * - ``m_valid``, ``m_index``, ``m_data``
     - 1, 4, 128
     - side aligned words, input k in bits 64k+63:64k
   * - ``m_status``, ``m_used``
     - 16, 2
     - status byte of input k in bits 8k+7:8k, and input k used, with
       index 9
   * - ``m_list_objects``, ``m_list_mults``, ``m_list_overflow``,
       ``m_list_tree_error``, ``m_list_enable``, ``m_bunch``, ``m_seq``,
       ``m_token``
     - 512, 48, 1, 1, 2, 12, 10, 1
     - the crossing's own list as side objects and its fields, held from
       index 0 to the next release, where the tree error bit is the OR of
       the zeroed-link mask
   * - ``m_side_release``
     - 1
     - high in S
   * - ``m_side_delay``, ``m_side_enable``, ``m_side_delay_change``
     - 9, 2, 1
     - active SIDE_DELAY and SIDE_ENABLE, and shadow SIDE_DELAY unequal to
       the active one
   * - ``m_side_keep``
     - 2
     - lane k keeps words, set in S + 1 of a side release that enables
       input k and cleared in S + 1 of one that disables it
   * - ``m_error``
     - 2
     - lane error of input k, one cycle after the event

Crossing tables
~~~~~~~~~~~~~~~

A crossing's tables are fixed when its aligned word 0 arrives: the token
crossing takes the shadow values and every other crossing the active ones.
The bunch number of word 0 is queued with them.
They wait in a four-entry queue until the list arrives 37 cycles later,
because up to four crossings are released in that time and the active copy
may already hold the next commit's values. The side release latency
L + 39 + SIDE_DELAY is formed there with the LATENCY that was active in R,
taken two cycles late, because a token's new LATENCY is active from R + 1.

Side objects
~~~~~~~~~~~~

A valid object word keeps bits 47:0, 62 and 63, takes the crossing's
CHIP_ID in bits 55:48 and the key bit in bit 56, and has bits 61:57 zero. An
empty slot stays zero, so unused words of the side frame are zero. The
object selector carries the tau flag of each window through its sort as a
65th bit and gives it on ``m_keys``.

Local list buffer
~~~~~~~~~~~~~~~~~

The buffer (``bcp_ram_1r1w``, 64 x 640) holds the side objects, the
multiplicities, the overflow flag, the zeroed-link mask, SIDE_ENABLE, the
bunch and sequence numbers and the token of each waiting crossing, in 616
of its bits. It is written in R + 39 and read in S, so an entry is written
at least one cycle before it is read. At SIDE_DELAY 0 the list is released in
the cycle it arrives: it is taken into a bypass register and not written.
With releases ten cycles apart and SIDE_DELAY 511 at most 52 crossings wait.

In the macro build the buffer is ten ``fakeregfile_64x64`` register files,
each holding 64 bits of the entry. The instance sets ``SHALLOW_MACROS``,
because the wrapper leaves other 64-deep memories in flops. The register file
gives its read data 218 ps after the clock edge that takes the read, as the
wrapper's one-cycle read does, and the entry is taken in S + 1 into the
output register, where the bypass register joins it at SIDE_DELAY 0.

Release scheduler
~~~~~~~~~~~~~~~~~

Each kept list leaves a record in a ring of 64 entries that shares its index
with the list buffer: a valid bit, S as an 11-bit time, the bunch number,
SIDE_ENABLE and the side release latency. Records are in crossing order, and
so in the order of S. A head register holds the record at the read pointer
and is refilled the cycle after each release, which is enough because side
releases are at least ten cycles apart. The release is a single compare of
the head's S with the free-running time. The lanes match their head tags
against the bunch number queued with word 0, not the list's own, which
arrives too late at SIDE_DELAY 0. Both are the crossing's bunch number. A record written at SIDE_DELAY 1
is due in the next cycle and is loaded into the head register as it is
written.

*Drops.* At the token's word 0 the scheduler stores the limit S(T) - 10. In
the next cycle every valid record compares its S with the limit, one
subtractor per entry, and in the cycle after that the records beyond it are
cleared. They form the tail of the ring. The head register is emptied with
them only when its own record is among them, because a kept release can be
due in the next cycle, R(T) + 5, and a head missed there would wait until
the write pointer came round the ring. The write pointer already points
past them, so the scheduler notes it, and when the read pointer reaches the
first cleared entry, after the kept releases, it jumps there in one cycle. A
list of an older crossing that arrives while the limit is set is dropped
without being written. That compare is made one cycle ahead, on the
SIDE_DELAY at the head of the table queue and the limit of the next cycle,
because at SIDE_DELAY 0 the release and the lanes' tag match follow in the
arrival cycle. Only the list's valid and token bits then remain before the
release. The limit is held as its distance from the current cycle, which is
26 + SIDE_DELAY (at most 537) in R(T) + 3, counts down and stops at zero, so
the compare never wraps. Once the limit has passed only the token's own list
arrives, and that list is never dropped. The limit is cleared when the
token's own list arrives. Every dropped release lies at R(T) + 30 or later,
so the two cycles taken by the compare are never seen.

*Flushes.* In the flush cycle F the scheduler marks Fs = F + 39 +
SIDE_DELAY, with the active SIDE_DELAY, which is that of the last crossing
released before F because tables are copied at R + 2 and F is at least ten
cycles after the last release. At Fs both lanes are flushed.

A flush is pending from F + 1 to Fs, for up to 550 cycles (39 + 511).
Flushes with a release between them are at least ten cycles apart, which
would allow 55 pending times. Flushes with no release between them are
bounded only by the timing resyncs. A resync restarts at the first strobe
after its CONTROL write, a strobe can come in any cycle, and control accepts
a register write every third cycle, so up to 184 flushes can be pending, and
two of them can be in successive cycles. The pending times are therefore
held as a map of 550 bits, not as a queue. Bit k is a flush due k cycles
later. A flush sets bit 38 + SIDE_DELAY of the next map, the map moves down
by one bit every cycle, and bit 0 flushes both lanes. Every pending Fs has a
bit of its own, so the map has no full state, and flushes that fall in the
same cycle are one.

When a commit lowers SIDE_DELAY and its token crossing T is released in a
flush cycle F or later while S(T) comes before Fs, both lanes are emptied in
S(T) instead of Fs. In R(T) + 3 every bit later than S(T), which lies ten
cycles past the distance to the drop limit, is cleared. If any was set, S(T)
is set in R(T) + 4, from the distance of that cycle. The cut is split so that
the OR over the map and the fan-out to every bit fall in different cycles,
and S(T) is then still at least 35 cycles ahead. Every flush pending at the
cut has its F at or before R(T), because F is at least ten cycles after the
last release, and a time can be later than S(T) only when the token lowers
SIDE_DELAY.

*Resync after a bcr.* The search runs as control's does for the tower
links. From P0(n) + 6 on the age d counts up and the resync fires when
d + 22 reaches the side release latency registered in the cycle before.
That latency is the one of the record at the read pointer, or, with the
ring empty, that of the oldest queued crossing whose list has not arrived,
or else the active LATENCY plus 39 plus the active SIDE_DELAY.

Lanes, probation and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lane takes the crossing's SIDE_ENABLE bit at its side release. An input
enabled at a release opens its lane in the next cycle, and one disabled
closes it in the release cycle, so a disabled lane holds no word, counts
nothing and gives a status byte of 0. With word 9 each input's probation
count is updated from its status byte as the tower mapper does (RESTART sets
it to 2, a clean frame is used at 0 and lowers it otherwise), and held at 2
while disabled. An enabled input that is not used gets ZEROED in its status
byte.

Registers
~~~~~~~~~

The unit answers the side region one cycle after the request. Writes to
SIDE_ENABLE, SIDE_DELAY and CHIP_ID are refused while ``commit_pending`` is
high and when the written word is out of range. SIDE_STATUS and the four
counters are read only, ALIGN_CLEAR clears on any write and reads 0, and
every other word of the region is refused. The active fields of SIDE_STATUS
change in R(T) + 3.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/side_align``) plays the aligner, the object
selector, control and both receivers. Its reference model schedules the
releases and side releases from the interface specification, applies the
drop rule and Fs, steps the link aligner bench's lane model for each side
input, and keeps its own probation counts. It checks every output word, the
list fields, status and used bits, ``m_side_release``, ``m_side_resync``,
``m_error``, the active tables and the registers. The bound checker
(``bcp_side_align_sva``) asserts release spacing, token loads (word 0 of a token
crossing) at least ten cycles apart, on which the two-cycle cut relies, the word order of the
reads and outputs, no overwrite of a waiting list and outputs only in a
release window. It also asserts that no valid record is passed at the read
pointer and that the distance to the drop limit stays within 0 to 537, and it
keeps its own record of the pending flush times, with the token rule, against
which every flush of the scheduler is checked. Three
runs put a kept side release in R(T) + 5 of a token, with an old SIDE_DELAY
of 16 and a LATENCY change (inputs enabled and disabled) and with SIDE_DELAY
raised from 66 to 416, and one passes the limit at SIDE_DELAY 0 before the
token's own list arrives. In ``flush_burst_511`` twelve flushes ten cycles
apart are pending at SIDE_DELAY 511. Two runs cancel the releases of a burst
of timing resyncs while the side sources go on sending frames, so a lane
that misses an emptying overflows. ``flush_burst_resync`` has twelve
flushes 20 cycles apart and ``flush_burst_close`` 150 flushes three cycles
apart.
``flush_delay_0`` flushes at SIDE_DELAY 0, and ``flush_due_at_token`` has
flushes due in the cycle of a token's cut and ten cycles after it. The
model empties the lanes in S(T) for a token that lowers SIDE_DELAY after a
flush, and three runs have one or two flushes pending at such a token, one
of them due before S(T). The bench compares the lane flush with the model's in
every cycle, and checks RESTART in the next release after a flush made in a
release cycle or outside a lane read. In ``flush_due_at_lower`` a token
lowers SIDE_DELAY from 100 to 90 while the only pending Fs is S(T) itself,
and ``flush_at_and_after_lower`` adds a second pending Fs after S(T) and a
later flush at SIDE_DELAY 90. Both runs list the cycles in which the lanes
must be emptied.

The port timing that the side merge relies on is also proved under
SymbiYosys (``formal/latency/side_align.sby``, harness ``bcp_fv_side_align``,
``make formal``). Task ``port`` proves ``m_valid`` with ``m_index`` w exactly
in S + 2 + w of every side release S, lane reads only in S to S + 9, and the
lane word protocol that the ``side_merge`` proof assumes, in the same words,
so the two proofs give word 0 of the side frame in S + 16. Task ``hold``
proves the list fields held from index 0 to index 9, and ``cover`` reaches a
crossing's list in S + 2 at SIDE_DELAY 0 and above, a flush inside a release
and two releases ten cycles apart. Both proofs assume side releases at least
ten cycles apart. That spacing and the release in S(B) itself, for every
SIDE_DELAY with drops, are stated in the harness (``CHECK_SCHED``, with an
invariant for k-induction) but not proved: the run stayed undecided after 10
minutes, so it is not a task and they rest on the bench and
``bcp_side_align_sva``. The tasks took 18 s (``port``), 69 s (``hold``) and
71 s (``cover``), two at a time on a shared machine.
