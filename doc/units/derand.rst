Derandomizer
------------

The derandomizer stores the copied slices of accepted events and sends every
event on the AXI4-Stream readout port in accept order. It contains the event
queue of 64 descriptors, a tower store of 64 slices, a result store of 256
entries, which holds the result, jet and side slices, and the readout
formatter.

Stores
~~~~~~

Both stores are allocated as rings in accept order and freed in the same
order, so free counts and one allocation pointer per store describe them. The
tower store is built from one-port memories of 64 entries:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - memory
     - width
     - content
   * - tiles (24)
     - 256
     - towers of one half link, words 1 to 4 or 5 to 8 (bits 239:0), or
       the strip words of one half strip link
   * - slice information
     - 832
     - the four link status words, then the 576 slot enables or the 160
       group enables
   * - slice header
     - 64
     - slice header word 0, with the word count n

The tower store is the module ``bcp_derand_tower_store``. It takes the tower
and strip copies with their store addresses, lays them out in the memories
and returns the slot of each slice header it writes, so that ``bcp_derand``
counts the slice as copied only once its header is stored. A tower copy
writes all tower memories at ``base + index``, where base is the slot's
allocation, with the tower words in bits 239:0 of a tile at a pitch of 60
bits. The slice header is written two cycles after the rest, because
n = ceil(enabled / 6) needs the count of enabled slots. The division is done
as ``(count + 5) * 683 >> 12``, which is exact for counts below 2043. An
empty slice is stored with the empty flag set and zero status words.

Strip slices share the tower store. An accept takes Ng = Nt + Nf
consecutive entries: tower slice k is entry ``base + k`` and strip slice k is
entry ``base + Nt + k``. A strip copy writes the same memories as a tower
copy. The tiles are 256 bits wide, all of a ``fakeram7_64x256``, so a tile
holds four whole strip words of one link (words 1 to 4 or 5 to 8), and the
strip slice uses 20 of the 24 tiles (strip link j in tiles 2j and 2j + 1).
Its slice information holds the four strip status words and the 160 group
enables (group n of strip link j in bit 16j + n), and its slice header the
marker 0xF5 and the group word count n = ceil(enabled groups / 2), computed as
``(count + 1) >> 1`` in the stage that computes the tower word count. The
bunch number and map version of the slice header come from word 9 of strip
link 0. A tower copy and a strip copy never come in the same cycle, because
they share the write port of every tower memory. Each slot keeps the entry of
its first strip slice, base + Nt, so the strip copy address is one add.

The result store is built from one-port memories of 256 by 64 bits, ten for
the result frame words, six for jet frame words 0 to 5 and nine for side
frame words 0 to 8. An accept takes Ns = Nr + Nj + Nx consecutive entries:
result slice k is entry ``base + k``, jet slice k is entry ``base + Nr + k``
and side slice k is entry ``base + Nr + Nj + k``. Each copy writes only the
memories of its kind at its entry, so a tower, a result, a jet and a side
copy are all written in the same cycle. Each slot keeps the entries of its
first jet and side slices, so every copy address is one add. An empty
result, jet or side slice is stored as ten, six or nine zero words.

Accept decision and busy
~~~~~~~~~~~~~~~~~~~~~~~~

The accept is decided in the cycle of ``s_acc_valid`` (P0 + 8) from the
registered free counts, which include every event whose trailer left in
P0 + 7 or earlier. It carries the active counts Nt, Nf, Nr, Nj and Nx, and
the queue entry of a kept event holds all five, so the formatter knows how many
strip slices follow the tower slices.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - condition
     - outcome
   * - queue holds 64 events
     - lost: LOST counts it, ``error[1]`` pulses, the next queued event has
       header bit 43
   * - fewer than Ng free tower or Ns free result entries
     - truncated: a queue entry with no slices, TRUNCATED counts it,
       ``error[0]`` pulses
   * - otherwise
     - Ng tower and Ns result entries are allocated

