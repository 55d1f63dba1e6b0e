..
   ===========================================================================
   unit_servo.rst : servo demodulator, bit-exact algorithm
   ===========================================================================

==============================
Servo demodulator (flw_servo)
==============================

1. Design
=========

flw_servo reads the raw ADC samples while the servo gate is high and reports
one result per servo wedge. A single-bin DFT at the servo tone (8 ADC samples
per period) runs on every ADC word. Over the preamble it gives the phase of the
tone, and from that phase the unit chooses which of the two samples of each
servo bit is used for decisions. The sign of the chosen sample gives the bit
stream, in which the address mark is searched with a Hamming-distance
threshold. The mark fixes the position of every later field. The Gray-coded
track and wedge numbers are decoded from Manchester pairs at a sample phase
that follows the transition in the middle of each pair, so that a frequency
offset does not carry the decisions to the bit edges. The same DFT measures the
four bursts over fixed windows. A shared CORDIC stage turns each burst into a
magnitude, and an iterative shift-subtract divider forms the position error.

The unit has no handshake. It processes at most one wedge at a time, and a new
wedge can start once the previous result has been reported.

2. Ports
========

The ports are listed below.

================ ===== ========================== ===============================================
Port             Dir   Type                       Description
================ ===== ========================== ===============================================
``i_clk``        in    logic                      clock
``i_rst_n``      in    logic                      synchronous reset, active low
``i_servo_gate`` in    logic                      servo gate
``i_adc``        in    [LANES][ADC_W]             ADC samples, two's complement, lane 0 earliest
``i_cfg``        in    [31:0]                     ``SERVO_CFG`` register
``o_valid``      out   logic                      result of one wedge, one cycle
``o_result``     out   ``servo_result_t``         result fields, held until the next ``o_valid``
================ ===== ========================== ===============================================

Both outputs are driven from flops. ``o_result`` is zero after reset.

3. Configuration
================

``SERVO_CFG`` has the fields below. Its reset value is ``0x0000_0002``.

=========== ============ ======= ===============================================
Bits        Field        Reset   Description
=========== ============ ======= ===============================================
2:0         AM_TOL       2       largest accepted address-mark distance, in bits
31:3        reserved     0       read as written, no effect
=========== ============ ======= ===============================================

Every 16-bit window of the preamble and of the preamble followed by part of
the mark differs from the mark in at least five bits, so an ``AM_TOL`` of 5
or more can match inside the preamble.

4. Wedge timing
===============

4.1 Words and samples
---------------------

A wedge starts in the first cycle in which ``i_servo_gate`` is high after a
cycle in which it was low. The ADC word on ``i_adc`` in that cycle is word 0,
the word of the following cycle is word 1, and so on. Sample ``n`` of the
wedge is lane ``n mod 8`` of word ``floor(n / 8)``, so samples 0 to 7 are word
0, lane 0 to 7.

A gate rise is taken only while the unit is idle, which is from reset until the
first rise and from the cycle in which ``o_valid`` is high until the next rise.
A rise while a wedge is in process is ignored. After reset the gate counts as
high, so a gate that is high at the first edge after reset is ignored until it
falls, whatever it was during reset.

The format places the preamble at most 16 servo bits (32 samples) after sample
0, so words 5 to 12 hold only preamble samples for every allowed position.

4.2 Gate fall
-------------

Before the address mark is found, a word that is sampled with the gate low
ends the search, and the wedge is reported with ``am_missed`` (section 11.2). The
gate is not looked at after the mark is found, because the mark fixes every
later window. The bursts are then measured on the samples at their positions
whatever the gate does, and the controller must keep the gate high to the end
of burst D as the format requires.

5. Tone DFT
===========

The DFT of a word uses the integer weights below, which are
``round(256 cos(2 pi l / 8))`` and ``round(256 sin(2 pi l / 8))`` for lane
``l``.

===== ======= =======
Lane  ``C``   ``S``
===== ======= =======
0      256       0
1      181     181
2        0     256
3     -181     181
4     -256       0
5     -181    -181
6        0    -256
7      181    -181
===== ======= =======

For a word with samples ``s[l]`` and a lane mask ``k[l]`` (1 keeps the lane, 0
sets its sample to zero) the word's terms are

.. math::

   R = \sum_{l=0}^{7} k[l] \, s[l] \, C[l], \qquad
   I = \sum_{l=0}^{7} k[l] \, s[l] \, S[l].

