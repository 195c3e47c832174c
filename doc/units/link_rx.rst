Link receiver
-------------

The link receiver (``bcp_link_rx``) is instantiated once per link, with the
link number as its ``LINK`` parameter. It finds the frame boundaries of its
link, checks the CRC of every frame, keeps the expected bunch number and tags
each frame for the aligner. It has two register stages and no RAM, so a word
presented at the port in cycle t leaves on ``m_*`` in cycle t + 2, which is
also the cycle in which the aligner writes it.

There are 22 instances. Links 0 to 11 take ``s_link_*`` and links 12 to 21
take strip link ``LINK - 12`` of ``s_strip_*``. A strip link's receiver is
the same module: it does not look into words 1 to 8 and does not know
STRIP_ENABLE. Control drops the error pulses of a disabled strip link from
the error summary, and the aligner ignores its words.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - stage
     - work
   * - 1
     - The port word, ``valid`` and ``sof`` (gated by ``valid``) are
       registered. Nothing else happens in this stage.
   * - 2
     - Framing decision for the registered word, one CRC step
       (``bcp_crc32_d64``) for words 0 to 8, the comparison of the
       accumulated CRC with word 9 bits 31:0, the tag choice at word 0 and
       the expected-number update at word 9. All outputs are registered.

The CRC register holds the value after word 8 when word 9 arrives, so the
compare at word 9 is a 32-bit equality and the CRC step never sees word 9.
The incremented header and tag (modulo 3564) are formed at word 0 and kept,
so the update at word 9 is only a select.

Framing
~~~~~~~

An unlocked receiver keeps a candidate start-of-frame and counts the valid
words since it. A start-of-frame that arrives when the count is exactly ten
locks the receiver, and that word leaves as word 0 of the first frame. Any
other start-of-frame becomes the new candidate, and a count that reaches ten
without one drops the candidate. A locked receiver keeps the position of the
next word. A word whose ``sof`` disagrees with that position is a framing
error: lock is lost, the word is not passed on, and hunting restarts with
that word as the candidate if it carries ``sof``.

A resync (``resync``, from LINK_RESYNC) drops lock in the same way in the
cycle in which it is high. It acts on the word in stage 1 in that cycle,
which is then treated as the first hunting word. A resync is not counted.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - output
     - meaning
   * - ``m_valid``
     - a word of a locked frame; ``m_data`` is the word as received
   * - ``m_first``, ``m_last``
     - word 0 and word 9 of the frame
   * - ``m_tag``
     - tag of the frame, valid from word 0 and held until the next word 0
   * - ``m_crc_ok``, ``m_bcn_ok``
     - with ``m_last`` only: the CRC matched, and header bits 11:0 equal the
       tag
   * - ``lock_lost``
     - one-cycle pulse for every loss of lock, counted or not
   * - ``m_abort``
     - with ``lock_lost`` when words 0 to 8 of a frame had been passed on
       but not its word 9; a framing error at the word-0 position of a
       locked receiver loses lock without an abort
   * - ``locked``
     - level, aligned with the outputs
   * - ``error``
     - one-cycle pulse with each counted CRC error, bunch-number error or
       lock loss

Expected bunch number
~~~~~~~~~~~~~~~~~~~~~

The expected number is cleared at lock and at every loss of lock. At word 0
the tag is the expected number, or the header bunch number while none
exists. At word 9 the receiver updates it for the next frame:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - frame
     - next expected number
   * - CRC bad
     - tag + 1; counted as a CRC error; a run of mismatches ends
   * - CRC good, no expected number
     - header + 1; the expected number becomes valid
   * - CRC good, header equal to the tag
     - tag + 1; a run of mismatches ends
   * - CRC good, first mismatch
     - tag + 1; counted as a bunch-number error
   * - CRC good, second mismatch in a row
     - header + 1; counted as a bunch-number error

The increment wraps every value of 3563 and above to 0, so a reload from a
header above 3563 continues from 0. RX_STATUS reads 0 in bits 27:16 while no
expected number exists. Two points are interpretations of the interface
specification: a CRC-bad frame between two mismatches breaks the run, and
a CRC-bad frame still advances an existing expected number.

The receiver only reports. Zeroing a frame with a bad CRC or header is left
to the tower mapper, in the spirit of the error handling of the *Cluster
Processor Chip Specification*, section 3.3.3.

Registers and reset
~~~~~~~~~~~~~~~~~~~

A receiver answers a register request when ``s_reg_sel`` is high and
``s_reg_addr[9:4]`` equals ``LINK``, one cycle after the request. Offsets 5
to 15 of its block and writes to the read-only registers answer with
``m_reg_err``. A read of RX_CLEAR returns 0. A counter that counts in the
cycle of an RX_CLEAR write reads 1 afterwards. ``m_reg_rdata`` is zero
whenever ``m_reg_ack`` is low.

Reset clears the lock, the candidate, the expected number, the counters and
every output. The data, CRC and header registers are not reset, because they
are written before they are used.

Verification
~~~~~~~~~~~~

The bench (``dv/unit/link_rx``) drives one receiver with ``LINK`` = 5 and
compares every output in every cycle with a receiver model written from the
interface specification. The model computes the CRC byte by byte and is
independent of ``bcp_crc32_d64``. Every run starts with a check of
``bcp_crc32_d64`` and of the model against the check frame of the interface
specification (CRC 0xAF4881B8), both of which agree. The checker
``bcp_link_rx_sva`` covers the output framing, the abort and lock rules and
the register-bus response.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - content
   * - ``directed``
     - check frame through the receiver; a CRC error with a corrupted header
       (100 read as 104) followed by clean frames 101 and 102, which must be
       tagged 101 and 102 with CRC_OK and BCN_OK; headers 100, 100, 101,
       102, 103, 104 with tags 100, 101, 102, 102, 103, 104; a CRC-bad first
       frame and the wrap at 3563; the ten-word lock distance
   * - ``clean``, ``gaps``
     - clean traffic back to back and with 40 % valid gaps
   * - ``crc_header``
     - bit flips (often in the header), wrong headers with a good CRC, and
       jumps of the source bunch number that force reloads
   * - ``framing``, ``resync``
     - missing and extra start-of-frame, short and long frames, resync
       pulses at random cycles
   * - ``registers``
     - random reads and writes, including other links' addresses (no
       answer), unlisted offsets and RX_CLEAR while counting
   * - ``mixed_8``, ``mixed_9``
     - all of the above together
   * - ``reset_mid``, ``random_start``
     - reset in mid-traffic, and a start from a random state

All runs pass under the simulator and under Verilator (``make unit
U=link_rx``). Counter saturation at 65535 is not exercised by any run.
