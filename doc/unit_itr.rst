==============================
Timing recovery (flw_itr)
==============================

1. Design
=========

flw_itr turns the asynchronous front-end samples (1.143 to 2.0 samples per
bit) into baud-rate samples. A phase accumulator places the outputs of each
cycle on the sample grid, a 14-tap quartic Farrow interpolator computes them,
and a gearbox packs them into words of eight with a valid flag. Between four
and eight outputs fall in one cycle.

Timing is acquired feed-forward on the preamble. A single-bin DFT at the
preamble tone (one quarter of the bit rate) is taken on the front-end samples
as they arrive, over two windows of 32 bits whose starts are 64 bits apart.
The interpolator works on the same samples delayed by ``SAMPLE_DELAY`` = 16
cycles, so the phase of the second window loads the accumulator (zero-phase
start), and the phase difference of the two windows corrects the frequency,
before the end of the preamble reaches the interpolator. Two more windows
cover the rest of the preamble and a fifth lies on the tone between SM1 and
SM2. After SM1 a least-squares line through the phases of all five windows
refines the frequency and phase, because the frequency error left by the load
is what makes the loop slip.
After acquisition a Mueller-Muller detector drives a proportional-integral
loop. It works on a short path of its own: the interpolator's outputs are
taken before the gearbox, pass a three-tap pre-filter toward a symmetric
response and are sliced on their sign, so that the detector's S-curve is
centred on the lock point and the loop's delay is 12 cycles. Its gains are
scaled by the zone's samples per bit, so the loop's bandwidth and damping in
bits are the same in every zone. The phase steps that the loop has written but
that have not yet reached the detector are taken off its error, and the gains
drop to a second gear after a register number of outputs. In a hold the
accumulator runs free at the last frequency.

A sample on ``i_sample`` at edge t leaves on ``o_word`` after edge t +
``ITR_LATENCY`` at the earliest, with ``ITR_LATENCY`` = 22 exported by
``flw_itr_pkg``. The top level derives the delay of the sync unit's capture
side from it.

2. Ports
========

The ports are listed below.

================= ===== ============================ =========================================
Port              Dir   Type                         Description
================= ===== ============================ =========================================
``i_clk``         in    logic                        clock
``i_rst_n``       in    logic                        synchronous reset, active low
``i_sample``      in    [LANES][FE_W]                front-end samples, lane 0 earliest
``i_valid``       in    logic                        front-end samples valid
``i_freq``        in    [23:0]                       ``ZONE_FREQ`` of the active zone, Q2.22
``i_mode``        in    ``read_mode_e``              read-path mode from flw_sync
``i_hold``        in    logic                        hold from flw_sync (wedge or TA)
``i_cont``        in    logic                        continuation flag from flw_sync, with ``i_mode``
``i_cfg``         in    ``itr_cfg_t``                ``ITR_CFG`` register
``i_taps``        in    ``itr_taps_t``               ``ITR_TAPS`` of the active zone
``i_error_clear`` in    logic                        clears the sticky error
``o_word``        out   ``itr_word_t``               baud-rate word toward flw_eq
``o_acq_done``    out   logic                        acquisition loaded
``o_error``       out   logic                        sticky timing error (sections 3, 5.1, 5.2, 6)
``o_error_event`` out   logic                        error found in the cycle before
================= ===== ============================ =========================================

3. Phase accumulator
====================

The accumulator, the interpolator and the tracking loop see ``i_sample``,
``i_valid``, ``i_mode`` and ``i_hold`` through a register delay line of
``SAMPLE_DELAY`` = 16 stages. In this section and in sections 4 and 6 the input
word sampled at edge t is the one on ``i_sample`` at edge t - 16, and the mode
and hold are delayed alike. Only the acquisition DFT of section 5 works on the
undelayed samples.

All phases are in ADC samples with 22 fraction bits. The accumulator holds the
position ``p`` of the next output relative to sample 0 of the current input
word. A register table ``T[k] = k * w + D`` for k = 0 to 8 is computed at each
edge from the frequency register ``w`` and the phase step ``D`` and is used at
the next edge. In reset and at the first edge after it, the table is formed
with w = 2.0 (the reset frequency of zone 0) and D = 0, because the frequency
input may still hold the value from before a reset of one edge. At each edge

.. math::

   q_k = p + T[k], \qquad n = \#\{k < 8 : q_k < 8\}, \qquad p \leftarrow q_n - 8

The n outputs of the cycle are placed at ``q_0`` to ``q_{n-1}``. Output k uses
the base sample ``m = floor(q_k)`` and the fraction ``mu = floor(256 frac(q_k))``
(8 bits). ``D`` is a one-cycle step and is zero at every edge where the loop does
not write it. ``p`` resets to zero and ``w`` to ``i_freq``. The positions
registered at edge t belong to the input word sampled at edge t-1, with the words
sampled at t-2 and t as its neighbours. Outputs count only when those three
words were valid. At the edge where the delayed mode enters ``MODE_GAIN_ACQ``
(the delayed entry edge), ``p`` is set to zero and the table is formed with
``w = i_freq`` and D = 0, so the first output of the following edge lies on
sample 0 of the word sampled at the delayed entry edge and the fragment's
outputs are placed at the zone frequency from the first, whatever ``w`` was
held before it.

The count invariant is checked in two ways. The accumulator flags an error when
``q_8 < 8`` (an output would be lost) or ``q_0 < -2`` (an output below the
interpolator window). The running count of placed outputs, modulo 256, is
compared after edge t+5 with eight times the words sent plus the gearbox fill,
where t is the edge that placed them. A sample on ``i_sample`` at edge t
therefore leaves on ``o_word`` after edge t+22 at the earliest, 16 cycles for
the delay line and 6 for the accumulator, interpolator and gearbox. Either error sets ``o_error`` until
``i_error_clear``, and a concurrent assertion fires on it.

4. Interpolator
===============

The interpolator is a 14-tap Farrow filter whose polynomial is quartic in the
centred fraction. Its sub-filters are formed once for every input sample
position, and the outputs of a cycle share them. Each output selects the five
sub-filter values of its base sample and evaluates the polynomial at its
fraction in four Horner steps.

4.1 Response
------------

The coefficients were designed by least squares over 0 to 0.4375 of the sample
rate (half the bit rate at 1.143 samples per bit), with two Lawson reweightings
toward equal ripple and with unit gain at DC held for every fraction. They are
rounded to units of 1/256 so that a constant input still passes at every
fraction. The table below gives the largest magnitude of the complex error over
the 256 fractions, before and after the rounding, as printed by
``make farrow-gen``.

=================== ================ ================
Frequency (fs)      Before rounding  After rounding
=================== ================ ================
0.10                0.004            0.006 (-43.9 dB)
0.20                0.023            0.019 (-34.4 dB)
0.30                0.026            0.020 (-34.0 dB)
0.35                0.033            0.032 (-29.8 dB)
0.40                0.027            0.028 (-31.1 dB)
0.4375              0.034            0.038 (-28.5 dB)
0 to 0.4375, RMS    0.015            0.016 (-36.2 dB)
=================== ================ ================

The fraction has 8 bits and is truncated from the phase (section 3). The
truncation delays every output by 1/512 sample on average, which the tracking
loop takes up, and leaves a position error within +-1/512 sample. That error is
at most 0.0054 of the amplitude at 0.4375 fs.

4.2 Arithmetic
--------------

The coefficient table ``C[j][i]`` (units of 1/256) is generated into the Farrow
package and is listed below. Row j multiplies the j-th power of the centred
fraction, and column i the sample ``x[m - 6 + i]``. Every row obeys
``C[j][13 - i] = (-1)^j C[j][i]``, row 0 sums to 256, and the other rows sum
to 0.

=== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====
j   i=0   1     2     3     4     5     6     7     8     9     10    11    12    13
=== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====
0   6     -8    11    -19   28    -52   162   162   -52   28    -19   11    -8    6
1   -1    1     -2    5     -11   34    -323  323   -34   11    -5    2     -1    1
2   -30   41    -55   90    -134  234   -146  -146  234   -134  90    -55   41    -30
3   3     -5    10    -20   46    -140  277   -277  140   -46   20    -10   5     -3
4   22    -30   39    -62   86    -101  46    46    -101  86    -62   39    -30   22
=== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====

Sample indices count from lane 0 of the input word that the positions belong
to (section 3), so index -1 is lane 7 of the word before it and index 8 is lane
0 of the word after it. The input samples ``x`` are 8-bit two's complement.
For every sample position s the five sub-filter values are

.. math::

   v_j(s) = \left\lfloor \left(\textstyle\sum_{i=0}^{13} C[j][i]\, x[s - 6 + i] + 16\right) / 32 \right\rfloor
   \quad (j = 0 \ldots 4,\ \text{units of } 1/8 \text{ LSB})

