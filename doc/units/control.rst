Control
-------

The control unit (``bcp_control``) holds the register interface, the local
timing, the commit scheduler, test-pattern playback and spy capture.
``bcp_control_axil`` is the AXI4-Lite slave and the register-bus master,
``bcp_control_timing`` keeps the local phase and issues the crossing records,
``bcp_control_play`` and ``bcp_control_spy`` hold the playback and spy
buffers, and ``bcp_control`` itself holds the control registers, the commit
state and the error summary. The 24 buffers are the only memories of the
unit.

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
     - SLVERR without a request when bits 11:6 are 12 or more
   * - 0x02000 to 0x02FFF
     - aligner (bit 1)
     -
   * - 0x04000 to 0x05FFF
     - mapper (bit 2)
     -
   * - 0x08000 to 0x09FFF
     - decision engine (bit 3)
     -
   * - 0x0A000 to 0x0A0FF
     - readout pipeline (bit 4)
     -
   * - 0x0A100 to 0x0AFFF
     - derandomizer (bit 5)
     -
   * - 0x10000 to 0x1FFFF
     - playback and spy (bit 6)
     -
   * - anything else
     - none
     - SLVERR without a request

While a commit is pending, a write to a shadowed address is refused with
SLVERR and no request is made. The shadowed addresses are 0x02000 and
0x02004, 0x04000 to 0x048FC, 0x05000 to 0x05034, all of 0x08000 to 0x09FFF,
and 0x0A000 to 0x0A00C. Reads of these addresses are always forwarded.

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
is closed and its record is issued on ``m_xing_*`` in phase 6, which is cycle
P0(n) + 6. A crossing closed without any strobe, and every strobe outside
phase 0, adds one to TIMING_ERRORS and sets ERROR_STATUS bit 0 at the end of
the strobe cycle (for a missing strobe, at the end of phase 5).

The record carries the bunch number, the sequence number (0 for the first
crossing after reset), the accept bit, the event number and the commit bit.
The event field is the counter value after any ``ecr`` of the crossing. It is
the accept's event number when the accept bit is set, and means nothing
otherwise. All record fields hold their value until the next record.

BUNCH, EVENT and ACCEPT_COUNT change with the record. BUNCH therefore shows
the bunch number of the last crossing whose record has been issued, and 0
before the first record. This value is also the "current local crossing"
used by the ARM check.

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

Bunch-counter reset inside the orbit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the close of a crossing (P0(n) + 5) the timing module flags a ``bcr`` that
moves the count: the crossing's bits include ``bcr``, it is not the first
crossing after reset, and the bunch number it would otherwise take is not 0.
Unless the crossing is the first after a restart, the flag is a timing error,
so TIMING_ERRORS can rise by two in a cycle that also has a stray strobe.

The flag loads a countdown with ``max(1, L - 27)``, which is D - 5 of the
interface specification. When the countdown reaches 1, in cycle P0(n) + D,
all twelve bits of the link resync register are set, so ``m_link_resync`` is
0xFFF in cycle P0(n) + D + 1 as after a LINK_RESYNC handshake in P0(n) + D.
A new flag reloads the countdown, and a LINK_RESYNC write in the firing cycle
is merged by OR.

The control unit has no view of the aligner's active latency, so it keeps
its own copy. It watches the register bus for a write to the aligner's
LATENCY address that the aligner acknowledges without error and stores
``max(1, value - 27)`` as the shadow countdown. When ``s_commit_done`` ends a
pending commit, the shadow countdown becomes the active one. Both reset to
13, the value for the reset latency of 40. Between the release of a commit's
token crossing and its completion the aligner already uses the new latency
while the countdown still follows the old one.

Commit
~~~~~~

