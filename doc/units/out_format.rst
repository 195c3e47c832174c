Output formatter
----------------

The output formatter (``bcp_out_format``) sends the result frame of a
crossing on ``m_result_*`` and its jet frame on ``m_jet_*``. It takes
everything for the result frame from the object selector in the cycle of
``s_valid`` (``R + 39``), puts word 0 on the port in the next cycle and words
1 to 9 on the nine cycles after it. The jets arrive from the jet finder with
``s_jet_valid`` and the energy sums from the energy unit with
``s_energy_valid``, both in the cycle of ``s_valid``. Neither port is ever
stalled. The words follow the result frame and jet frame layouts of the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - cycle
     - word
     - source
   * - R + 40
     - 0
     - bunch number and multiplicities, straight from the inputs
   * - R + 41 to R + 48
     - 1 to 8
     - objects 0 to 7, from the frame register
   * - R + 49
     - 9
     - CRC-32, overflow and zeroed-link mask

The objects, overflow, token and zeroed-link mask are held in a frame register
loaded with ``s_valid``, the jets in a register loaded with ``s_jet_valid``
and the energy word in one loaded with ``s_energy_valid``. The next ``s_valid`` can come in cycle R + 49, the
cycle of word 9, and word 0 of the next frame follows in R + 50 with no idle
cycle between the frames.

The CRC is computed over the words as they leave. The CRC register is loaded
with the seed when word 0 is loaded, and in each cycle with words 0 to 7 on
the port it takes one step of ``bcp_crc32_d64`` over the word on the port.
Word 9 is the step over word 8, inverted, so one 64-bit CRC step lies between
the output register and itself.

The jet frame uses the word counter of the result frame, and one valid and one
start-of-frame register drive both ports, so a jet word is on ``m_jet_*`` in
exactly the cycles of the result word with the same index.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - cycle
     - word
     - source
   * - R + 40
     - 0
     - bunch number, jet multiplicities, jet overflow, zeroed-link mask and
       the marker 0x1E, straight from the inputs
   * - R + 41
     - 1
     - ET, Ex, Ey and the energy saturation flag, from the energy register
   * - R + 42 to R + 45
     - 2 to 5
     - jets 0 to 7, two to a word, from the jet register
   * - R + 46 to R + 48
     - 6 to 8
     - zero
   * - R + 49
     - 9
     - CRC-32 of words 0 to 8

The jet frame has a CRC register and a ``bcp_crc32_d64`` step of its own,
which run over ``m_jet_data`` as the result CRC runs over ``m_result_data``.
``m_jet_data`` is zero between frames.

``m_result_seq`` holds the crossing's sequence number for the ten words, for
the readout pipeline. ``commit_done`` pulses with word 9 of a frame whose
crossing carries the token. ``m_result_valid`` and ``m_result_sof`` are low
between frames and ``m_result_data`` is zero there.

The formatter has a depth of one cycle from ``s_valid`` to word 0.

The cycles above are six later than in release 1.1. Two of them come from
the decision engine, which tests column c with its shape codes two cycles
later, and four from the pile-up unit. The zeroed-link mask that arrives
with ``s_valid`` has 22 bits. Bits 11:0 go to word 9 bits 44:33 of the result
frame and to word 0 bits 48:37 of the jet frame, and bits 21:12, the enabled
strip links that were zeroed, go to word 9 bits 54:45 of the result frame
only. A disabled strip link's bit is always 0 on that input.

Errors and reset
~~~~~~~~~~~~~~~~

Reset clears the word counter, both output registers and ``commit_done``. A
result and jet frame in progress stop together, and both ports are idle from
the cycle after the first reset cycle, so a token frame cut by reset never gives ``commit_done``. A
``s_valid`` during reset is ignored. The schedule keeps ``s_valid`` at least
ten cycles apart. If it came earlier, the new frame would cut off the one in
progress, which keeps the framing intact on the port.

Checker
~~~~~~~

``bcp_out_format_sva`` is bound to the formatter.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - rule
   * - ``a_input_spacing``
     - ``s_valid`` at least ten cycles after the previous one
   * - ``a_sof_valid``, ``a_sof_follows_input``
     - ``m_result_sof`` with ``m_result_valid``, one cycle after ``s_valid``
   * - ``a_sof_between_frames``, ``a_word_in_frame``, ``a_frame_complete``
     - valid for exactly ten cycles from ``m_result_sof``
   * - ``a_seq_stable``
     - ``m_result_seq`` constant within a frame
   * - ``a_done_last_word``
     - ``commit_done`` only with word 9 of a token frame
   * - ``a_jet_input_with_objects``, ``a_energy_input_with_objects``
     - ``s_jet_valid`` and ``s_energy_valid`` in exactly the cycles of
       ``s_valid``
   * - ``a_jet_frame_with_result``
     - ``m_jet_valid`` and ``m_jet_sof`` equal to ``m_result_valid`` and
       ``m_result_sof``

Verification
~~~~~~~~~~~~

The testbench (``dv/unit/out_format``) builds each expected result and jet
frame from the layouts in the interface specification, with a byte-wise
CRC-32 model over the 72 bytes of words 0 to 8. At start the bench rebuilds the check frame of the
interface specification from its towers (7k mod 1024) and stops with an error
unless the towers match the listed words and its own CRC model gives
0xAF4881B8. Every 200th frame is the check frame, and its word 9 is compared
with the model, which has itself been checked against the listed value. The same model gives the jet frame CRC. Every
cycle is checked on both ports: the expected word, ``sof``, sequence number
and ``commit_done`` while a frame is due, an idle port otherwise, with
``m_jet_data`` zero. Frames are back to back or up to 30 cycles apart, and
about one in ten carries the token. Each frame has zero to eight jets, each
with at least one hit bit, random multiplicities and energy sums, and about
one in ten sets the energy saturation flag. Input data changes in the cycles
without ``s_valid`` as well, so a holding register that loads out of turn is
seen. A run fails unless it sent a jet frame with eight jets, a negative Ex
or Ey and the energy saturation flag.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus
   * - ``random_a``, ``random_b``, ``random_c``
     - 2000 to 5000 frames, ``random_b`` with gaps of at most two cycles
   * - ``reset``
     - reset for one to three cycles at random points in one frame of five,
       with ``s_valid`` pulses during reset that must be ignored
   * - ``random_init``
     - Verilator's random initial values, then reset, with occasional resets

All five runs pass under the simulator and under Verilator
(``make unit U=out_format``). As for the object selector, the simulator runs
``random_init`` from its default initial values.