An output with base sample m and fraction ``mu`` takes ``v_j = v_j(m)`` and
``t = mu - 128`` (from -128 to 127) and forms

.. math::

   u_3 &= v_3 + \lfloor v_4\, t / 256 \rfloor \\
   u_2 &= v_2 + \lfloor u_3\, t / 256 \rfloor \\
   u_1 &= v_1 + \lfloor u_2\, t / 256 \rfloor \\
   y   &= v_0 + \lfloor u_1\, t / 256 \rfloor \\
   \mathit{out} &= \mathrm{sat}_8(\lfloor (y + 4) / 8 \rfloor)

All divisions are floors. The values ``v_j``, ``u_3``, ``u_2``, ``u_1`` and
``y`` lie within -5,900 to 5,900 for every input and fraction, so they are
held in 14 bits and need no saturation. ``sat_8`` clamps to -128 to 127.

The base samples m run from -2 to 7 (section 3). With 14 taps an output
therefore reads only the previous, current and next input words, and the
checks of section 3 stay as they are. A base sample outside that range occurs
only after the range error of section 3. The interpolator then takes
``s = (m + 2) mod 16``, uses the values of base sample ``s - 2`` when s is 9
or less and gives 0 otherwise.

4.3 Pipeline
------------

The stages are given below for the positions registered at edge t, which
belong to the input word sampled at edge t-1. The sub-filter values are formed
from the input words alone, so their stage runs beside the accumulator and adds
nothing to the delay of the timing loop. Each of the four stages after it takes
one Horner step, and the last one also rounds the output.

=========== ================================================================
Edge        Step
=========== ================================================================
t           ``v_j(s)`` of lanes 0 to 7 of the word sampled at t-1 registered,
            and those of lanes 6 and 7 of the word sampled at t-2 kept
t+1         values of each output's base sample selected, ``u_3`` registered
t+2         ``u_2`` registered
t+3         ``u_1`` registered
t+4         ``out`` registered
t+5         outputs appended in the gearbox, word registered
=========== ================================================================

The gearbox appends the outputs of each cycle in order behind the samples it
holds (at most seven). When eight or more are present the first eight leave as
one word with ``valid`` high, and the rest stay.

5. Acquisition
==============

5.1 Tone kernel
---------------

The reciprocal ``r = floor(2^42 / i_freq)`` (bits per sample, unsigned Q1.20)
is formed by a restoring divider that produces one quotient bit per cycle.
Reset loads the reciprocal of the ``FREQ_RESET`` parameter, which the top level
sets to the reset value of zone 0's ``ZONE_FREQ``, so an acquisition can start
at any edge after reset. A change of ``i_freq`` sampled at edge c restarts the
divider, and the kernel below uses the new ``r`` from edge c + 23 on and the
old one before. An acquisition whose entry edge lies between c and c + 22
therefore runs at least in part on the old ``r``, and it sets ``o_error``.
Values of ``i_freq`` below 1.0 are not supported.

The acquisition starts at the edge where the undelayed ``i_mode`` is
``MODE_GAIN_ACQ`` and was not in the previous cycle (the entry edge E). The
kernel phase ``kappa`` (bits, 10 integer and 20 fraction bits) of lane i of the
word sampled at edge E + c is

.. math::

   \kappa = 8 c\, r + i\, r

accumulated word by word. The accumulation stops once ``kappa`` of lane 0
reaches 512. Because the accumulator restarts ``p`` at the delayed entry edge
E + 16, output j of the interpolator after that edge lies on ``kappa = j``
(within the rounding of ``r``). Window 1 holds the samples with
``S <= floor(kappa) < S + N`` and window 2 those with
``S + P <= floor(kappa) < S + P + N``, where ``S = ACQ_SKIP``, the window
length ``N`` is 32 bits and the span ``P`` is 64 bits. Window 3 holds the
samples with ``S + 144 <= floor(kappa) < S + 164``, which lie on the tone
between SM1 and SM2 when the preamble starts between 8 bits before and 4 bits
after the entry edge. Window 4 holds the samples with
``S + 32 <= floor(kappa) < S + 64``, between windows 1 and 2, and window 5
those with ``S + 96 <= floor(kappa) < S + 116``, which end before the last
preamble bit for the same placement of the preamble. Samples are counted only between the entry edge and the
next ``MODE_IDLE``, and a sample of a word with ``i_valid`` low counts as zero.

When ``i_cont`` is high at the entry edge, the fragment is a continuation.
The mode before the entry edge does not decide it: a new sector that rises
while the read path holds for a split sector that the controller has left
comes after ``MODE_HOLD``, and it is acquired in full like any new sector. A
continuation's resync field holds only 64 bits and starts
within a few bits of ``kappa = 0``, so ``N`` is 16 bits and ``P`` is 32 bits
for that acquisition, and window 2 ends at bit 52 with ``S`` = 4, well before
the resync mark. A resync field has no gap tone, so windows 3, 4 and 5 are not
used.

The kernel index is ``k = floor((kappa mod 4) * 16 + 1/2) mod 64``, computed as
``kappa`` bits 21 to 15 plus one, shifted right by one. The weights are read from
the quarter-wave table ``T[m] = round(127 sin(m pi / 32))`` for m = 0 to 16
(generated into the Farrow package). With ``q = floor(k / 16)`` and
``m = k mod 16`` they are listed below.

=== ====================== ======================
q   real weight (cos)      imaginary weight (-sin)
=== ====================== ======================
0   ``T[16 - m]``          ``-T[m]``
1   ``-T[m]``              ``-T[16 - m]``
2   ``-T[16 - m]``         ``T[m]``
3   ``T[m]``               ``T[16 - m]``
=== ====================== ======================

Each window sums sample times weight into ``I`` and ``Q`` (22 bits, exact), and
the CORDIC takes ``floor(I / 256)`` and ``floor(Q / 256)`` (14 bits). Window 3
shares the CORDIC of window 1, and windows 4 and 5 share a third CORDIC. The
phases ``e_4`` and ``e_5`` are held from their CORDIC results until the next
entry edge.

5.2 Phase and load
------------------

The phase of a window is found by a vectoring CORDIC. The vector is first turned
by a multiple of 90 degrees into ``x > 0, y >= 0``:

================================= ===================
Condition                         (x, y)
================================= ===================
``I > 0`` and ``Q >= 0``          (I, Q)
``I <= 0`` and ``Q > 0``          (Q, -I)
``I < 0`` and ``Q <= 0``          (-I, -Q)
otherwise                         (-Q, I)
================================= ===================

Then x and y are multiplied by 4 and z starts at 0. For i = 0 to 8, if
``y >= 0`` then ``x, y, z <- x + (y >> i), y - (x >> i), z + A[i]``, otherwise
``x, y, z <- x - (y >> i), y + (x >> i), z - A[i]``, with arithmetic shifts and
``A = 2048 1209 639 324 163 81 41 20 10``. The angle z is in units of
1/4,096 bit (90 degrees is one bit). The timing error of the window is
``e = clamp(floor((z - 2048 + 8) / 16), -128, 127)`` in units of 1/256 bit.
A positive ``e`` means the outputs fall after the bit centres.