Both fit in 17 bits signed. Sums of ``R`` and ``I`` over several words are
kept in 20-bit signed accumulators, which cannot overflow over the eight
preamble words or the seven burst words. All arithmetic here is exact.

6. Bit phase
============

The preamble sums are ``RP`` and ``IP``, the sums of ``R`` and ``I`` over words
5 to 12 with every lane kept. With ``lo = min(|RP|, |IP|)`` and
``hi = max(|RP|, |IP|)``, the sample parity is

* ``p = 1`` when ``128 lo < 53 hi``,
* ``p = 0`` otherwise (also when both sums are zero).

The comparison is exact in integers. It is true when the tone phase lies
within 22.5 degrees (``53/128`` approximates ``tan(22.5)``) of a multiple of 90
degrees, which is where the centres of the servo bits fall nearer the odd
samples. From here on, *stream bit* ``j`` is taken from sample ``2j + p``, so
word ``u`` carries stream bits ``4u`` to ``4u + 3`` in lanes ``p``, ``p + 2``,
``p + 4`` and ``p + 6``. The chosen sample of stream bit ``j`` is written
``v[j]`` and its decision is ``d[j] = 1`` when ``v[j] >= 0`` and 0 otherwise.

The parity is chosen once per wedge. The address mark (section 7) and the
burst windows (section 9.1) use it throughout, and the Manchester pairs start
from it (section 8). Over the preamble the chosen sample lies up to half a
sample from the bit centre, and a frequency offset ``f`` moves the bit centres
by a further ``2f`` samples per servo bit. At 0.2% that adds up to 0.24 samples
by the last mark bit and 0.45 samples by the last wedge-number bit.

7. Address mark
===============

The mark ``E2B4`` is ``M[15] .. M[0]``, most significant bit first. The window
ending at stream bit ``e`` has the distance

.. math::

   \mathrm{dist}(e) = \sum_{i=0}^{15} \left( d[e - 15 + i] \oplus M[15 - i] \right).

The search checks the windows whose last stream bit lies in words 18 to 24,
that is ``e`` from 72 to 99, in increasing order of ``e``. The first window
with ``dist(e) <= AM_TOL`` is the mark, and ``E = e`` is its last stream bit.
The search ends without a mark after word 24 or at the first word before that
which is sampled with the gate low, whichever comes first. A window ending in a
word sampled with the gate high is still checked when the gate is low in a
later word. Words 18 to 24 cover every mark position the format allows.

A gate that rises after the preamble has begun still gives the mark at its
position while the preamble starts at most 15 samples (7.5 servo bits) before
sample 0, at any bit phase and a frequency offset up to 0.2%, because the last
mark sample then lies in word 18 and words 5 to 12 still hold only preamble
samples. A later gate can move that sample into word 17, outside the search,
and the wedge is then missed or, with an ``AM_TOL`` of 1 or more, matched on a
window that ends in the track number.

The last sample of the mark is ``m = 2E + p``.

At a frequency offset of 0.2% the last mark bits can be decided on samples up
to 0.74 samples from their centres, so at low SNR a mark is found more reliably
with the reset ``AM_TOL`` of 2 than with 0.

8. Track and wedge numbers
==========================

8.1 Pair phase
--------------

Manchester pair ``i`` (``i`` from 0 to 23) holds stream bits ``E + 1 + 2i``
and ``E + 2 + 2i``, whose chosen samples are ``n = m + 2 + 4i`` and ``n + 2``.
Each pair is read at a phase of -1, 0 or +1 samples from them. Pair 0 is
entered with phase 0, and every later pair with the phase of the pair before
it.

A pair entered with phase ``h`` takes the samples ``a = x[n + h]``,
``c = x[n + h + 1]`` and ``b = x[n + h + 2]``, where ``x[k]`` is sample ``k``
of the wedge, and forms ``D = a - b``. The two bits of a pair always differ, so
``c`` lies on the transition between them. Its zero crossing is more than half a
sample after ``c`` when ``c`` and ``c + b`` have the sign of ``D``, and more
than half a sample before ``c`` when ``c`` and ``a + c`` have the opposite sign.
The phase of the pair is

* ``h + 1`` when ``D``, ``c`` and ``c + b`` are all nonzero, ``c`` and
  ``c + b`` have the sign of ``D``, and ``h < 1``,