``readout_busy`` is a register computed from the free counts after the
allocations and frees of the previous cycle, with the rule of the interface
specification, Ng = Nt + Nf and Ns = Nr + Nj + Nx of the active counts.
While ``commit_armed`` is high the larger of the active and shadow Nt + Nf is
used, and the larger of the active Nr + Nj + Nx and the shadow Nr + Nj + Nx.
Ns is at most 15, so (BUSY_EVENTS + 1) Ns stays within the eight bits of the
need and the 256 entries of the store. The active counts switch
in P0 + 7 of the target crossing, the cycle in which ``commit_armed`` falls,
so there is no cycle without the larger counts. ``readout_busy`` is also
forced high while ``rst_n`` is low and falls in the first cycle after reset.

``margin_short`` is a second register computed in the same cycle from the
same free counts and BUSY_EVENTS, always with the larger counts. The control
unit refuses ARM while it is high. It equals ``readout_busy`` in every cycle
in which the commit was armed in the cycle before, and is low during and
after reset until the stores fill.

A BUSY_EVENTS write is stored at the end of the register-bus request cycle,
which is the cycle after the AXI4-Lite handshake, so both registers use the
new value two cycles after the handshake and show it three cycles after.

Formatter
~~~~~~~~~

The formatter takes events from the queue in order. It waits until every
slice of the event, jet slices included, has been copied, because header bit
44 (slices from empty rows) is known only then. Words are produced by a
sequencer that issues one request a cycle, a stage that takes the memory read
data, an eight-entry item queue and a packing stage ahead of an eight-entry
output queue. The port drives ``tdata`` and ``tlast`` from the head of the
output queue, so they hold while ``tready`` is low.

The strip slices of an event follow its tower slices. Each is sent as its
slice header, the four strip status words, and then the groups whose enable
bit is set, two to a word: one request per link word with at least one
enabled group, the enabled groups moved to the bottom and appended to a
three-group accumulator that sends a word whenever it holds two. The
sequencer reads the tower store at ``base + entry``, where entry counts the
slices of the event already sent, tower and strip slices together. The link
words left to read are kept in the same 80-bit vector that holds the tower
pairs left (48 bits of it for a tower slice). The header carries Nf
in bits 50:48, 0 when truncated, and header bit 44 counts empty strip slices
too.

The formatter is the module ``bcp_derand_format``, instantiated in
``bcp_derand``, which keeps the queue, the stores, the accept decision, busy
and the registers. The formatter reads the stores through their memory ports
and returns Ng and Ns of each transferred trailer to be freed.

For each tower slice the header and information memories are read once. The
slice header and the four status words are then issued, followed by one
request per pair of tower words with at least one enabled slot (two link
words, twelve towers). Pairs without enabled slots and links without enabled
slots are skipped. The packing stage moves the enabled towers of a pair to
the bottom and appends them to an accumulator of 18 towers, which sends a
word whenever it holds six. The last word of a slice is padded with zeros.
The result slices, the jet slices and then the side slices are read one word
a cycle. The header carries Nj in bits 47:45 and Nx in bits 53:51 (both 0
when truncated), bits 55:54 are 0, and the trailer carries the word count
kept by the sequencer. A side slice can be copied long after the other
slices of its event, so the event waits in the queue until its side copies
are in, and header bit 44 covers empty side slices. The free counts and the queue count are
released when the trailer is transferred.

A store read is held off for one cycle when a copy writes the same memory (a
jet word read when a jet copy is written, a side word read when a side copy
is written), and the pairs of a sparse map can
bring fewer than six towers a cycle. In both cases ``tvalid`` can drop inside
an event for a few cycles. No word is dropped.

Registers, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