The fold leaves ``y >= 0``, so micro-rotation 0 always takes the first branch.
Its results are multiples of 4, so micro-rotation 1 drops no bit either, and
both are taken as sums of multiples of the folded inputs when the CORDIC is
loaded. Micro-rotations 2 to 7 follow two to a cycle, each with its own fixed
shift, and micro-rotation 8 only chooses between the two angles it can give.
For every pair of 14-bit inputs, y before micro-rotations 2 to 8 lies within
16, 15, 14, 14, 13, 12 and 11 bits (two's complement) and x is never negative
and below 2^17, so each difference is formed only in the width of its result.

The pipeline from a word to the load is given below for the word sampled at
edge t that holds the last sample of window 2 (the word in which
``floor(kappa)`` of the next word's lane 0 reaches ``S + P + N``). Window 1 runs
through the same stages. Step 1 is taken at t + 10, or at E + 18 when that is
later, so that the count ``J`` below starts from the restarted accumulator.
This delays only continuations at the fastest zones, whose short windows end
by edge E + 7.

=========== ==========================================================
Edge        Step
=========== ==========================================================
t           lane ``kappa``, window and index registered
t+1         kernel weights registered
t+2         products registered (8 x 8 bits)
t+3         sums of lanes 0 to 3 and 4 to 7 of each window registered
t+4         lane sums of each window registered
t+5         window sums complete
t+6         CORDIC loaded after micro-rotations 0 and 1
t+7         micro-rotations 2 and 3
t+8         micro-rotations 4 and 5
t+9         micro-rotations 6 to 8, angle registered
t+10        ``e_2``, ``d`` and ``M`` registered (step 1, at E+18 at the earliest)
t+11        ``f`` registered (step 2)
t+12        ``w`` and ``D`` written, ``o_acq_done`` rises (step 3)
=========== ==========================================================

#. At step 1 the unit takes ``e_2``, the drift ``d = wrap_8(e_2 - e_1)`` and
   ``M = clamp(J + 5 n - S - P - N / 2, -128, 127)``, where ``J`` is the number of
   outputs placed from the edge after the delayed entry edge up to two edges
   before step 1, and ``n`` the count placed at the edge before step 1.
   ``wrap_8`` keeps the low eight bits as a signed value. ``M`` is the index of
   the first output placed with the new values, counted from the middle of
   window 2, so it is negative when the load lands before that middle.
#. At step 2 the phase ``f = wrap_8(e_2 + floor(d M / P) - O)`` is formed,
   where ``O`` is ``LOAD_OFFSET`` of ``ITR_TAPS[z]`` of the active zone
   (section 7), sampled at step 2.
#. At step 3 ``w <- w - (256 / P) d w_8`` (clamped as in tracking) and
   ``D = -256 f w_8`` are written, with ``w_8 = w[23:16]``, and ``o_acq_done``
   rises. The first output placed with them is placed two edges later.

Windows 3, 4 and 5 run through the same pipeline, and their phases refine the
frequency and phase of a preamble acquisition in four more steps. Step R1 is
the edge t + 10 for the word that holds the last sample of window 3 (the word
in which ``floor(kappa)`` of the next word's lane 0 reaches ``S + 164``).
Windows 4 and 5 end at least 48 bits earlier, so ``e_4`` and ``e_5`` are held by
then.

#. At step R1 the unit takes the residuals of windows 3, 4 and 5 against the
   line of windows 1 and 2 through ``e_2``, and ``M`` as in step 1 but with
   ``J + 6 n`` in place of ``J + 5 n``. The middles of windows 3, 4 and 5 lie
   74, -32 and 26 bits from that of window 2.

   .. math::

      r_3 &= \mathrm{wrap}_8(e_3 - e_2 - \lfloor 74 d / 64 \rfloor) \\
      r_4 &= \mathrm{wrap}_8(e_4 - e_2 - \lfloor -32 d / 64 \rfloor) \\
      r_5 &= \mathrm{wrap}_8(e_5 - e_2 - \lfloor 26 d / 64 \rfloor)

#. At step R2 the products ``p_i = r_i M`` and ``u_i = r_i w_8`` (i = 3, 4, 5,
   8 x 8 bits, with ``w_8`` of this edge) and the intercept
   ``h = floor((12 r_3 + 14 r_4 + 11 r_5) / 64)`` are registered.
#. At step R3 the phase step and the frequency step are registered.

   .. math::

      g &= \mathrm{wrap}_8\left(h + \lfloor (48 p_3 - 23 p_4 + 20 p_5) / 8192 \rfloor\right) \\
      F &= \lfloor (48 u_3 - 23 u_4 + 20 u_5) / 32 \rfloor

#. At step R4 ``w <- w - F`` (clamped as in tracking) and ``D = -256 g w_8``
   (``w_8`` of this edge) are written. A tracking update due at this edge is
   dropped. The first output placed with them is placed two edges later.

The residuals of windows 1 and 2 against their own line are zero, so the
weights above are those of the least-squares line through the five phases,
with each window weighted by its length. The slope weights ``-23``, ``20`` and
``48`` are in units of 1/8,192 per bit, and ``h`` is the line's offset from
``e_2`` at the middle of window 2 (weights in units of 1/64). Against windows 1
and 2 alone, the line cuts the variance of the slope by a factor of about 4.2.
A fit over every tone bit that can lie in a window whatever the placement of
the preamble (S to S + 116, and window 3) would cut it by 4.4, so the five
windows come within 2% of the RMS error that the preamble and the gap tone
allow with this kernel. Section 8.2 gives the measured RMS error.

A continuation keeps the loop frequency held across the wedge, because its
short windows would estimate the frequency far less well than the loop has
tracked it. Its step 3 writes ``w`` with the value that ``w`` had at the
delayed entry edge, clamped as in tracking, instead of the correction above.
Its ``d`` still enters ``f``, because the accumulator runs at ``i_freq``
from the delayed entry edge up to the load. It takes no steps R1 to R4.

Step 3 must come after the delayed entry edge E + 16. It comes at least 20
cycles after E for ``i_freq`` of 1.0 and above, because step 1 is taken at
E + 18 at the earliest. With P = 64 the drift ``d``
is unambiguous for frequency offsets up to 1/128 (0.78%). A larger offset
aliases, and the loop then cannot pull in (section 6).
Because the load acts on the delayed samples, it lands at the interpolator
about ``(16 - 12) * 8 / w`` bits before the end of window 2. ``o_acq_done``
falls at the delayed entry edge and in delayed ``MODE_IDLE``.

An offset beyond the 0.78% of the span is reported at step 1 of a preamble
acquisition. The span is split at window 4 into two halves of 32 bits, whose
drifts ``a = wrap_8(e_4 - e_1)`` and ``b = wrap_8(e_2 - e_4)`` are each
unambiguous up to 1/64 (1.56%). Their sum, formed without wrap, is then the
drift over the span before it wraps, and when ``a + b`` lies outside -128 to
127 the drift ``d`` has aliased and ``o_error`` is set. The check covers
offsets from 0.78% to about 2.3%, beyond which the halves alias too. The
tracking clamp of section 6.3 cannot be relied on for such an offset, because
the short path's detector is centred: over a phase that slips through every bit
its mean output is close to zero, so the loop does not walk ``w`` to the clamp.
Window 4 ends 32 bits before window 2 and its CORDIC runs beside that of window
2, so ``e_4`` is held by step 1. A continuation has no window 4 and is not
checked.

``o_error_event`` is high in the cycle after every cycle in which one of the
errors of sections 3, 5.1, 5.2 and 6 is found, whether or not ``o_error`` is
already set. It lets the sync unit flag every sector that meets an error, while
``o_error`` stays set until ``i_error_clear``.

6. Tracking
===========

6.1 Short path
--------------

After the load the loop is driven by a Mueller-Muller detector on a short
path of its own, beside the equalizer. It takes the interpolator's outputs
before the gearbox, filters them toward a response that is symmetric about
the lock point, slices them and forms the detector output once per cycle. The
equalizer's target (1, ``g1``, ``g2``) is causal, and a detector matched to it
meets its post-cursor on one side of the lock point only, which made the
S-curve of release 1.0 lopsided. With a symmetric response, sign decisions and
products taken in both orders, the mean detector output is odd about the lock
point, so the hold ranges on early and late outputs match without an offset
(section 6.5 gives how close the plant comes).
The path never reads the equalizer, so the adaptation of its taps does not
move the lock point.

Tracking runs while the delayed mode is ``MODE_TIMING_ACQ``,
``MODE_SYNC_SEARCH`` or ``MODE_DATA``, the delayed hold is low, and
``o_acq_done`` is high and rose at least ``TRACK_SETTLE`` = 12 edges earlier,
so the first tracking update can be written at the 13th edge after the rise.
The wait lets the outputs that were placed before the load pass the detector.

6.2 Pre-filter, slicer and detector
-----------------------------------

The outputs of each cycle (lanes 0 to n - 1 of section 4.3, with n the count
of the cycle, zero when the three input words were not all valid) are taken
as one stream ``x_j`` in the order of placement. Lanes n to 7 are ignored,
and a cycle with n = 0 leaves the path's state as it is. The stream is
filtered with the taps ``c_0``, ``c_1`` and ``c_2`` of ``ITR_TAPS[z]`` of the
active zone (signed Q1.6, section 7) and sliced on the sign of the result.

.. math::

   f_j &= \left\lfloor \left(c_0 x_j + c_1 x_{j-1} + c_2 x_{j-2}\right) / 32 \right\rfloor \\
   a_j &= \begin{cases} +1 & f_j \ge 0 \\ -1 & f_j < 0 \end{cases} \\
   Z &= \sum_{j} \left(a_{j-1} f_j - a_j f_{j-1} + \mathtt{DETECTOR\_OFFSET}\right)

The sum of ``Z`` runs over the n outputs of the cycle. The sum inside ``f_j`` is
exact in 18 bits, and ``f_j`` lies within -1,524 to 1,536 (12 bits, units of
1/2 LSB of the interpolator output). ``x_{j-1}``, ``x_{j-2}``, ``f_{j-1}`` and
``a_{j-1}`` of the first outputs of a cycle are those of the last outputs of
the latest cycle with n > 0, and they are zero (``a`` = +1) after reset. A lane
term lies within -1,664 to 1,663 (12 bits), because the two products of a term
never add with the same sign, and ``Z`` within -13,312 to 13,304 (held in 16
bits). ``DETECTOR_OFFSET`` is a signed trim of ``ITR_CFG``, added once for
every output, with a reset value of 0. ``Z`` is positive when the outputs are
early and negative when they are late.

``Z`` is a timing error in bits, while the accumulator works in samples, so it
is scaled by ``b = freq[23:16]``, the zone's samples per bit in Q2.6
(``freq`` as in section 6.3). Because
a cycle holds about ``8 / b`` outputs, the product ``Z b`` and the gains below
correct the same share of the phase error per bit in every zone.

6.3 Loop filter
---------------

The stages are given below for the positions registered at edge t, whose
outputs the interpolator registers at t + 4 (section 4.3). Let W = t + 10.

=========== ==================================================================
Edge        Step
=========== ==================================================================
t + 5       ``f`` of lanes 0 to 7 registered, with ``x`` of the last two
            outputs kept for the next cycle when n > 0
t + 6       lane terms ``a_{j-1} f_j - a_j f_{j-1} + DETECTOR_OFFSET``
            registered (zero for lanes n to 7), with ``f`` and ``a`` of the
            last output kept when n > 0
t + 7       ``Z`` registered
t + 8       byte products ``Z[7:0] b`` (unsigned) and ``Z[15:8] b`` (signed)
            registered
t + 9       ``R = Z b 2^7 - S`` registered (32 bits)
W = t + 10  ``D`` and ``w`` written
=========== ==================================================================

At W the loop writes

.. math::

   D &= \mathrm{clamp}\left(\lfloor (R - L) / 2^{k_p} \rfloor,\ \pm 2^{21}\right) \\
   w &\leftarrow \mathrm{clamp}\left(w + \lfloor R / 2^{k_i} \rfloor,\
        \mathit{freq} - 2^{16},\ \mathit{freq} + 2^{16}\right)

if the tracking conditions of section 6.1 hold in the cycle before W (sampled
at W), n of the positions at t was nonzero, and no load or refinement step is
written at W (step 3 and step R4 of section 5.2). ``freq`` is the value of
``i_freq`` sampled at the last delayed entry edge (or in reset), and it is
kept until the next delayed entry edge. The loop therefore keeps the zone of
the fragment for the samples still in the delay line when ``CTRL.ZONE`` or
``ZONE_FREQ`` is written after the gate fall.
``Z b 2^7`` is the phase error in samples (22 fraction bits) for a detector
slope of 64 per bit and output. ``S`` is the sum of the tracking steps ``D``
written at the ``PREDICT_LAG`` = 10 edges W - 11 to W - 2, and ``L`` is the
tracking step written at W - 1, with a zero for every edge without a tracking
write (a load or refinement step does not count). The outputs of the
positions at t carry the steps written up to W - 12, so ``R - L`` is the error
that remains once every step still in flight has landed. The integral path
takes ``R`` without ``L``, which keeps the subtraction off the path of the
frequency word. The step that it leaves in is about ``2^-k_p`` of the error.

The shifts are ``k_p = KP_SHIFT`` and ``k_i = KI_SHIFT`` in the first gear, and
``k_p = KP_SHIFT + GEAR_KP``, ``k_i = KI_SHIFT + GEAR_KI`` in the second. The
first gear lasts while fewer than ``G = 512 * 2^GEAR_LEN`` outputs have been
tracked since the last load, counting n for every tracking write before W,
whatever its ``D``. The count (13 bits) stops once it reaches ``G``, so it ends
at most 7 above it, and it restarts at step 3 of section 5.2. The history of
the pre-filter, the slicer and the lane terms is cleared by reset only. A tracking update whose unclamped
``w`` lies outside its range sets ``o_error``, because the offset is then beyond
the loop's range. Step 1 of section 5.2 checks the acquisition's drift for the
same reason. In delayed ``MODE_IDLE`` and at the delayed entry edge the
loop loads ``w`` from ``i_freq``, and at the delayed entry edge of a
continuation it also keeps the old ``w`` for step 3 (section 5.2). When the
delayed hold is high or the delayed mode is ``MODE_HOLD``, ``D`` stays zero and
``w`` keeps its value, so the accumulator runs free. An undelayed
``MODE_IDLE`` stops the acquisition.

6.4 Loop delay
--------------

The loop's delay from a step to the first step that it changes is 12 cycles,
10 of them from the accumulator's positions to the step they cause. The table
below gives the stages for a step written at edge d.

=========== ======================================================
Edge        Stage
=========== ======================================================
d           ``D`` written
d + 1       offset table ``T[k]`` holds ``D`` (section 3)
d + 2       positions registered with ``D`` (t = d + 2)
d + 3       ``u_3`` registered
d + 4       ``u_2`` registered
d + 5       ``u_1`` registered
d + 6       outputs registered
d + 7       pre-filter
d + 8       slicer and lane terms
d + 9       ``Z``
d + 10      byte products of ``Z b``
d + 11      ``R``
d + 12      first ``D`` and ``w`` that see the step
=========== ======================================================

At the top zone (seven outputs a cycle) the 12 cycles are 84 bits, against
126 bits in release 1.0, whose path ran through the gearbox and the equalizer.
A concurrent assertion checks that every cycle with n > 0 at its positions
reaches the write stage exactly 10 edges later and that no other cycle does,
and the directed test ``itr_loop_delay`` (section 8.4) checks the 12 cycles and
the steps taken off the error on a skipped step.

6.5 S-curve and gains
---------------------

The lock point is where the mean of ``Z`` crosses zero from early to late, and
the pre-filter sets it. Symmetric taps (``c_0 = c_2``) lock at the centre of a
symmetric pulse. The pulse that reaches the interpolator through the analog
front end is not symmetric, and the reset taps (4, 64, 8) place the lock point
about 0.38 bit after the cell start at both zone extremes, on the phase where
the equalizer's slicer errs least. ``LOAD_OFFSET`` of 6 places the load there
too. ``DETECTOR_OFFSET`` is left as a trim and is 0 at reset. Because the path
never reads the equalizer, flw_top passes ``DETECTOR_OFFSET`` whether or not
``CTRL.LMS_EN`` is set. On that plant the S-curve is not quite odd about the
lock point, and its late peak is the larger one, by about 10% in zone 0 and
30% in zone 7 (section 8.4). Taps that even out the peaks move the lock point
off the slicer's best phase, and no value of ``DETECTOR_OFFSET`` evens out zone
7 while keeping the lock point there.

With every step in flight taken off the error, the proportional path responds
to a phase error as if it had no delay, and the reset gains are stronger than
those that release 1.0's loop took (``KP_SHIFT`` 3 against 4, ``KI_SHIFT`` 11
against 13). The second gear, after 2,048 outputs, adds 2 and 3 to the shifts
and lowers the residual timing error over the data field. The reset values
were chosen in the model from S-curve and slip runs (section 8.4).

The step correction has a cost under a standing frequency error e (a drift of
e bits per bit). The 11 steps in flight then all have the size ``D`` that keeps
up with the drift, so ``R - L = Z b 2^7 - 11 D`` must equal ``2^k_p D``, and the
proportional path alone holds a drift up to about ``peak / (2^9 (2^k_p + 11))``,
where peak is the largest mean of ``Z`` per output. The integral path, which
keeps the 12 cycles of delay, must carry the rest, and an integral gain strong
enough to do so within the first gear loses sectors at the 1e-2 point.
Section 8.4 gives the measured hold, which falls short of the required 3.5
times the RMS refined frequency error at the 1e-2 point. A frequency step also
goes unseen for the 12 cycles of the loop's delay, so that at the top zone a
step of 0.18% has moved the phase by 0.15 bit before the loop can answer it.
Taking off the phase that the frequency words written in the last 12 cycles
will still add, as well as the steps, is one candidate for a stronger integral
path. It has not been built or measured.

7. Registers
============

The ``ITR_CFG`` fields are listed below. The reset value is ``0xB8001163``.

=========== =============== ======= ==================================================
Bits        Field           Reset   Description
=========== =============== ======= ==================================================
4:0         KP_SHIFT        3       proportional gain shift of the first gear
9:5         KI_SHIFT        11      integral gain shift of the first gear
17:10       ACQ_SKIP        4       outputs skipped before window 1
25:18       DETECTOR_OFFSET 0       trim added for every output, signed
27:26       GEAR_KP         2       added to KP_SHIFT in the second gear
29:28       GEAR_KI         3       added to KI_SHIFT in the second gear
31:30       GEAR_LEN        2       first gear lasts 512 * 2^GEAR_LEN outputs
=========== =============== ======= ==================================================

The loop must hold lock with ``KP_SHIFT``, ``KI_SHIFT`` and ``GEAR_LEN`` at
their reset values and a second gear whose ``GEAR_KI`` is at least
2 ``GEAR_KP`` - 1, which the reset gear meets. Other settings of these five
fields are not supported.

The pre-filter taps of the short path are held for each zone in
``ITR_TAPS[z]``, listed below, and flw_top passes those of the active zone
(``CTRL.ZONE``) to the unit. The reset value is ``0x06084004`` in every zone.

=========== =============== ======= ==================================================
Bits        Field           Reset   Description
=========== =============== ======= ==================================================
7:0         TAP_0           4       ``c_0``, multiplies the newest output, signed Q1.6
15:8        TAP_1           64      ``c_1``, signed Q1.6
23:16       TAP_2           8       ``c_2``, multiplies the oldest output, signed Q1.6
31:24       LOAD_OFFSET     6       lock point after the tone's bit centre, signed,
                                    units of 1/256 bit (section 5.2, step 2)
=========== =============== ======= ==================================================

The taps come from a register of their own rather than from the centre taps
of the equalizer for three reasons. The equalizer's taps adapt while
``CTRL.LMS_EN`` is set, and a detector that followed them would lose its phase
reference as in release 1.0 (Equalizer, section 9). They are designed toward
the equalizer's causal target, not toward the symmetric response that
centres the S-curve. A zone's response can also differ from that of its
neighbours, which a register for each zone follows.

The acquisition places the outputs on the bit centres of the preamble tone,
while the tracking loop locks where the mean of the detector output crosses
zero, which the pre-filter sets. ``LOAD_OFFSET`` moves the load by the
difference, so that tracking starts at its own lock point and the residual
error after the load is measured against it.

8. Measured performance
=======================

8.1 Unit testbench
------------------

The unit testbench (``make test-itr_acquisition``) drives an erf transition
response at PW50/T of 1.0 with 1.5 LSB of white noise, the sector fields
(128-bit 0011 preamble, SM1, 32-bit gap tone, SM2) and a 36,864-bit random
data field, and the unit closes its timing loop on its own short path.
Acquisition is entered at the first preamble bit. A
continuation case first acquires and tracks a fragment with 2,400 data bits,
holds over a 600-bit wedge, and then acquires on a 64-bit resync field that
was written with a phase of its own and is followed by the resync mark and the
data field. The timing error is taken from the accumulator positions of every
output. The bench's channel is symmetric, so it runs with the symmetric
pre-filter taps (-8, 64, -8) and the ``ITR_CFG`` fields at their reset values.
The table gives, over seeds 1 to 4 with the reset gains, the preamble
or resync field bit at which the load takes effect, the RMS error over bits
112 to 143 of the same field (the end of the preamble and SM1, or early data),
the RMS error over the data field, and the largest frequency error of the loop
after the load and after the refinement. The test fails if the load lands at
bit 112 or later (bit 80 for a continuation), if the data field RMS reaches
the target of 0.05 bit, or if an output placed from the delayed entry edge up
to the load does not follow the one before it by exactly ``i_freq``.

=========== ======= ============ ============== ============== ========== ==========
Samples/bit Offset  Load at bit  Bits 112 to    Data field     Frequency  Frequency
                                 143 RMS        RMS            error,     error,
                                                               load       refined
=========== ======= ============ ============== ============== ========== ==========
2.000       +0.2 %  103 to 105   0.003 to 0.011 0.004          0.014 %    0.005 %
2.000       -0.2 %  105 to 106   0.001 to 0.011 0.004          0.011 %    0.010 %
1.143       +0.2 %  102 to 104   0.004 to 0.036 0.005 to 0.006 0.035 %    0.014 %
1.143       -0.2 %  104 to 105   0.005 to 0.015 0.005 to 0.006 0.007 %    0.009 %
1.500       +0.1 %  101 to 103   0.004 to 0.009 0.004          0.004 %    0.007 %
1.143 cont. -0.2 %  61 to 62     0.001 to 0.007 0.005          0.001 %    n/a
2.000 cont. +0.2 %  53 to 54     0.003 to 0.012 0.004          0.002 %    n/a
=========== ======= ============ ============== ============== ========== ==========

The 1.5 LSB of noise puts this bench far above 5.9 dB.

``make test-itr_new_after_hold`` runs the same bench through a hold that no
continuation follows. A first fragment is acquired and tracked at 2.0 or 1.143
samples per bit, and 16 words into the wedge the zone is written to the other
rate, whose samples follow from then on. A new sector then enters with
``i_cont`` low. Like any new sector it must load before SM1 and refine once,
with a refined frequency error within 0.03 %, its first output on sample 0 of
the entry word and a data field RMS below the target. A continuation after a
hold in its own zone enters with ``i_cont`` high and must load the step held at
the delayed entry edge, without refinement.

8.2 Slips at 5.9 dB
-------------------

The runs of this section were made on the tracking loop of release 1.0, whose
detector read the equalizer's samples and decisions with a delay of 18 cycles.
Section 8.4 gives the figures of the short path.

``make model-rfe-slip`` reads tracks of five back-to-back sectors through the
front-end model at 5.9 dB, 0.5 dB above the fixed-point model's 1e-2 point
on bit-rate samples, with the testbench's media and
analog front end (section 6 of the plant models, transition jitter 0.02 and
NLTS 0.05 bit), random phase, the late gate of section 8.6 and
every register at its reset value. It places every interpolator output on the
track, so a slip is counted where the bit under an output moves against the
written bits, apart from the sync unit's postamble check. The bit under an
output is the one whose lock point, 0.39 bit after the cell start with the
reset ``DETECTOR_OFFSET`` and 0.33 bit with an offset of 0, lies nearest. The residual timing
error is taken about each sector's mean over its data field, in sectors
without a slip. Each row below is 200 sectors (tracks 1 to 40).
The rows for the earlier design (gains of 10 and 20, no window 3) were
measured with the same plant and method before the change, with the residual
error then taken about a fixed lock point, so it is left out.

The designs in the table below are the earlier one, gains of 8 and 17 with
window 3 and a detector offset of 0, the same with the offset of 48, the loop
with the step sum and two gears at its reset values, and the present design,
which adds the five-window line of section 5.2 and the interpolator of
section 4.

======= ======= ========= =========== ============= ============ ===========
Zone    Offset  Design    Slipped     Flag without  Frequency    Residual
                                      a slip        error (RMS)  error (RMS)
======= ======= ========= =========== ============= ============ ===========
0       +0.2 %  earlier   100         0             0.081 %      n/a
0       -0.2 %  earlier   97          0             0.087 %      n/a
7       +0.2 %  earlier   110         0             0.090 %      n/a
7       -0.2 %  earlier   107         0             0.088 %      n/a
0       +0.2 %  offset 0  0           0             0.045 %      0.032 bit
0       -0.2 %  offset 0  0           0             0.045 %      0.032 bit
7       +0.2 %  offset 0  9           0             0.054 %      0.045 bit
7       -0.2 %  offset 0  7           0             0.052 %      0.045 bit
0       +0.2 %  offset 48 0           0             0.046 %      0.033 bit
0       -0.2 %  offset 48 0           0             0.045 %      0.033 bit
7       +0.2 %  offset 48 1           0             0.055 %      0.046 bit
7       -0.2 %  offset 48 3           0             0.051 %      0.045 bit
0       +0.2 %  step sum  0           0             0.046 %      0.026 bit
0       -0.2 %  step sum  0           0             0.045 %      0.026 bit
7       +0.2 %  step sum  1           0             0.054 %      0.030 bit
7       -0.2 %  step sum  1           0             0.051 %      0.029 bit
0       +0.2 %  present   0           0             0.042 %      0.026 bit
0       -0.2 %  present   0           0             0.043 %      0.026 bit
7       +0.2 %  present   2           0             0.044 %      0.028 bit
7       -0.2 %  present   1           0             0.042 %      0.028 bit
======= ======= ========= =========== ============= ============ ===========

With the earlier design 408 of the 414 slips began in the first 2,000 data
bits, after the loop had failed to pull in the frequency error of the
two-window estimate, and most ran on to hundreds of bits. No sector lost its
data start. Every ``cycle_slip`` flag was a real slip, and 7 of the 414
slipped sectors slipped back before the postamble and were not flagged.
In the later rows the frequency error is the one after the refinement on
the gap tone. With an offset of 0 the 16 slips at the top zone all began in the
first 2,000 data bits and were all flagged. Fifteen of them were in sectors
whose refined frequency error lay below about -0.1%, where the loop's hold
range on early outputs ends, and these ran on by 350 to 470 bits by the
postamble.
With the offset of 48 the four slips at the top zone also begin in the first
2,000 data bits, at refined frequency errors from -0.11% to +0.13%, end 1 to 4
bits away, and are all flagged. With the step sum the two slips at the
top zone are flagged and begin in the first 2,000 data bits.
With the present design the line cuts the refined frequency error at the top
zone by about 18%. Its three slips at the top zone begin at data bits 257, 425
and 518, at refined frequency errors of +0.11%, +0.09% and +0.16%, in the tail
of the estimate. The first two are flagged, and the third slipped back before
the postamble and was not flagged. At 5.9 dB the slips are too few to tell the
last two designs apart.

The slips of the release 1.0 loop were sorted by cause with ``make
model-rfe-draws``. It records every slipped sector of the zone 7 point at
4.6 dB of ``make errate`` (27 of 3,000) and of ``make model-rfe-slip`` at 5.9 dB
(3 of 800) with its seed, offset, initial phase, refined frequency error, the
data bit where the outputs first moved and the timing error and slicer errors
before it. It then replays each sector with the same data, phase and offset at
5.9, 8 and 12 dB, and at its own SNR with the refined frequency error set to
zero after the refinement. All 30 slips follow the refined frequency error.
Each of them held in the replay without that error, none slipped at 12 dB,
so no deterministic fault was found, and none followed a burst of slicer
errors with the phase near the lock point. Their refined errors lay from
0.066% to 0.193% in magnitude, the outputs always moved in the direction of
the error, at data bits 110 to 830, and over the 96 outputs before the last
32 the timing error stood 0.22 to 0.45 bit off the lock point (0.35 bit or more
in 29 of them). The 6 to 22 slicer errors in the last 64 outputs follow from
that standing error. With its own refined error forced after the refinement,
13 of the 30 slipped again at 5.9 dB, 1 at 8 dB and none at 12 dB, so the
first gear's hold range narrows as the SNR falls.

8.3 Interpolator
----------------

The interpolator alone is measured by ``make test-itr_interp_band``. The bench
drives tones of amplitude 100 LSB, rounded to 8 bits, with random base samples
from -2 to 7, random fractions, random output counts and one input word in 16
marked invalid. It compares every output that counts with its own model of the
arithmetic of section 4.2, which must agree exactly, and with the ideal tone at
the output position. A run of full-range random samples then drives the output
into saturation, where only the exact comparison applies. The test fails on any
difference from the model, or when the worst error at a tone exceeds the table's
worst error of section 4.1 plus 0.02 for the 8-bit input and output and the
floors of the datapath.

The table below gives the errors of the amplitude over seeds 1 to 4, with about
10,000 outputs a tone and seed. Every output agreed with the bench's model.

=============== ============== ============== ========
Frequency (fs)  Worst error    RMS error      Limit
=============== ============== ============== ========
0.10            0.014 to 0.016 0.005          0.026
0.20            0.022 to 0.029 0.009 to 0.011 0.039
0.30            0.024 to 0.029 0.009 to 0.011 0.040
0.35            0.037 to 0.040 0.016 to 0.017 0.052
0.40            0.030 to 0.035 0.013 to 0.015 0.048
0.4375          0.044 to 0.048 0.018 to 0.023 0.058
=============== ============== ============== ========

The eight-tap cubic interpolator that this design replaced gave 0.270 at
0.4375 fs on the bench of that time.

8.4 Short path
--------------

The directed test ``make test-itr_loop_delay`` runs two copies of the unit on
the inputs of the unit testbench at 1.143 samples per bit, with the written
phase stepped by 0.4 bit at data bit 200 so that the loop writes large steps.
The second copy sees ``i_hold`` high for one cycle, so that it writes no step
at a tracking edge d, about 40 cycles after the phase step reaches the
unit's input. The test fails unless the skipped step is at least 1/64 sample,
the positions of the two copies first differ at d + 2, their interpolator
outputs at d + 6, their ``Z`` at d + 9 and their ``Z b`` at d + 10, the
errors ``R - L`` of the writes at d + 1 to d + 11 differ by exactly the
difference of the steps written from d to the edge before, and that of the
write at d + 12 by the difference of ``Z b 2^7`` and of the steps written from
d + 1 on. With the reset gains, seeds 1 and 2 skip steps of 428,858 and
225,831 (in units of 2^-22 sample) at edge 135 and meet every edge of the table
of section 6.4.

The S-curves of the short path are measured with the loop held open by
``make model-rfe-scurve`` at 5.9 dB, over 8 sectors a zone, with the reset
values of ``ITR_CFG`` and ``ITR_TAPS``. The table below gives the lock point
(bits after the cell start), the early and late peaks of the mean of ``Z`` per
output with their distance from the lock point, and the hold range of the
proportional path in the first gear with the steps in flight counted (section
6.5).

===== ========== ================ ================ ========== ==========
Zone  Lock point Early peak       Late peak        Hold,      Hold,
                                                   early      late
===== ========== ================ ================ ========== ==========
0     0.374      +14.30 at 0.295  -15.87 at 0.330  0.147 %    0.163 %
7     0.375      +14.22 at 0.266  -18.23 at 0.297  0.146 %    0.187 %
===== ========== ================ ================ ========== ==========

These hold ranges lie below 3.5 times the RMS refined frequency error at the
zone-7 1e-2 point (0.050% RMS at 4.56 dB, so 0.175%), and the integral path has
to cover the difference within the first gear (section 6.5).

The closed loop's hold is measured by ``make model-rfe-hold`` with the reset
values, which forces the refined frequency error of every sector to the value
in the table and counts the slipped sectors among 50 at each point (10 tracks),
at 3.69 dB in zone 0 and 4.56 dB in zone 7. The first gear does not hold
0.15%, short of the 3.5 times the RMS refined error that the specification
requires, so this target is not met.

===== ======== ========== ========== ========== ========== ========== ==========
Zone  SNR (dB) +0.10 %    -0.10 %    +0.15 %    -0.15 %    +0.18 %    -0.18 %
===== ======== ========== ========== ========== ========== ========== ==========
0     3.69     0          1          1          2          4          10
7     4.56     0          0          1          3          5          12
===== ======== ========== ========== ========== ========== ========== ==========

8.5 Slips and error rate of the short path
------------------------------------------

``make model-rfe-slip`` was run with 1,000 sectors a case (``RFE_SLIP_TRACKS``
of 200, tracks 1 to 200) and the reset values of section 7, at 5.9 dB and at the
operating SNR of 4.87 dB, which lies 0.5 dB above the zone 7 point of 4.37 dB
(Plant models, Operating point). Slips are counted against a lock point of
0.375 bit after the cell start. The table below gives the slipped sectors, the
``cycle_slip`` flags raised without a slip, the RMS refined frequency error and
the residual timing error over the data field of the sectors without a slip.

===== ======= ======== ======== ============= ============ ===========
Zone  Offset  SNR (dB) Slipped  Flag without  Frequency    Residual
                                a slip        error (RMS)  error (RMS)
===== ======= ======== ======== ============= ============ ===========
0     +0.2 %  5.90     0        0             0.044 %      0.023 bit
0     -0.2 %  5.90     0        0             0.044 %      0.023 bit
7     +0.2 %  5.90     0        0             0.048 %      0.025 bit
7     -0.2 %  5.90     0        0             0.045 %      0.024 bit
0     +0.2 %  4.87     0        0             0.049 %      0.027 bit
0     -0.2 %  4.87     0        0             0.049 %      0.027 bit
7     +0.2 %  4.87     1        1             0.053 %      0.028 bit
7     -0.2 %  4.87     1        2             0.050 %      0.028 bit
===== ======= ======== ======== ============= ============ ===========

The requirement of no slip in 1,000 sectors at each zone extreme and offset
sign at the operating SNR is not met. Zone 0 held in both cases, and each zone
7 case slipped one sector in its first 2,000 data bits, which was flagged. The
draws of these runs were not recorded, so the two slips have not been sorted
by cause as in section 8.2. At 5.9 dB none of the 4,000 sectors slipped. The
cause of the flags without a slip at 4.87 dB was not examined.

``make errate`` with the reset values crosses 1e-2 at 4.37 dB in zone 7 and
at 3.05 dB in zone 0, 0.19 and 0.64 dB below release 1.0's loop (Plant
models, Error-rate target). At the zone 7 points of 4.30 and 4.45 dB only 5 of
212 and 3 of 3 failed sectors had slipped, and at the zone 0 points of 2.9,
3.0 and 3.2 dB 31 of 456, 26 of 35 and 18 of 19. The table below gives the
points 0.5 and 1.0 dB above each zone's crossing, measured by the fixed-point
runner lines of ``make errate ERRATE_SETTINGS=reset ERRATE_ZONES="0 7"
ERRATE_FIXED_SNRS_0="3.55 4.05" ERRATE_FIXED_SNRS_7="4.87 5.37"`` with 3,000
sectors a point. Flagged counts every sector with ``cycle_slip``.