* ``h - 1`` when ``D``, ``c`` and ``a + c`` are all nonzero, ``c`` and
  ``a + c`` have the sign opposite to ``D``, and ``h > -1``,
* ``h`` otherwise.

With ``k`` the phase of the pair, Manchester bit ``i`` is 1 when
``x[n + k] > x[n + k + 2]`` and 0 otherwise (equal samples give 0).

The phase keeps the samples of every pair within about half a sample of the bit
centres while those stay within 1.5 samples of ``n``. At 0.2% the preamble
choice and the drift of section 6 together reach 0.95 samples, so one step
follows the drift of a whole wedge.

8.2 Numbers
-----------

Manchester bits 0 to 15 are the Gray-coded track number ``g``, most significant
bit first, and bits 16 to 23 the Gray-coded wedge number ``w``, most
significant bit first. Both are converted to binary as ``t[15] = g[15]`` and
``t[i] = t[i + 1] XOR g[i]`` for ``i`` from 14 down to 0, and ``u[7] = w[7]``
and ``u[i] = u[i + 1] XOR w[i]`` for ``i`` from 6 down to 0.
``o_result.track`` is ``t`` and ``o_result.wedge`` is ``u`` in bits 7:0 with
bits 15:8 zero.

The two numbers have no check bits, and the unit reports whatever the
Manchester decisions give, so a bit decided wrongly at low SNR reaches
``o_result`` without a flag. The controller must accept a number only when it
agrees with the wedges before it, as the Interface specification requires in
its section on servo field checks.

9. Bursts
=========

9.1 Windows
-----------

Each burst has 32 tone bits followed by 8 zero bits, so burst ``b`` (0 to 3
for A to D) starts at stream bit ``E + 57 + 40b``. It is measured over the 48
samples from sample ``m + 121 + 80b`` to ``m + 168 + 80b``. These are the
middle 24 servo bits of the burst (its bits 4 to 27), starting one sample
before the chosen sample of burst bit 4. The window starts at lane ``L = (m + 1) mod 8`` of word
``W_b = floor((m + 121 + 80b) / 8)`` and spans words ``W_b`` to ``W_b + 6``.
The first word keeps lanes ``L`` to 7, the five middle words keep every lane
and the last word keeps lanes 0 to ``L - 1``, which is none when ``L = 0``.
All four windows start at the same lane, so the weights keep the same phase
reference for every burst.

The window sums ``RB[b]`` and ``IB[b]`` are the sums of ``R`` and ``I`` over
words ``W_b`` to ``W_b + 6`` with these masks.

9.2 Magnitude
-------------

The magnitude is found by CORDIC vectoring in 22-bit signed arithmetic.
Starting from ``x = |RB[b]|`` and ``y = |IB[b]|``, eight steps ``i = 0`` to 7
are applied in order:

* when ``y >= 0``, ``x' = x + (y >>> i)`` and ``y' = y - (x >>> i)``,
* when ``y < 0``, ``x' = x - (y >>> i)`` and ``y' = y + (x >>> i)``,

where ``>>>`` is an arithmetic shift right (floor) and both updates use the
values before the step. The burst amplitude is ``floor(x / 16)`` after the
eighth step, 16 bits unsigned. No saturation is needed, because ``x`` stays
below ``2^20``.

The amplitude is close to ``1.64674 * 256 / 16 * |X| = 26.348 |X|``, where
``|X|`` is the magnitude of the DFT over the window with unit weights. The
residual angle after eight steps is below 0.0079 rad, which leaves a relative
error under 3.1e-5 besides the truncations. The CORDIC gain is not removed,
because it cancels in the position error.
``o_result.burst[b]`` holds burst ``b``, so ``burst[0]`` is A.

10. Position error
==================

With the amplitudes ``A = burst[0]`` and ``B = burst[1]`` as reported, the
position error is

.. math::

   q = \min\left(32767, \left\lfloor \frac{|A - B| \cdot 2^{15}}{A + B}
       \right\rfloor\right), \qquad
   \mathrm{pes} = \begin{cases} q & A \ge B \\ -q & A < B \end{cases}

and ``pes = 0`` when ``A + B = 0``. ``o_result.pes`` is ``pes`` as 16-bit
two's complement with 15 fractional bits, so its range is -32767 to 32767.
The divider is a restoring divider with one quotient bit per cycle over 16
cycles, and its result equals the floor above exactly.