BUSY_EVENTS refuses any 32-bit value outside 1 to 15 and takes effect in the
next cycle. RO_STATUS shows the queue count, the free counts and busy. Its
free tower entries count Ng entries and its free result entries Ns entries
for every stored event. The four counters wrap, and RO_CLEAR clears them,
leaving 1 in a counter that counts in the cycle of the clear. Reset clears the queue, the stores' pointers and
counts, the formatter and the output queue. An event on the port when reset
begins is cut off.

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/derand`` drives the readout pipeline and the
derandomizer together: crossing records, aligned words, row records and
result and jet frames, a release schedule that skips crossings after latency
changes, commits of all five readout settings, register accesses and a
consumer that withdraws ``tready`` at random and in long stalls. The records,
words and row records follow the internal schedule, but the frames start in
R + 34, the cycle of release 1.1, six cycles before the block sends them.
Its model, written from the interface specification, holds tower, strip,
result and jet rows by crossing number, decides each accept in
P0 + 8 from the trailers it has seen leave with Ng = Nt + Nf and
Ns = Nr + Nj, builds every expected word, header bits 44, 47:45 and 50:48
included, and checks ``readout_busy`` and ``margin_short`` in every cycle.
Jet copies come from the pipeline, which reads jet slice k together with
result slice k. Runs with ``+bench_jet_copies`` ignore those and let the
bench make the jet copies in any order, often in the cycle of a tower or
result copy and one in four up to 300 cycles late, which the pipeline never
does.

The bench also drives the aligned strip words and the strip row record, and
the pipeline makes the strip copies. A strip row has random strips, headers,
CRCs, status bytes and ZEROED bits, and group enables drawn as the tower slot
enables are (the first 153 groups, three in four, one in ten, or none in
every third crossing). ``+strip_links`` sets the enabled strip links,
otherwise half of the runs disable a random set. A disabled link releases
zero words with a status byte of 0 and has no group enabled. ``+strips``
draws FINE_SLICES from 1 to 5 and lets the shadow writes of the commit and
margin runs draw it from 0 to 5. Runs with ``+bench_strip_copies`` (the runs
named ``bench_``) let the bench make the strip copies from its own strip
rows, in the manner of the jet copies, except that a copy offered in the
cycle of a tower copy is held back a cycle. The strip runs are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - stimulus
   * - ``random_strips_1`` to ``_3``, ``random_strips_all``
     - random settings with 1 to 5 strip slices, the last with every strip
       link enabled
   * - ``strips_0``
     - FINE_SLICES 0, so events carry no strip slice and header bits 50:48
       are 0
   * - ``acceptance_strips``
     - the acceptance load below with one strip slice and every strip link
       enabled. It fails if an accept is lost.
   * - ``armed_strips``
     - Nt 3 and Nr 1, with commits that set FINE_SLICES to 5 and back to 0 in
       turn and a source that pauses until the ARM is taken. It fails unless
       ``readout_busy`` is high while armed in cycles in which the larger Nt
       alone would leave it low (Ng = 8 against 3).
   * - ``wrap_strips_255``, ``wrap_strips_l255``
     - five tower and five strip slices at tower offset 255, and at offset 0
       with latency 255, across the row wrap
   * - ``every_strips``, ``burst_strips``
     - an accept on every crossing with Ng = 10, and bursts with a source
       that obeys busy
   * - ``gaps_strips``
     - one tower and five strip slices with release gaps, so that strip
       slices read skipped crossings that no tower slice reads
   * - ``commit_strips``, ``margin_strips_be1``, ``margin_strips_be15``
     - commits of random counts, FINE_SLICES among them, and the ARM margin
       with strip slices at BUSY_EVENTS 1 and 15
   * - ``stall_strips``, ``reset_strips``, ``reset_strips_2``
     - long stalls and reset in mid-event with strip slices
   * - ``bench_random_strips``, ``bench_every_strips``,
       ``bench_gaps_strips``, ``bench_commit_strips``,
       ``bench_armed_strips``, ``bench_reset_strips``
     - the same stimuli with bench-made strip copies

