Readout pipeline
----------------

The readout pipeline keeps the last 256 released crossings and copies the
slices of each accept into the derandomizer. It holds thirteen pipeline
memories of 256 rows by 640 bits, one for each tower link and one for the
results, each a one-port ``bcp_ram_1p``. A crossing is written at row
``seq mod 256`` and slices are read by crossing, so a distance in rows is a
distance in crossings.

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
at ``s_result_seq mod 256``. A row write always wins the memory port, so the
staging register is never held.

Row validity
~~~~~~~~~~~~

Each of the two copy engines (towers and results) keeps a written flag per
row and the sequence number of the last crossing written. One cycle after a
row write, the flag of the new row is set and the flags of every sequence
number skipped since the previous write are cleared. A crossing X is settled
once X or a later crossing has been written, that is when
``(last - X) mod 1024`` is below 512 and at least one row has been written
since reset. A settled crossing whose flag is clear is empty. All flags are
clear after reset, so crossings before the first local crossing read as
empty.

Accepts and copies
~~~~~~~~~~~~~~~~~~

The crossing record of cycle P0 + 6 is registered, and a record with the
commit flag copies the four shadow settings to the active ones at the same
edge, so the accept in that record already uses the new settings. The
accept is offered to the derandomizer in P0 + 8 with the active slice
counts. The answer in P0 + 9 gives the event queue slot and whether slices
are wanted (not for truncated or lost accepts).

The slices of an accept are ``first = seq_A - O`` to ``first + N - 1``.
Because rows are written in sequence order, the settled slices are a prefix
of that range. The prefix goes into a short queue of ready records and the
rest into a deferred queue of 64 records, one record each. Every cycle
without a row write, the engine copies one slice: the next slice of the
oldest ready record, otherwise the next slice of the oldest deferred record
once its crossing is settled. A copy reads the row of all memories of the
group in one cycle (one whole tower slice of twelve links) and presents it on
``m_tcopy_*`` or ``m_rcopy_*`` the next cycle. Empty slices are sent without
a read and with the empty flag. The tower and result engines run
independently.

Ready slices go first to avoid overwriting. The oldest slice at tower offset
255 is overwritten by the release of crossing A + 1, at least 26 cycles
after the accept's record even after a timing resync, and its copy leaves by
P0 + 12 when nothing is queued ahead of it. The deferred queue cannot block a
slice near its overwrite, because a deferred slice was not settled when it
was queued and its row is reused only 256 crossings later.

Interface to the derandomizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - signal
     - cycle
     - meaning
   * - ``acc_valid``, ``acc_event``, ``acc_bunch``, ``acc_ntower``, ``acc_nresult``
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
   * - ``cfg_ntower_active`` and the other three counts
     - any
     - active and shadow slice counts for the busy rule

Every kept accept receives exactly Nt tower copies and Nr result copies. The
derandomizer accepts a copy in every cycle.

Registers and reset
~~~~~~~~~~~~~~~~~~~

TOWER_OFFSET, RESULT_OFFSET, TOWER_SLICES and RESULT_SLICES are the shadows,
PIPE_STATUS shows the active copies. A slice-count write whose 32-bit value
is not 1 to 5 is refused, and an offset write keeps bits 7:0. Register
answers come one cycle after the request. Reset clears the written flags,
both queues and the settings. Memory contents are not cleared and are read
only for settled crossings with their flag set.

Verification
~~~~~~~~~~~~

The pipeline is tested together with the derandomizer by the derandomizer
bench, whose model holds rows by crossing number. The run list
``dv/unit/readout_pipe/runs`` uses that bench for release gaps from latency
changes, latency 255 with offset 0 and five slices, and an accept on every
crossing at offsets 0 and 255. The bound checker asserts that no slice queue
overruns, that a slice is read only when settled and less than 256 crossings
old, and that row writes are at least ten cycles apart.