11. Results and timing
======================

11.1 Normal wedge
-----------------

When a mark is found, ``o_valid`` is high for one cycle and ``o_result`` holds
the track, the wedge, the four bursts and the position error, with
``am_missed`` low. With ``W_3`` the first word of the window of burst D
(section 9.1), ``o_valid`` is high in cycle ``W_3 + LATENCY_BURST`` counted in
the word numbering of section 4.1. The unit's pipeline fixes both latencies,
so they do not depend on the data.

11.2 Missed mark
----------------

When the search ends without a mark, ``o_valid`` is high for one cycle and
``o_result`` has ``am_missed`` high and every other field zero. When no gate
fall intervenes, this is cycle ``24 + LATENCY_MISS`` (cycle 28). When the gate
is first sampled low in word ``u`` before the mark is found, it is cycle
``u + LATENCY_MISS``.

The latencies are listed below.

================== ======= ===================================================
Name               Cycles  From
================== ======= ===================================================
``LATENCY_BURST``  20      first word of burst D's window
``LATENCY_MISS``   4       last searched word, or the first word with gate low
================== ======= ===================================================

11.3 Reset
----------

A reset in mid-wedge abandons the wedge without a result. ``o_valid`` is low
and ``o_result`` is zero in the cycle after reset is asserted.

12. Verification
================

The unit testbench (``make test-servo_unit``) writes wedges through a
behavioral channel: an erf transition response at PW50/T of 1.0 at the servo
bit rate, white Gaussian noise up to 1.5 LSB RMS on a data-field level of
18 LSB, a frequency offset between the written bits and the samples, rounding
and clipping to 6 bits. In most wedges the preamble starts at a random real
position from 0 to 32 samples after sample 0. The head offset, track and wedge
numbers are random. Half of the wedges are read at an offset of exactly +0.2%
or -0.2% and the rest at a random offset within that range. The drift wedges
are read at 0.2% with 1.5 LSB of noise and ``AM_TOL`` of 2, with the bit
centres placed at the middle of the preamble words just inside the parity
boundary on the side the offset moves them to, so that their last pairs need a
phase step. The mark threshold episodes are read without an offset.

Some wedges are read with a late gate, which rises after the preamble has
begun. The format never places the preamble there, but the search of section 7
starts early enough to find these marks. In some of them the preamble starts up
to about 7 samples before sample 0 and the mark ends in word 19. In the others
it starts 7.5 to 14.2 samples before, and the mark ends in word 18, the first
searched word. Such a word-18 wedge is given the parity opposite to that of the
wedge before it when that wedge had a mark, and a random parity otherwise. Its
last mark bit is centred 0.1 to 0.2 samples from its chosen sample, on the side
away from the sample that the other parity takes for the same stream bit, so
that the window ending at the mark, read at the other parity, takes its
decisions on the neighbouring bits. A fixed part of the sequence places eight
of them after in-format wedges and after other late wedges, and the random part
adds more.

The testbench keeps its own model of this section and computes every result
from the samples it drives: the parity, the mark search, the pair phases, the
Gray decoding, the burst sums, the CORDIC, the quotient and the ``o_valid``
cycle. The checks are listed below.

======================= ==========================================================
Result                  Check
======================= ==========================================================
every field, cycle      equal to the model, exactly
track, wedge            the model's numbers equal to the written ones
``am_missed``           set exactly for a corrupted mark, an early gate fall and an
                        erased wedge, with every other field zero
last mark sample        the model's ``m`` within one sample of the centre of the
                        last mark bit
bursts                  the model's bursts within 1 % plus 200 LSB of 26.348 times
                        the testbench's floating-point DFT magnitude over the
                        model's window
pes, against the DFT    the model's pes within 0.005 of ``(A - B) / (A + B)`` of
                        the testbench's DFT
reset                   a reset in mid-wedge gives no result, a gate high at the
                        first edge after reset gives none, also when it was low
                        in reset and is held 150 to 400 cycles, and a rise after
                        a first edge that saw the gate low gives a normal result
pair phase              at least one wedge of the run needs a phase step
parity change           at least 8 wedges of the run have their mark in word 18
                        and the parity opposite to that of the wedge before,
                        which had a mark
======================= ==========================================================

A mark with ``AM_TOL`` errors must be found and one with at least three more
must be missed. The testbench confirms both against its own search on the
written bits.