ARM is checked in the cycle it is performed against COMMIT_TARGET and BUNCH
as described above, and against ``s_readout_margin_short``, the
derandomizer's registered margin check with the larger slice counts. ARM is
refused while that input is high in the handshake cycle. The target is the
first crossing whose record is issued after that cycle with a bunch number
equal to COMMIT_TARGET. Its record has ``m_xing_commit`` set. ``m_commit_armed`` rises with ARM and falls in the
cycle after the target record, so it is still high in the record cycle itself.
COMMIT_STATUS bit 0 and STATUS bit 1 read the armed state without that last
cycle. ``m_commit_pending`` rises with ARM and falls in the cycle after
``s_commit_done``, which also increments the completed-commit count.
``s_commit_done`` is ignored while no commit is pending or while it is still
armed.

A CANCEL performed while the commit is armed and the target record has not
been issued is accepted and clears both states. This includes the cycle in
which the target crossing is closed, so its record then carries no commit.
From the record cycle of the target crossing until completion a CANCEL is
refused with SLVERR. COMMIT_CTRL with both bits set is refused, and a write
with neither bit set does nothing and answers OKAY.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

ERROR_STATUS bits are set at the end of any cycle in which their source pulses
(``s_rx_error`` and ``s_align_error`` per link, ``s_readout_error`` bit 0 for a
truncated event and bit 1 for a lost accept). A W1C write and a new error in
the same cycle leave the bit set. ``irq`` is the OR of ERROR_STATUS AND
IRQ_ENABLE, decoded from the two registers. IRQ_ENABLE keeps only the bits of
the ERROR_STATUS layout. A TIMING_ERRORS clear in the cycle of a timing error
leaves 1. LINK_RESYNC drives its bits 11:0 onto ``m_link_resync`` for the one
cycle after the handshake, and the receivers take it in that cycle together
with the link word presented in the handshake cycle. ``s_rx_locked`` is not
used.

Playback and spy
~~~~~~~~~~~~~~~~

Playback and spy capture sit in two modules of their own under
``bcp_control``, behind register-bus select bit 6. ``bcp_control_play``
holds the twelve playback buffers (one 256 x 64 one-port memory each, behind
the memory wrapper) and a frame engine per link. Its outputs replace the port
words of the links that play, in front of the receivers' input registers, and
the switches add to the resync pulses on ``m_link_resync``.
``bcp_control_spy`` holds the twelve spy buffers and writes the aligned
stream into them, word 9 when the mapper's row status for the crossing
arrives. A buffer is either played or captured or open to the register bus,
never two at once, which is why those accesses are refused while a link plays
or a capture runs. A written flag per playback word (256 per link, cleared by
reset) makes unwritten words read and play as zero, and one count of the
crossings stored since reset does the same for the spy buffers, which
captures always fill from word 0 on all links at once.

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
register access types and region decode. Six register-bus units answer after
1 to 8 cycles (some after 9 to 16, some never), with random errors and read
data, and check that each request holds still until its answer. The bound
checker ``bcp_control_sva`` covers the AXI4-Lite and register-bus handshakes,
record spacing and the commit flags. Each directed test lists the cases it
must reach and fails if one is not reached.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - content
   * - reset_values
     - reset value and access type of every control register against the
       register map, unlisted offsets, error status and ``irq``
   * - regions
     - every region boundary, the receiver link check, unit errors, late
       answers and the 16-cycle timeout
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
   * - arm_margin
     - ARM with ``s_readout_margin_short`` high and low in the handshake
       cycle and in the cycles around it
   * - same_cycle
     - write and read presented in one cycle, local and forwarded
   * - reset_mid
     - reset before the handshake, while a unit answers and while the response
       waits, then a transfer in the first cycle after reset
   * - clear_race
     - TIMING_ERRORS clear and ERROR_STATUS W1C in the cycle of a new error
   * - saturate
     - TIMING_ERRORS saturation at 0xFFFF
   * - random
     - mixed traffic over the whole map with strays, accepts, commits and
       resets

The runs are made with ``make unit U=control``, which runs every line of
``dv/unit/control/runs`` under the simulator and under Verilator. The
register header ``include/bcp_regs.h`` is checked with ``gcc -Wall -Wextra
-Werror -std=c99 -Iinclude dv/unit/control/header_check.c``, which also compares
its addresses and slot reset values with the register map.
