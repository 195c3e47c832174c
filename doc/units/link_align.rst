Link aligner
------------

The aligner (``bcp_link_align``) holds one elastic buffer per link and
releases the frames of one crossing from all 22 buffers together. It
consists of 22 lanes (``bcp_link_align_lane``), one per link, and a
shared release scheduler, output stage and register block. Lanes 12 to 21
are the strip links, and their released words leave on ``m_strip_data``
(strip link j in bits 64j+63:64j) beside ``m_data``, with the status bytes
of all 22 links on ``m_status``. Each lane has a
128-word buffer (``bcp_ram_1r1w``, 64 bits wide), its pointers, a queue of
16 frame descriptors in flops and its four counters.

Parameters ``LINKS``, ``STRIP_LINKS``, ``DEPTH``, ``DESC_DEPTH``,
``RECORDS`` and ``LATENCY_RESET`` exist for the formal build. Their defaults
(12 tower and 10 strip links, 128, 16, 32 and 40) are the production values.

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - cycle
     - work
   * - t + 2
     - receiver word written at the lane's write pointer
   * - P0 + 6
     - crossing record stored with its arrival time
   * - R - 1
     - the record whose arrival time equals ``now + 7 - L`` is found and
       registered
   * - R
     - release decision (spacing and cancellation), tag match of every head,
       buffer read of word 0
   * - R + w
     - buffer read of word w, with the underflow check
   * - R + w + 1
     - buffer data, forced to zero for a word that was not read
   * - R + w + 2
     - ``m_valid``, ``m_index``, ``m_data``; ``m_bunch``, ``m_seq`` and
       ``m_token`` from word 0, ``m_status`` with word 9

The release latency therefore equals the LATENCY register exactly, from the
record (arrival + L - 6) to the read of word 0. A word written in cycle
R + w - 1 or earlier is read in cycle R + w, which is the arrival rule of
the interface specification (presented at R + w - 3).

Lanes
~~~~~

Frames are kept whole and in order in the buffer, ten words each, because an
aborted frame empties its buffer. The start of the head frame is the read
pointer, so a descriptor holds only the tag (reduced modulo 3564), CRC_OK and
BCN_OK. A descriptor is pushed with word 0 and completed with word 9, and is
popped after its word 9 has been read. The occupancy is the write pointer
less the read pointer.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - state
     - meaning
   * - write and read pointers
     - 7 bits each; the read pointer is the oldest unreleased word
   * - descriptor queue
     - head, tail and count; tag, CRC_OK and BCN_OK per entry
   * - discard
     - words are dropped until the next word 0; set at reset and whenever
       the buffer is emptied
   * - active
     - the lane is reading words 1 to 9 of a matching frame
   * - restart
     - an emptying event since the last release that was not reported in a
       release status
   * - status
     - status byte of the current release, complete after the read of word 9

At the release every lane compares its head tag with the bunch number B of
the crossing. The difference is formed as a signed 13-bit value and tested
against the ranges 1 to 1781 and -3563 to -1783 for a newer head, so no
modulo operation is needed. The outcomes and status bits are those of the
interface specification. A newer or older head is counted in TAG_ERRORS.

A read finds word w unwritten when the read pointer equals the write pointer
in that cycle. The lane then counts an underflow, sets UNDERFLOW and RESTART
in the current status, empties the buffer and releases zeros for the rest of
the frame.

Emptying
~~~~~~~~

A lane is emptied by a lock loss, a receiver abort, an overflow, the flush
that follows a schedule change, an older head at a release and an
underflow. Emptying sets the read pointer to the write pointer, clears the
descriptor queue and sets discard. The word arriving in the same cycle is
kept if it is a word 0. An overflow is a word that would be written while the
occupancy is already SKEW_LIMIT + 24 or more, so a lane never holds more than
SKEW_LIMIT + 24 words.

The interface specification leaves the exact cycle of some of these events
open. The aligner uses the following rules, and the bench checks them.

- An emptying event in cycle c is seen by reads after cycle c. The read of
  cycle c still uses the state before the event.
- A lock loss, abort or overflow in cycles R to R + 8 of a lane that is
  reading a matching frame cuts the frame. The remaining words are zeros and
  the status is PRESENT, UNDERFLOW and RESTART. This covers a frame aborted
  while it is being released. The cut is counted as an underflow, in
  addition to the abort or overflow that caused it.
- Any other lock loss, abort, overflow or flush sets RESTART for the next
  release of the lane. An older head and an underflow report RESTART in
  their own release only.
- The receiver raises ``m_abort`` only together with ``lock_lost``, so an
  aborted frame is removed by emptying the whole buffer. ABORTS counts every
  receiver abort.

``s_rx_locked`` is not used.

Release scheduler
~~~~~~~~~~~~~~~~~

Crossing records are kept in a ring of 32 entries with their arrival time
from a free-running 10-bit cycle counter. In every cycle each valid entry is
compared with ``now + 7 - L``, and the matching entry (at most one, because
records arrive ten cycles apart) is registered as due for the next cycle.
The ring holds every record for up to 249 cycles, the largest latency less
six.

A due record is released when at least ten cycles have passed since the
previous release and no timing resync is present in that cycle. Otherwise it
is skipped. The token rides the release of a record with ``s_xing_commit``,
or is kept pending and rides the next release when that record is skipped,
cancelled by a timing resync or passed over by a latency decrease.

