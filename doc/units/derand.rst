Derandomizer
------------

The derandomizer stores the copied slices of accepted events and sends every
event on the AXI4-Stream readout port in accept order. It contains the event
queue of 64 descriptors, a tower store of 64 slices, a result store of 256
entries, which holds both the result and the jet slices, and the readout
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
     - slice header word 0, with the tower word count n

A tower copy writes all tower memories at ``base + index``, where base is the
slot's allocation. The slice header is written two cycles after the rest,
because n = ceil(enabled / 6) needs the count of enabled slots. The division
is done as ``(count + 5) * 683 >> 12``, which is exact for counts below 2043.
An empty slice is stored with the empty flag set and zero status words.

Strip slices share the tower store. An accept takes Ng = Nt + Nf
consecutive entries: tower slice k is entry ``base + k`` and strip slice k is
entry ``base + Nt + k``. A strip copy writes the same memories as a tower
copy. The tiles are 256 bits wide, all of a ``fakeram7_64x256``, so a tile
holds four whole strip words of one link (words 1 to 4 or 5 to 8), and the
strip slice uses 20 of the 24 tiles. Its slice information holds the four
strip status words and the 160 group enables, and its slice header the group
word count n = ceil(enabled groups / 2). A tower copy and a strip copy never
come in the same cycle.

The result store is built from one-port memories of 256 by 64 bits, ten for
the result frame words and six for jet frame words 0 to 5. An accept takes
Ns = Nr + Nj consecutive entries: result slice k is entry ``base + k`` and
jet slice k is entry ``base + Nr + k``. A result copy writes the ten result
memories at its entry and a jet copy the six jet memories at its entry, so a
tower, a result and a jet copy are all written in the same cycle. Each slot
keeps the entry of its first jet slice, so the jet copy address is one add
like the others. An empty result slice is stored as ten zero words and an
empty jet slice as six zero words.

Accept decision and busy
~~~~~~~~~~~~~~~~~~~~~~~~

The accept is decided in the cycle of ``s_acc_valid`` (P0 + 8) from the
registered free counts, which include every event whose trailer left in
P0 + 7 or earlier. It carries the active counts Nt, Nf, Nr and Nj, and the
queue entry of a kept event holds all four, so the formatter knows how many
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
specification, Ng = Nt + Nf and Ns = Nr + Nj of the active counts. While
``commit_armed`` is high the larger of the active and shadow Nt + Nf is used,
and the larger of the active Nr + Nj and the shadow Nr + Nj. The active counts switch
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
enabled group, the enabled groups moved to the bottom and appended to an
accumulator that sends a word whenever it holds two. The header carries Nf
in bits 50:48, 0 when truncated, and header bit 44 counts empty strip slices
too.

The formatter is the module ``bcp_derand_format``, instantiated in
``bcp_derand``, which keeps the queue, the stores, the accept decision, busy
and the registers. The formatter reads the stores through their memory ports
and returns the tower count and Ns of each transferred trailer to be freed.

For each tower slice the header and information memories are read once. The
slice header and the four status words are then issued, followed by one
request per pair of tower words with at least one enabled slot (two link
words, twelve towers). Pairs without enabled slots and links without enabled
slots are skipped. The packing stage moves the enabled towers of a pair to
the bottom and appends them to an accumulator of 18 towers, which sends a
word whenever it holds six. The last word of a slice is padded with zeros.
The result slices and then the jet slices are read one word a cycle. The
header carries Nj in bits 47:45 (0 when truncated), and the trailer carries
the word count kept by the sequencer. The free counts and the queue count are
released when the trailer is transferred.

A store read is held off for one cycle when a copy writes the same memory (a
jet word read when a jet copy is written), and the pairs of a sparse map can
bring fewer than six towers a cycle. In both cases ``tvalid`` can drop inside
an event for a few cycles. No word is dropped.

Registers, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

