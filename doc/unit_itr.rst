==============================
Timing recovery (flw_itr)
==============================

1. Design
=========

flw_itr turns the asynchronous front-end samples (1.143 to 2.0 samples per
bit) into baud-rate samples. A phase accumulator places the outputs of each
cycle on the sample grid, an eight-tap cubic Farrow interpolator computes them,
and a gearbox packs them into words of eight with a valid flag. Between four
and eight outputs fall in one cycle.

Timing is acquired feed-forward on the preamble. A single-bin DFT at the
preamble tone (one quarter of the bit rate) is taken over two windows of 32
outputs. The phase of the second window loads the accumulator (zero-phase
start), and the phase difference of the two windows corrects the frequency.
After acquisition a Mueller-Muller detector on the equalized samples and the
tentative decisions of flw_eq drives a proportional-integral loop. In a hold
the accumulator runs free at the last frequency.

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
``i_cfg``         in    ``itr_cfg_t``                ``ITR_CFG`` register
``i_feedback``    in    ``timing_feedback_t``        equalized samples and ideal values
``i_error_clear`` in    logic                        clears the sticky error
``o_word``        out   ``itr_word_t``               baud-rate word toward flw_eq
``o_acq_done``    out   logic                        acquisition loaded, tracking allowed
``o_error``       out   logic                        sticky count-invariant error
================= ===== ============================ =========================================

3. Phase accumulator
====================

All phases are in ADC samples with 22 fraction bits. The accumulator holds the
position ``p`` of the next output relative to sample 0 of the current input
word. A register table ``T[k] = k * w + D`` for k = 0 to 8 is computed at each
edge from the frequency register ``w`` and the phase step ``D`` and is used at
the next edge. At each edge

.. math::

   q_k = p + T[k], \qquad n = \#\{k < 8 : q_k < 8\}, \qquad p \leftarrow q_n - 8

The n outputs of the cycle are placed at ``q_0`` to ``q_{n-1}``. Output k uses
the base sample ``m = floor(q_k)`` and the fraction ``mu = floor(256 frac(q_k))``
(8 bits). ``D`` is a one-cycle step and is zero at every edge where the loop does
not write it. ``p`` resets to zero and ``w`` to ``i_freq``. The positions
registered at edge t belong to the input word sampled at edge t-2, with the words
sampled at t-3 and t-1 as its neighbours. Outputs count only when those three
words were valid.

The count invariant is checked in two ways. The accumulator flags an error when
``q_8 < 8`` (an output would be lost) or ``q_0 < -2`` (an output below the
interpolator window). The running count of placed outputs, modulo 256, is
compared after edge t+6 with eight times the words sent plus the gearbox fill,
where t is the edge that placed them. Either error sets ``o_error`` until
``i_error_clear``, and a concurrent assertion fires on it.

4. Interpolator
===============

The interpolator uses the samples ``x_i = x[m - 3 + i]`` for i = 0 to 7, taken
from the previous, current and next input cycle, and the generated coefficient
table ``C[j][i]`` (units of 1/256) of the Farrow package. The least-squares
design over 0 to 0.44 of the sample rate gives the passband error below, taken
as the largest magnitude of the complex error over all fractions.

=================== ================
Frequency (fs)      Worst error
=================== ================
0.10                0.033 (-29.6 dB)
0.20                0.024 (-32.3 dB)
0.30                0.016 (-36.0 dB)
0.35                0.084 (-21.5 dB)
0.40                0.022 (-33.2 dB)
0.44                0.289 (-10.8 dB)
0 to 0.44, RMS      0.046 (-26.8 dB)
=================== ================

The arithmetic is exact integer arithmetic with the roundings given here. All
divisions are floors.

.. math::

   v_j &= \left\lfloor \left(\textstyle\sum_i C[j][i]\, x_i + 32\right) / 64 \right\rfloor
        \quad (j = 0 \ldots 3,\ \text{units of } 1/4 \text{ LSB}) \\
   u_2 &= \mathrm{sat}_{14}(v_2 + \lfloor v_3 \mu / 256 \rfloor) \\
   u_1 &= \mathrm{sat}_{14}(v_1 + \lfloor u_2 \mu / 256 \rfloor) \\
   y   &= \mathrm{sat}_{14}(v_0 + \lfloor u_1 \mu / 256 \rfloor) \\
   \mathit{out} &= \mathrm{sat}_8(\lfloor (y + 2) / 4 \rfloor)

``sat_14`` clamps to -8,192 to 8,191. The interpolator has five register stages
after the accumulator (window select, sub-filters and the three Horner steps).

The gearbox appends the outputs of each cycle in order behind the samples it
holds (at most seven). When eight or more are present the first eight leave as
one word with ``valid`` high, and the rest stay.

5. Acquisition
==============