At the release that carries the token, the shadow LATENCY and SKEW_LIMIT
are copied to the active copies, which take effect from the next cycle. The
active latency is also driven on ``m_latency``, from which the control unit
times the link resync of a ``bcr`` that moves the count. The
overflow threshold follows one cycle later. If the active latency changes,
every record whose new release time has already passed is dropped at once,
and a flush is scheduled. Records still in the ring then match under the new
latency, so a decrease from L to L' skips ``ceil((L - L') / 10)`` crossings
and an increase skips none. A change of SKEW_LIMIT alone does not flush.

A timing resync (``timing_resync``) cancels every stored record, the due
record and a record arriving in the same cycle, and schedules a flush. The
flush happens in the first cycle that is at least ten cycles after the last
release (the cycle F of the interface specification). It empties every lane
and sets RESTART on every link. A release in cycle F sees empty buffers, so
all its links show MISSING and RESTART.

Strip lanes
~~~~~~~~~~~

The active STRIP_ENABLE bit of a strip lane gates its input. While it is
clear the lane holds discard and an empty buffer, writes no word, makes no
tag match, counts nothing, and its released words are zero with a status
byte of 0. Its occupancy is always 0, so it never overflows and never
underflows, and the release timing does not depend on it.

At the release of the token crossing the shadow STRIP_ENABLE is copied to
the active copy in the release cycle R itself, before the tag match, so the
token crossing is released with the new value. A lane that is enabled there
has an empty buffer and releases MISSING and RESTART. It clears discard from
cycle R + 1, so it keeps words written from R + 1 on (presented at the port
from R - 1 on), starting with the next word 0. A lane that is disabled there
is emptied in cycle R and releases zeros with status 0 from that release on.
``m_strip_enable`` carries the active bits with word 0 of every release, for
the strip mapper.

Registers and reset
~~~~~~~~~~~~~~~~~~~

STRIP_ENABLE is a shadow at offset 0x010, reset 0, and ALIGN_STATUS shows
the active copy in bits 29:20. The per-link counters of links 12 to 21 sit
at the same stride as those of links 0 to 11.

The registers answer one cycle after the request. Writes outside the
accepted ranges of LATENCY (8 to 255) and SKEW_LIMIT (0 to 64), writes to
read-only registers and any address not listed answer with ``m_reg_err``.
Reads of ALIGN_CLEAR return 0. ALIGN_STATUS is built as its fields describe
(bits 7:0 latency, 14:8 skew limit, bit 16 set once a crossing has been
released since reset), which gives 0x00004028 after reset, the value in the
register map of the interface specification.

Reset empties every lane, clears the ring, the counters, the token and the
pending flush, and loads 40 and 64 into both copies of LATENCY and
SKEW_LIMIT. Buffer contents, descriptor entries and the record fields are
not reset, because they are read only under a valid pointer or bit.

Links keep sending while no records arrive, for example before the first
timing strobe. Their buffers then overflow, and the overflows are counted
and reported as aligner errors, as the interface specification requires.

Verification
~~~~~~~~~~~~

The bench (``dv/unit/link_align``) drives the receiver side of twelve links
and emulates the crossing records of control, including timing resyncs and
commit tokens. An aligner model written from the interface specification
keeps each buffer as a queue of frames with the write cycle of every word,
and gives the expected aligned words, status bytes, tokens, error pulses,
register values and ``m_latency`` for every cycle. Independent checks on the list of released
crossings cover the ten-cycle spacing, the number of skipped crossings and
RESTART on every link after a latency change, RESTART on every link after a
timing resync, no MISSING or UNDERFLOW at the smallest latency the latest
link allows, and the repeated-header case. The checkers
(``bcp_link_align_sva`` and ``bcp_link_align_lane_sva``) cover release
spacing, output framing, status consistency, and the pointers and
descriptors of every lane.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - content
   * - ``clean``, ``gaps``
     - all links in time, skew 0 to 64, with and without early valid gaps;
       ``gaps`` crosses the wrap of the bunch number
   * - ``skew_64_all``, ``skew_0_all``
     - every link at a skew of 64 and of 0
   * - ``min_latency_8``, ``_20``, ``_104``
     - latency equal to the latest link's offset plus one, words back to
       back; no link may be missing or underflow
   * - ``below_min``
     - one cycle less; the latest link must be late
   * - ``latency_down``, ``latency_up``
     - commits between 8 and 255 in mid-traffic
   * - ``token_skip``
     - decreases of five cycles with a second commit flag on the crossing
       that is skipped; the token must ride the next release
   * - ``resync``, ``resync_gaps``
     - timing resyncs in several phases, with and without disturbed links
   * - ``tags``, ``far_tags``
     - newer and older tags, tags 1781 and 1782 ahead, tags above 3563
   * - ``underflow``, ``overflow``, ``aborts``
     - stalled and late frames, a link 100 cycles early, aborts and lock
       losses including during a cut-through release
   * - ``repeat_header``
     - a link whose tags repeat once and stay one behind, arriving 30 cycles
       before release; it must drop once and then match again
   * - ``registers``, ``mixed_20``, ``mixed_21``
     - random register traffic and commits, and all disturbances together
   * - ``reset_mid``, ``random_start``
     - reset in mid-traffic, and a start from a random state

All runs pass under the simulator and under Verilator (``make unit
U=link_align``). Counter saturation at 65535 is not exercised.

The formal harness in ``formal/align`` checks two properties for 2 links,
16-word buffers, 4 descriptors, 8 records and a reset latency of 8. Both are
unbounded proofs. The frames of each link are released in the order they were
written, each at most once and starting at word 0, for any release schedule
(``order``), and no two releases are closer than ten cycles (``spacing``).
The formal description lists the assumptions. Both properties are also
concurrent assertions in the checkers, so every bench run checks them on the
full-size aligner.