BUSY_EVENTS refuses any 32-bit value outside 1 to 15 and takes effect in the
next cycle. RO_STATUS shows the queue count, the free counts and busy, and
its free result entries count Ns entries for every stored event. The four
counters wrap, and RO_CLEAR clears them, leaving 1 in a counter that counts in
the cycle of the clear. Reset clears the queue, the stores' pointers and
counts, the formatter and the output queue. An event on the port when reset
begins is cut off.

Verification
~~~~~~~~~~~~

The bench in ``dv/unit/derand`` drives the readout pipeline and the
derandomizer together: crossing records, aligned words, row records and
result and jet frames on the internal schedule, a release schedule that skips
crossings after latency changes, commits of all five readout settings,
register accesses and a consumer that withdraws ``tready`` at random and in
long stalls. Its model, written from the interface specification, holds
tower, result and jet rows by crossing number, decides each accept in P0 + 8
from the trailers it has seen leave with Ns = Nr + Nj, builds every expected
word, header bits 44 and 47:45 included, and checks ``readout_busy`` in every
cycle. Jet copies come from the pipeline, which reads jet slice k together
with result slice k. Runs with ``+bench_jet_copies`` ignore those
and let the bench make the jet copies in any order, often in the cycle of a
tower or result copy and one in four up to 300 cycles late, which the
pipeline never does.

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

Both simulators pass every run (``make unit U=derand``).

The acceptance load (3 tower and 5 result slices, offsets 1 and 2, accepts
with a mean spacing of 40 crossings and a minimum of 4, a source that does
not look at busy, ``tready`` low in a random 20% of cycles, all 418
positions enabled, 40,000 crossings) is the run ``acceptance`` of
``dv/run_suite vl dv/unit/derand/runs`` (seed 11), and the run
``acceptance_jets`` (seed 12) adds five jet slices. They print:

.. list-table::
   :header-rows: 1

   * - quantity
     - ``acceptance``, Verilator
     - the simulator
     - ``acceptance_jets``, Verilator
     - the simulator
   * - accepts
     - 993
     - 1049
     - 935
     - 1037
   * - port transfers per cycle with an event queued
     - 0.768
     - 0.777
     - 0.778
     - 0.795
   * - the same, counting only cycles with ``tready`` high
     - 0.958
     - 0.973
     - 0.971
     - 0.994
   * - truncated accepts
     - 0
     - 1
     - 0
     - 12 (1.2%)

The simulator columns are the same runs under ``dv/run_suite sim``. The two
simulators draw different random streams from one seed. Because the source
ignores busy, truncation at this load depends on the draw: an earlier version
of the run with a mean spacing of 37 crossings truncated 33 of 1160 accepts
under the simulator. With five jet slices an event is 30 words longer and the
port is busier, so truncations are more frequent. Every truncated accept in
these runs arrived while busy was high.

The bound checker also recomputes ``readout_busy`` and ``margin_short``
from the free counts, queue count, BUSY_EVENTS and slice counts of the
previous cycle, with Ns = Nr + Nj. It asserts that the stream holds while
stalled, that events leave in accept order and once each (against its own
list of queued event numbers), that each header carries the tower, result
and jet counts and the flags of its accept, that a header is offered only
once every slice of its event is copied, that a jet copy goes to a queued
event with an index below its Nj and each index once, the queue and store
occupancy limits, that neither internal queue overruns, and that an accept
is lost only with the queue full and busy high.

Formal
~~~~~~

``formal/derand`` checks a derandomizer with a 4-entry queue, a tower store
of 8 entries and a result store of 16 entries. Events leave in accept order,
none is skipped or repeated, a lost accept never leaves, and every header
carries the tower, result and jet slice counts and the truncated and lost
flags of its accept (unbounded, for stores read as zero, with jet copies in
any cycle). The port holds while stalled (unbounded), and a trailer of an
event of one tower, one result and at most one jet slice leaves within 40
ready cycles (bounded at 50 cycles). The formal description lists the
assumptions and what each task leaves out.
