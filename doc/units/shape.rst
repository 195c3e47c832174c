Shape unit
----------

The shape unit (``bcp_shape``) forms the three shower-shape codes of every
window from the strip image and the corrected tower image: the
concentration, the width and the hadronic fraction, with the definitions of
the interface specification, section Shower shape. It sweeps one window
column per cycle, eight columns a crossing, in step with the sum engine, and
delivers the codes of window column c, the strip saturation bit and the
strip link-error flag of each window in cycle ``R + 27 + c``, the cycle in
which the decision engine tests that column. The unit has no tables and no registers.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``s_image_valid``
     - in
     - 1
     - strip image and corrected image ready (``m_image_valid`` of the
       pile-up unit), R + 18
   * - ``s_strips``
     - in
     - 4896
     - strip image as delayed by the pile-up unit, strip k of position q in
       bits 32q+8k+7:32q+8k, held for ten cycles
   * - ``s_strip_link_error``
     - in
     - 153
     - position q is fed by an enabled, zeroed strip link
   * - ``s_zeroed``
     - in
     - 10
     - strip links zeroed in the crossing, valid with ``s_image_valid`` only
   * - ``s_towers``
     - in
     - 4180
     - the corrected image (``m_image_towers`` of the pile-up unit), the one
       the sum engine sweeps; only the 306 core towers are used
   * - ``m_valid``
     - out
     - 1
     - window column ``m_col`` is on the outputs, R + 27 + c
   * - ``m_col``
     - out
     - 3
     - window column c
   * - ``m_concentration``
     - out
     - 128
     - concentration code of window (p, c) in bits 8p+7:8p
   * - ``m_width``
     - out
     - 128
     - width code, same layout
   * - ``m_had_fraction``
     - out
     - 128
     - hadronic fraction code, same layout
   * - ``m_strip_sat``
     - out
     - 16
     - window p has a strip of 255 in its 2x2 core
   * - ``m_link_error``
     - out
     - 16
     - window p has a core position with ``s_strip_link_error`` set
   * - ``m_zeroed``
     - out
     - 10
     - ``s_zeroed`` of the crossing, held for its eight columns

Schedule
~~~~~~~~

Cycles are counted from the image cycle ``I = R + 18``. Window column c uses
core columns c and c + 1 of both images.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - work
   * - I + c
     - Core columns c and c + 1 of the strips and of the em and hadronic
       towers are selected into the column register (column 0 straight from
       the held images).
   * - I + c + 1
     - s(k) of every window (128 adds of two 8-bit strips), C and H as sums
       of four towers, strip saturation and strip link errors ORed over the
       four core positions.
   * - I + c + 2
     - Neighbor sums s(k - 1) + s(k + 1) and the 28 comparisons of s(k) and
       of the neighbor sums, which leave the candidates for k* after the
       first two rules of the interface specification. E3 from the
       candidates, which all share s(k) and the neighbor sum. E8, M1 and M2,
       C + H and the test C = 0.
   * - I + c + 3
     - The 13 tie terms (a + b) E8 against 2 M1, one for each value of
       a + b, and k* among the candidates by the last two rules. The tests
       E8 = 0, E3 = E8 and C + H = 0.
   * - I + c + 4
     - W for k* and the width limit W >= 4 E8.
   * - I + c + 5 to I + c + 8
     - Restoring division of the three quotients of the 16 windows, two
       quotient bits a stage.
   * - I + c + 9
     - The codes, with the limits applied, are on the outputs with
       ``m_valid`` and ``m_col`` (R + 27 + c).

The images are read in cycles I to I + 7 only, so they are free to change
from I + 10 as the pile-up unit requires. A new image can arrive every ten
cycles and the unit runs back to back. W is formed as ``M2 - 2 k* M1 + k*^2 E8``
from the moments ``M1 = sum k s(k)`` and ``M2 = sum k^2 s(k)``, which avoids
an adder tree per candidate k*. The stage split of cycles I + c + 1 to
I + c + 8 may change at timing closure, but the outputs stay in R + 27 + c,
because the decision engine's stage 3 takes them in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - value
     - bits
     - range
   * - s(k)
     - 9
     - 0 to 510
   * - E8
     - 12
     - 0 to 4 080
   * - E3
     - 11
     - 0 to 1 530
   * - M1, M2
     - 14, 17
     - 0 to 14 280, 0 to 71 400
   * - W
     - 17
     - 0 to 71 400
   * - C, H
     - 12
     - 0 to 4 092
   * - C + H
     - 13
     - 0 to 8 184

Division
~~~~~~~~

Every quotient is computed only where its limit test has not already given
the code, so each fits in eight bits and needs exactly eight steps:

- concentration: when E8 = 0 or E3 = E8 the code is 255, otherwise
  floor(256 E3 / E8), which is below 256 because E3 < E8;
- width: when E8 = 0 the code is 0, when W is at least 4 E8 it is 255,
  otherwise floor(64 W / E8), below 256;
- hadronic fraction: when C + H = 0 the code is 0, when C = 0 it is 255,
  otherwise floor(256 H / (C + H)), below 256 because H < C + H.

A step compares the partial remainder with the divisor, subtracts when it is
not smaller, and shifts in the next quotient bit. Two steps a stage are one
14-bit compare and select behind another, and eight quotient bits take four
stages. The width starts from floor(W / 4) as the partial remainder and
shifts in the two low bits of W in its first two steps, so its remainder is
no wider than E8. There is no divide operator. The three divisions of the 16
windows are 48 dividers of eight steps each.

Reset and errors
~~~~~~~~~~~~~~~~

Reset clears the column sweep and the valid tags. Data registers are not
reset, because a valid column never reads a register that was not written
for it. An image that comes less than ten cycles after the previous one
restarts the sweep, and the checker flags it.

Verification
~~~~~~~~~~~~

The unit bench ``dv/unit/shape`` drives strip and tower images and compares
every output of every column, and its cycle, with a model that forms s(k),
k*, E3, W, C and H window by window from the interface specification and
divides with integer arithmetic. Images include the two tie profiles
0,0,0,100,100,10,0,0 and its mirror (equal codes), plateaus of equal strips
with every neighbor pattern, s(0) = s(7) = 510, widths at and around the
limit W = 4 E8 (4 E8 - 1, 4 E8, 4 E8 + 1), E3 = E8 and E3 = E8 - 1, empty
strips, C = 0 with H above 0, C + H = 0, strips of 254 and 255 in every core
position, and random images. The bound checker asserts the column schedule,
the image spacing and that each code takes its limit value in its limit
cases (the reverse does not hold: a quotient can reach 255 by itself).