The acquisition starts at the edge where ``i_mode`` is ``MODE_GAIN_ACQ`` and was
not in the previous cycle. At that edge ``w`` is loaded from ``i_freq``, the
output count ``j`` is cleared and ``o_acq_done`` falls. Each output of the
accumulator gets the next value of ``j``. Window 1 holds the outputs with
``S <= j < S + 32`` and window 2 those with ``S + 32 <= j < S + 64``, where
``S = ACQ_SKIP``. Each window sums its outputs into ``I`` and ``Q`` with the
weights 1, -j, -1, j for ``j mod 4`` = 0, 1, 2, 3.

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

The window sums are updated at the edge after an output leaves the
interpolator. The CORDIC of a window starts at the edge after the one that
completes its sum and runs three micro-rotations per edge. Three steps follow.

#. At the fifth edge after the one that completes the sum of window 2, the unit
   takes ``e_2``, the drift
   ``d = wrap_8(e_2 - e_1)`` and the count
   ``M = clamp(j + 5 n - S - 48, 0, 255)``, where ``j`` is the output count
   before the edge and ``n`` the count placed at the previous edge. ``wrap_8``
   keeps the low eight bits as a signed value. ``M`` is the number of outputs
   placed at the old frequency since the middle of window 2, with the cycles up
   to the load predicted from ``n``.
#. At the next edge the phase ``f = wrap_8(e_2 + floor(d M / 32))`` is formed.
#. At the next edge ``w <- w - 8 d w_8`` (clamped as in tracking) and
   ``D = -256 f w_8`` are written, with ``w_8 = w[23:16]``, and ``o_acq_done``
   rises.

6. Tracking
===========

Tracking runs when ``o_acq_done`` is high, ``i_mode`` is ``MODE_SYNC_SEARCH`` or
``MODE_DATA``, and ``i_hold`` is low. For each valid feedback word the samples
and ideal values are reduced to 8 bits, ``y_k = floor(sample_k / 4)`` and
``a_k = floor(ideal_k / 4)``, and one edge later the detector output

.. math::

   Z = \sum_{k=0}^{7} \left(y_k a_{k-1} - y_{k-1} a_k\right)

is registered, where index -1 is lane 7 of the previous valid word (zero after
reset). ``Z`` is negative when the outputs are late. The lane products are
registered at the edge after the word and ``Z`` at the edge after that. One edge
after ``Z`` is registered, the loop writes

.. math::

   D &= \mathrm{clamp}\left(\lfloor Z \cdot 2^{16} / 2^{\mathtt{KP\_SHIFT}} \rfloor,\ \pm 2^{21}\right) \\
   w &\leftarrow \mathrm{clamp}\left(w + \lfloor Z \cdot 2^{16} / 2^{\mathtt{KI\_SHIFT}} \rfloor,\
        \mathit{freq} - 2^{16},\ \mathit{freq} + 2^{16}\right)

where ``freq`` is ``i_freq``. In ``MODE_IDLE`` the loop loads ``w`` from
``i_freq`` at every edge and acquisition stops. When ``i_hold`` is high or
``i_mode`` is ``MODE_HOLD``, ``D`` stays zero and ``w`` keeps its value, so the
accumulator runs free.

7. Registers
============

The ``ITR_CFG`` fields are listed below. The reset value is ``0x0000224A``.

=========== ============ ======= ==================================================
Bits        Field        Reset   Description
=========== ============ ======= ==================================================
4:0         KP_SHIFT     10      proportional gain shift
9:5         KI_SHIFT     18      integral gain shift
17:10       ACQ_SKIP     8       outputs skipped before window 1
=========== ============ ======= ==================================================

8. Measured performance
=======================

The unit testbench (``make test-itr_acquisition``) drives an erf transition
response at PW50/T of 1.0 with 1.5 LSB of white noise, a 128-bit 0011 preamble
and a 36,864-bit random data field, and closes the timing loop through a
behavioral slicer with a six-cycle delay. The table gives the residual timing
error over the data field for the two seeds of the test.

============ ========== ============================== =============================
Samples/bit  Offset     RMS error, seeds 1 and 2 (bit)  Error after the load (bit)
============ ========== ============================== =============================
2.000        +0.2 %     0.008, 0.022                   -0.003, 0.093
2.000        -0.2 %     0.012, 0.014                   0.035, -0.003
1.143        +0.2 %     0.024, 0.032                   -0.020, 0.059
1.143        -0.2 %     0.017, 0.019                   -0.064, 0.001
============ ========== ============================== =============================

The target is 0.05 bit RMS. The interpolator alone is measured by
``make test-itr_interp_band`` with full-scale tones at random positions. Its
worst error is 0.045 at 0.125 fs, 0.055 at 0.25 fs and 0.270 at 0.4375 fs
(half the bit rate at 1.143 samples per bit), of the amplitude.

Note that the acquisition load comes late. In the testbench, with acquisition
entered at bit 8 of the preamble, the load takes effect at bits 143 to 146 at
2.0 samples per bit and at bits 194 to 197 at 1.143 samples per bit, counted
from the first preamble bit. At both zone extremes this is after the start of
SM1 (bit 128), and at 1.143 samples per bit after the end of SM2 (bit 191), so
those marks are interpolated with the phase found before acquisition. The
path from the last output of window 2 to the load is about 15 cycles.