===== ======== ======= ============== ========
Zone  SNR (dB) Failed  Failed with a  Flagged
                       slip
===== ======== ======= ============== ========
0     3.55     12      12             15
0     4.05     5       5              5
7     4.87     2       2              8
7     5.37     1       1              4
===== ======== ======= ============== ========

Above the crossing every failure is a slip, so the slip floor sets the
failure rate at the operating SNR. The zone 7 flags at 4.87 dB, 8 in 3,000
with the offset drawn anew for each sector, agree with the 2 and 3 in 1,000
that ``make model-rfe-slip`` flags at the offset extremes.

The slip runs of the table at the top of this section raised the read gate
one cycle later than the interface asks, which in zone 7 put window 3 over the
start of SM2 for some sectors (Plant models, Operating point). The table below
gives the same runs at 4.87 dB with the gate in place (``make model-rfe-slip
RFE_SLIP_TRACKS=200 RFE_SLIP_SNR=4.87``). The requirement is still missed in
zone 7 at +0.2%, by one sector whose SM2 was found 128 bits early, in the
preamble.

===== ======= ======== ======== ============= ============ ===========
Zone  Offset  SNR (dB) Slipped  Flag without  Frequency    Residual
                                a slip        error (RMS)  error (RMS)
===== ======= ======== ======== ============= ============ ===========
0     +0.2 %  4.87     0        0             0.050 %      0.027 bit
0     -0.2 %  4.87     0        0             0.050 %      0.027 bit
7     +0.2 %  4.87     1        1             0.049 %      0.028 bit
7     -0.2 %  4.87     0        2             0.046 %      0.028 bit
===== ======= ======== ======== ============= ============ ===========