The run list covers offsets 0 and 255 with 1 and 5 slices across the row
wrap, latency 8 and 255, an accept on every crossing, bursts at a spacing of
four crossings with a source that stops within BUSY_EVENTS accepts after
busy, commits of new slice counts with the stores nearly full, release gaps,
reset in mid-event and long stalls. The run ``margin`` fills the stores to
near the margin at BUSY_EVENTS 1 and 15 with the shadow slice counts above
and below the active ones and checks ``margin_short`` in every cycle against
the model. Runs without a fixed jet slice count draw it from 0 to 5, and the
shadow writes of the commit and margin runs draw JET_SLICES from 0 to 5. The
jet runs are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - stimulus
   * - ``jets_0``, ``jets_5``, ``bench_jets_5``
     - random settings with Nj 0 and 5, the last with bench-made jet copies
   * - ``every_jets``, ``every_jets_255``, ``bench_every_jets``
     - Nt 1, Nr 5 and Nj 5 (Ns = 10) with an accept on every crossing, at
       random offsets and at offsets 0 and 255. They fail unless an accept is
       truncated for want of the result entries of its jet slices.
   * - ``burst_jets``
     - the same counts in bursts with a source that obeys busy. It fails
       unless busy rises in cycles in which Nr alone would leave it low.
   * - ``margin_jets``, ``commit_jets``, ``bench_commit_jets``
     - the ARM margin with Ns, starting at BUSY_EVENTS 15 with 1, 3 and 5
       slices, and commits of random counts
   * - ``wrap_jets_255``, ``wrap_jets_l255``
     - five result and jet slices at result offset 255, and at offset 0 with
       latency 255, so that slices straddle the pipeline row wrap
   * - ``gaps_jets``, ``bench_gaps_jets``
     - one result and five jet slices with release gaps, so that jet slices
       read skipped crossings that no result slice reads
   * - ``stall_jets``, ``reset_jets``, ``bench_reset_jets``
     - long stalls and reset in mid-event with five jet slices
   * - ``acceptance_jets``
     - the acceptance load below with five jet slices

The bench also plays a side frame for each released crossing, 15 +
SIDE_DELAY cycles after its result frame, with words from a generator of its
own, so the runs without side slices draw the same stimulus as before. A
SIDE_DELAY change drops a queued side frame that would start less than ten
cycles before the new one. The model holds the side rows by crossing,
decides each accept with Ns = Nr + Nj + Nx and builds the side slices after
the jet slices, with header bits 53:51 and bit 44. ``+sides`` draws
SIDE_SLICES from 1 to RESULT_SLICES and lets the shadow writes of the commit
and margin runs draw RESULT_SLICES and then SIDE_SLICES up to it. The side
runs are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - stimulus
   * - ``sides_random``, ``sides_d0``
     - random settings with side slices, and Nr = Nx = 5, at SIDE_DELAY 0
   * - ``sides_d511``
     - Nr = Nx = 5 at result offset 0 and SIDE_DELAY 511. It fails unless
       an accept waits for a side row.
   * - ``sides_drops``
     - SIDE_DELAY switched between 0 and 511 about every 20 crossings at
       result offset 0. It fails unless an event has header bit 44 set by
       an empty side slice alone.
   * - ``sides_every``
     - Nt 1, Nr 5, Nj 0 and Nx 5 (Ns = 10) with an accept on every crossing.
       It fails unless an accept is truncated for want of the result entries
       of its side slices.
   * - ``sides_burst``
     - Nr, Nj and Nx 5 (Ns = 15) in bursts with a source that obeys busy. It
       fails unless busy rises in cycles in which Nr + Nj alone would leave
       it low, and fails on any truncation or loss.
   * - ``sides_commit``, ``sides_margin``
     - commits of random counts with side slices, and the ARM margin with
       Ns = Nr + Nj + Nx at BUSY_EVENTS 15
   * - ``sides_reset``, ``sides_stall``
     - reset in mid-event and long stalls with side slices waiting at
       SIDE_DELAY 400 and 511

Both simulators pass all 79 runs (``make unit U=derand``).

The acceptance load (3 tower and 5 result slices, offsets 1 and 2, accepts
with a mean spacing of 40 crossings and a minimum of 4, a source that does
not look at busy, ``tready`` low in a random 20% of cycles, all 418
positions enabled, 40,000 crossings) is the run ``acceptance`` of
``dv/run_suite vl dv/unit/derand/runs`` (seed 11). The run
``acceptance_jets`` (seed 12) adds five jet slices, and ``acceptance_strips``
(seed 13) one strip slice with every strip link enabled and the first 153
groups enabled, so a strip slice is 82 words. They print:

.. list-table::
   :header-rows: 1

   * - run
     - simulator
     - accepts
     - port transfers per cycle with an event queued
     - the same, counting only cycles with ``tready`` high
     - truncated accepts
   * - ``acceptance``
     - Verilator
     - 982
     - 0.761
     - 0.952
     - 0
   * - ``acceptance``
     - the simulator
     - 987
     - 0.766
     - 0.958
     - 0
   * - ``acceptance_jets``
     - Verilator
     - 986
     - 0.790
     - 0.988
     - 0
   * - ``acceptance_jets``
     - the simulator
     - 972
     - 0.783
     - 0.979
     - 0
   * - ``acceptance_strips``
     - Verilator
     - 989
     - 0.798
     - 1.000
     - 88 (8.9%)
   * - ``acceptance_strips``
     - the simulator
     - 912
     - 0.794
     - 0.993
     - 31 (3.4%)

The simulator rows are the same runs under ``dv/run_suite sim``. The two
simulators draw different random streams from one seed. Because the source
ignores busy, truncation at this load depends on the draw: an earlier version
of the run with a mean spacing of 37 crossings truncated 33 of 1160 accepts
under the simulator, and with five jet slices an earlier draw truncated 12 of
1037. With the strip slice an event is 359 words (header, three tower slices
of 75 words, 82, 50 and the trailer), while the port moves about 320 words
in 40 crossings at 80% ``tready``. The load then exceeds the port, so
truncation cannot be avoided, and the port is busy in nearly every cycle with
``tready`` high. No accept is lost in any of these runs, every truncated
accept arrived while busy was high, and each event left once and in order.

The bound checker also recomputes ``readout_busy`` and ``margin_short``
from the free counts, queue count, BUSY_EVENTS and slice counts of the
previous cycle, with Ng = Nt + Nf and Ns = Nr + Nj + Nx. It asserts that the
stream holds while stalled, that events leave in accept order and once each
(against its own list of queued event numbers), that each header carries
the tower, strip, result, jet and side counts and the flags of its accept, that a
header is offered only once every slice of its event is copied, that a jet,
strip or side copy goes to a queued event with an index below its Nj, Nf or
Nx and each index once, that a strip copy never comes in the cycle of a tower copy,
the queue and store occupancy limits, that neither internal queue overruns
and that at most one accumulator holds data, and that an accept is lost only
with the queue full and busy high.

Copies of the RTL with deliberate bugs were run by hand against the bench
under the simulator, outside ``make unit``. Each of these failed its run:
the upper group of a link word packed from the lower one, header bits 50:48
left at 0, busy and the margin computed without the active or the shadow
Nf (``random_strips_1``, ``armed_strips``), the tower marker in strip slice
headers, and empty strip slices left out of header bit 44 (``gaps_strips``,
while ``wrap_strips_255`` passed it, because there every strip slice reads
a crossing that a tower slice also reads). With side slices, a copy whose
header bits 53:51 were left at 0 failed ``sides_random`` in the bench and in
the checker.

Formal
~~~~~~

``formal/derand`` checks a derandomizer with a 4-entry queue, a tower store
of 16 entries and a result store of 16 entries. Events leave in accept
order, none is skipped or repeated, a lost accept never leaves, and every
header carries the tower, strip, result, jet and side slice counts and the
truncated and lost flags of its accept (unbounded, for stores read as zero,
with tower, strip, result, jet and side copies in any cycle, a strip copy
never beside a tower copy). The port holds while stalled (unbounded), and a
trailer of an event of one slice of each kind but side slices at most leaves
within 48 ready cycles (bounded at 50 cycles). The progress task leaves side
slices out, because their nine words would need a limit above its bound. The formal description lists the assumptions
and what each task leaves out.