A sector read from the reset state is not spared by its state. Most slips in
zone 7 fell where the preamble starts 0.1 to 2.7 bits before the
acquisition's first sample, but read twice with the same noise and samples,
first sectors placed there slipped no more often than at the placement that
500 bits of lead-in give (Plant models, Operating point). A move of the word
grid changes which of the marginal sectors slip, mostly through the load and
the refinement, whose refined frequency moves with the grid by 0.021% RMS at
30 dB and 0.030% RMS at 4.87 dB.

8.6 Preamble placement and the refinement's own error
-----------------------------------------------------

The acquisition's first word (``kappa`` = 0) is the word on ``i_sample`` at
the entry edge. In the model of the read path the entry edge comes 4 cycles
after the edge at which the gate is first seen, and the front end delays the
ADC words by 3 cycles, so the first word is the ADC word of the cycle after the
gate is first seen. The interface places the preamble start within 4 bits of
its first sample. Window 5 ends at ``kappa`` = 120 with the reset
``ACQ_SKIP``, so it takes in SM1 when the preamble starts more than 8 bits
before the first word, and window 3 then takes in SM2.

The slip runner of sections 8.2, 8.4 and 8.5 raised the gate with the word
that follows a point up to 4 bits before the preamble, one word later than the
interface allows (the late gate). Over 200 sectors at +0.2% it placed the
preamble 0 to 6 bits before the first word in zone 0, inside the windows'
range, and 4 to 14 bits before it in zone 7, beyond 8 bits for about half of
the sectors. The runner now raises the gate in the cycle before the word
whose first sample lies from 4 bits before to 4 bits after the preamble
start, and it keeps the late gate as a probe.

The table below gives the refined frequency error without noise, taken with
the runner's probes for a noise-free plant (300 dB, no transition jitter, NLTS
0.05 bit). The rows with the interface's gate hold 1,000 sectors a zone (20
tracks at offsets of -0.2% to +0.2% in steps of 0.1% and gaps of 64 and 928
bits), and those with the late gate 200 sectors at +0.2%.

===== ========== ================= ========== ==========
Zone  Gate       Preamble start    Worst      RMS
                 (bits after the
                 first word)
===== ========== ================= ========== ==========
0     interface  -4 to +4          0.032 %    0.007 %
7     interface  -4 to +4          0.028 %    0.012 %
0     late       -6 to 0           0.011 %    0.003 %
7     late       -14 to -8         0.068 %    0.024 %
7     late       -8 to -4          0.027 %    0.014 %
===== ========== ================= ========== ==========

Both zone extremes leave more than 0.01% without noise, even with the
interface's placement. The model check of ``make model-test`` on a clean
readback, with the preamble 4 bits before, at and 4 bits after the first word,
finds 0.025% at both extremes and is listed as a known issue. At 30 dB, with
the same sectors as the table, the worst error is 0.015% in zone 0 and 0.035%
in zone 7 (0.005% and 0.013% RMS). Section 8.7 gives the causes.

The two zone 7 slips of ``make model-rfe-slip RFE_SLIP_TRACKS=200
RFE_SLIP_SNR=4.87`` with the late gate (section 8.5) were reproduced and
replayed with the same draws without noise and at 30 dB. The table below gives
their draws, the preamble's start against the first word and the refined
error at each SNR. The first slip follows the noise, while the second, whose
preamble started 14 bits early, keeps 0.08% without noise because windows 3
and 5 lie off the line by 18/256 and 45/256 bit.

======= ======= ====== ======= ========== ======== ======== ==========
Seed    Sector  Offset Phase   Preamble   4.87 dB  30 dB    No noise
                               start
======= ======= ====== ======= ========== ======== ======== ==========
63359   1       -0.2 % 0.5600  -7.3 bit   +0.125 % -0.004 % -0.013 %
704798  1       +0.2 % 0.0985  -14.0 bit  +0.180 % +0.087 % +0.083 %
======= ======= ====== ======= ========== ======== ======== ==========

``make model-rfe-slip RFE_SLIP_TRACKS=2000 RFE_SLIP_SNR=4.87`` with the
interface's gate gives the figures below, over 10,000 sectors a case. The
refined error is taken right after step R4.

===== ======= ======== ============= ============ ============ ===========
Zone  Offset  Slipped  Flag without  Refined      Refined      Residual
                       a slip        error (RMS)  error,       error (RMS)
                                                  worst
===== ======= ======== ============= ============ ============ ===========
0     +0.2 %  4        3             0.049 %      0.185 %      0.027 bit
0     -0.2 %  6        2             0.049 %      0.191 %      0.027 bit
7     +0.2 %  6        28            0.049 %      0.192 %      0.028 bit
7     -0.2 %  7        31            0.048 %      0.198 %      0.028 bit
===== ======= ======== ============= ============ ============ ===========

Of the 13 slipped sectors in zone 7, two lost their data start, by 128 bits
with SM1 missed and by 76 bits, at refined errors below 0.1%. The other eleven
slipped within the first 460 data bits at refined errors of 0.08% to 0.20%.
Of the 10 in zone 0, six lost their data start by 107 to 135 bits with SM1
missed, two by one bit after load errors of -0.27% and -0.31%, and two slipped
at data bits 192 and 514 at refined errors of -0.18% and -0.14%. Every slipped
sector was flagged. All 23 were later sectors of their tracks, and none of the
8,000 first sectors slipped, a count that same-draw reads of first sectors
at two placements (section 8.5) show to be chance. The three zone 0 sectors that lost their data
start and were replayed with the window print each had two of windows 3 to 5
38/256 to 100/256 bit off the line of the others. In the one replayed at 8, 12
and 30 dB with the same draws (seed 7340913, sector 2) those distances scaled
with the noise and were gone at 30 dB. The cause of these
losses was not examined.

Tracks 1 to 200 (``RFE_SLIP_TRACKS=200``) hold the lost data start in zone 7
at +0.2% and no other slip, against one slip in each zone 7 case with the late
gate (section 8.5). The RMS refined error in zone 7 is close to the 0.050% to
0.053% of the late gate, so the noise sets it, and 23 to 31 sectors in 10,000
of each case lie beyond 0.15%, which the first gear does not hold.

The first gear's hold was measured with the runner of ``make model-rfe-hold``
and the interface's gate, at 4.56 dB in zone 7 with 100 sectors a point, for
the reset ``ITR_CFG`` and three candidates. The table below gives the slipped
sectors at each forced refined error and the residual error's range over the
four points.

=============== ======= ======= ======= ======= =================
ITR_CFG         +0.15 % -0.15 % +0.18 % -0.18 % Residual (RMS)
=============== ======= ======= ======= ======= =================
reset           1       4       3       20      0.032 to 0.037 bit
KI_SHIFT 10     6       5       6       9       0.042 to 0.044 bit
KP_SHIFT 2      1       8       6       24      0.037 to 0.040 bit
GEAR_LEN 3      1       4       3       19      0.034 to 0.038 bit
=============== ======= ======= ======= ======= =================

None of them widens the hold. The stronger integral path holds -0.18% better
but slips more often at 0.15% and raises the residual error, so the reset
values are kept. A refinement whose windows disagree is not the one that errs
most. Over 2,000 sectors at 4.87 dB in zone 7 (-0.2%), the weighted RMS
distance of the five window phases from the refined line correlates with the
refined error's magnitude by 0.02 only, so a bound on it would not remove the
tail.

The sector that ``make sweep-long`` loses at 4.87 dB (zone 7, +0.2%, sector
39) was replayed in the model beside the testbench (``+rfe_compare``, by hand,
with a print that is not kept). SM1 and SM2 framed its data field in place.
Its load left a frequency error of +0.13%, and its refinement, with window 3
lying 82/256 bit off the line of windows 1 and 2, left -0.087% and a phase
0.11 bit off the lock point in the direction of the drift. The ten tracking
writes after step R4 take their error from outputs placed before that step,
which they do not take off, and they moved the phase a further 0.05 bit and
the frequency a further -0.02% the same way. The phase error passed half a
bit about 100 cycles after R4, the loop settled one bit off, and the postamble
came one bit late. Two changes made by hand in the model alone kept that
sector in place on the same ADC words: a wait of 12 edges after R4 before
tracking resumes, and the true frequency written at R4. With the sync unit's
exact match in timing acquisition, ``make model-rfe-slip RFE_SLIP_TRACKS=2000
RFE_SLIP_SNR=4.87 RFE_SLIP_ZONES=7 RFE_SLIP_OFFSETS=0.002`` slipped 4 of 10,000
sectors, all in their first 2,000 data bits and none before the data, and
flagged 28 more without a slip. The same runner with the wait after R4 also
slipped 4, so the wait was not kept.

8.7 Sources of the refinement's error without noise
---------------------------------------------------

Four sources of the error without noise were separated with the check of
section 8.6 and the runner's clean sweep. The clean sweep is ``make
model-rfe-slip RFE_SLIP_SNR=300 RFE_SLIP_TRACKS=20 RFE_SLIP_OFFSETS="-0.002
-0.001 0 0.001 0.002"``, run with ``RFE_SLIP_GAP`` of 64 and of 928 and with
``FLW_SLIP_JITTER=0``, ``FLW_SLIP_NLTS=0.05`` and ``FLW_SLIP_WINDOWS=1`` in the
environment, over the 1,000 sectors of each zone. The check prints its worst
and RMS error under ``make model-test``. ``RFE_ITR_CFG=0xB8001963`` sets
``ACQ_SKIP`` to 6 for both.

Placement of the windows. With the reset ``ACQ_SKIP`` of 4, window 1 starts on
the first bit of a preamble that starts 4 bits after the first word, and
window 3 starts on the first bit after SM1 of the same preamble. The
transitions ahead of the preamble and those of SM1 then reach into the
windows. At -0.2% the sample at ``kappa`` = 148 lies 0.3 bit earlier on the
medium, so window 3 takes in the last bit of SM1. This is the worst zone 0
case of the check (-0.2%, preamble 4 bits after the first word). With
``ACQ_SKIP`` set to 6, every window stays at least 1.6 bits clear of the
preamble start, SM1 and SM2 for any preamble start within 4 bits of the first
word and offsets up to 0.2%, and the check's worst error in zone 0 falls from
0.025% to 0.009%.

Image of the tone. In zone 7 the windows' sample counts are not whole periods
of the image at minus the tone frequency, so the image leaks into each window.
A real tone gives a window the sum ``X = A + K conj(A)``, where ``A`` carries
the tone's phase and ``K = G / (127 L)`` follows from the window's own sum
``G`` of the kernel weights at twice the tone frequency over its ``L``
samples. ``X - K conj(X)`` equals ``A (1 - |K|^2)`` and so has the phase of
``A``. The model takes it before the CORDIC when it is built with
``RFE_OPTIONS=-DFLW_RFE_IMAGE`` in a ``BUILD`` folder of its own. It forms
``K`` in floating point, and the RTL does not hold the correction. In zone 0
``G`` is zero, because every window holds whole periods of the image.

Gain steps. In zone 0 without an offset the samples fall on the same phases
of the tone in every window, so the rounding of the ADC and of the digital
gain is not dithered and adds the same phase error to each window while the
amplitude holds. The gain acquisition's step and the VGA's hand-back change
the amplitude between windows 1 and 4 and windows 2, 5 and 3. In the sweep's
worst sector (seed 55433, sector 4) the five phases are -58, -53, -50, -58 and
-50 (``e_1`` to ``e_5``, 1/256 bit), and the refined error is 0.032%. A probe
of the model that held the gain through the acquisition, not kept in the
repository, cut the worst error of the 100 zone 0 sectors at 0% (gap 928,
reset ``ACQ_SKIP``) from 0.032% to 0.011%, and the RMS from 0.013% to
0.003%. On the check with ``ACQ_SKIP`` at 6 and the image taken off, it cut
the worst error in zone 7 from 0.011% to 0.005%.

Arithmetic. With the gain held, ``ACQ_SKIP`` at 6 and the image taken off, a
least-squares line through the five window phases in floating point (a probe
outside the repository) leaves 0.002% in zone 0 and 0.004% in zone 7 on the
check. The fixed-point path (the CORDIC's 9 micro-rotations, its phase in
1/256 bit and the floors of steps R1 to R3) raises those to 0.008% and
0.005%.

The table below gives the worst refined error for each combination, with
the RMS error in parentheses.

============== ======== ================= ================= ================= =================
``ACQ_SKIP``   Image    Check, zone 0     Check, zone 7     Clean, zone 0     Clean, zone 7
               taken
               off
============== ======== ================= ================= ================= =================
4 (reset)      no       0.025 % (0.009)   0.026 % (0.012)   0.032 % (0.007)   0.028 % (0.012)
4 (reset)      yes      0.025 % (0.009)   0.019 % (0.006)   0.032 % (0.007)   0.014 % (0.005)
6              no       0.009 % (0.005)   0.013 % (0.006)   0.032 % (0.007)   0.017 % (0.005)
6              yes      0.009 % (0.005)   0.011 % (0.005)   0.032 % (0.007)   0.014 % (0.004)
============== ======== ================= ================= ================= =================

No combination reaches 0.01% in both zones without noise. Both zones keep the
gain steps and the fixed-point path. The image correction has therefore not
been built in the RTL, and ``model_clean_refine`` stays a known issue. The
table below gives the clean sweep's errors at 30 dB (``RFE_SLIP_SNR=30``).

============== ======== ================= =================
``ACQ_SKIP``   Image    Zone 0            Zone 7
               taken
               off
============== ======== ================= =================
4 (reset)      no       0.015 % (0.005)   0.035 % (0.013)
4 (reset)      yes      0.015 % (0.005)   0.016 % (0.005)
6              no       0.015 % (0.005)   0.021 % (0.005)
6              yes      0.015 % (0.005)   0.013 % (0.004)
============== ======== ================= =================

At 4.87 dB the noise sets the refined error, and neither change moves the
slips beyond a count of one. The table below gives ``make model-rfe-slip
RFE_SLIP_TRACKS=200 RFE_SLIP_SNR=4.87`` (1,000 sectors a case) with
``FLW_SLIP_WINDOWS=1`` for the worst error, built as above for the image.

============== ======== ====== ======= ======= ============ ============
``ACQ_SKIP``   Image    Zone   Offset  Slipped Refined      Refined
               taken                           error (RMS)  error, worst
               off
============== ======== ====== ======= ======= ============ ============
4 (reset)      no       0      +0.2 %  0       0.050 %      0.175 %
4 (reset)      no       0      -0.2 %  0       0.050 %      0.172 %
4 (reset)      no       7      +0.2 %  1       0.049 %      0.146 %
4 (reset)      no       7      -0.2 %  0       0.046 %      0.147 %
4 (reset)      yes      7      +0.2 %  1       0.046 %      0.145 %
4 (reset)      yes      7      -0.2 %  0       0.045 %      0.151 %
6              no       0      +0.2 %  0       0.050 %      0.161 %
6              no       0      -0.2 %  1       0.050 %      0.160 %
6              no       7      +0.2 %  1       0.045 %      0.146 %
6              no       7      -0.2 %  1       0.045 %      0.146 %
6              yes      7      +0.2 %  1       0.046 %      0.140 %
6              yes      7      -0.2 %  1       0.045 %      0.141 %
============== ======== ====== ======= ======= ============ ============

In zone 0 the image correction changes nothing, so its rows are left out.
Every slip was flagged. Each slip of zone 7 at +0.2% lost the data start, and
section 8.6 describes the one with the reset values. The other slips with
``ACQ_SKIP`` of 6 came within the first 2,000 data bits, and they were not
examined.
