==============================
Equalizer (flw_eq)
==============================

1. Design
=========

flw_eq filters each valid baud-rate word with a 16-tap FIR toward the 3-tap
monic target ``1 + g1 D + g2 D^2``, quantizes the result to the 6-bit slot
format and takes tentative decisions with a two-tap decision-feedback slicer.
The equalized samples and decisions go to flw_sync, and the error sums go to
flw_fe for the baseline and gain loops. The timing detector does not read the
equalizer, because it has a short path of its own inside flw_itr (Timing
recovery, section 6).

The taps and the two free target taps adapt together by LMS while
``CTRL.LMS_EN`` is set and a data field is read. One of the 18 coefficients is
updated per valid word, in a fixed round-robin order, through one shared 8 x 8
gradient multiplier. The first target tap stays at one, so the joint solution
cannot collapse to zero. The cursor tap keeps its loaded value and its two
neighbours move together, so that the taps leave the gain to the gain loop and
the phase to the timing loop (section 9). Every coefficient is held in an
accumulator with eight bits below its register LSB, and the filter and slicer
use its upper eight bits.

The capture side of flw_sync marks which samples belong to the data field.
From these marks the unit sums the squared error of exactly the 36,864 data
samples of each sector (``LAST_MSE``) and keeps the target that the detector
uses for the sector.

2. Ports
========

The ports are listed below.

==================== ===== ============================ =========================================
Port                 Dir   Type                         Description
==================== ===== ============================ =========================================
``i_clk``            in    logic                        clock
``i_rst_n``          in    logic                        synchronous reset, active low
``i_word``           in    ``itr_word_t``               baud-rate word from flw_itr
``i_bank_taps``      in    ``eq_set_t``                 switched equalizer set, signed Q1.6
``i_bank_target``    in    ``target_t``                 switched target set, signed Q2.5
``i_load_taps``      in    logic                        load the switched equalizer set
``i_load_target``    in    logic                        load the switched target set
``i_lms_en``         in    logic                        ``CTRL.LMS_EN``
``i_cfg``            in    ``eq_cfg_t``                 ``EQ_CFG`` fields
``i_hold``           in    logic                        hold of the loops (wedge or TA), ADC time
``i_avg_hold``       in    logic                        an averaged read is captured, from flw_sched
``i_data_mark``      in    ``data_mark_t``              data-field mark from flw_sync
``o_word``           out   ``eq_word_t``                equalized word toward flw_sync
``o_feedback``       out   ``timing_feedback_t``        full-precision samples and ideal values
``o_err_valid``      out   logic                        error sums valid
``o_base_err``       out   signed [14]                  baseline error toward flw_fe
``o_gain_err``       out   signed [14]                  gain error toward flw_fe
``o_taps``           out   ``eq_set_t``                 active taps, read back as ``EQ_ACTIVE``
``o_target``         out   ``target_t``                 active target, read back as ``TARGET_ACTIVE``
``o_capture_target`` out   ``target_t``                 target of the word in the capture stage
``o_mse``            out   [31:0]                       squared-error sum of the last data field
``o_mse_valid``      out   logic                        one-cycle strobe, data field ended
``o_target_snap``    out   ``target_t``                 target of the word that ended the data field
``o_set_changed``    out   logic                        the active taps or target changed, one cycle
==================== ===== ============================ =========================================

Every output is driven from a flop.

3. Filter and quantization
==========================

Samples are numbered in arrival order, lane 0 of a word first, and words are
numbered from 0 for the first valid word after reset. For sample n of word w
the filter output in full-precision units (32 per NRZ unit, ``EQ_FULL_W``
bits) is

.. math::

   y[n] = \mathrm{sat}_{10}\left(\left\lfloor \left(\textstyle\sum_{i=0}^{15}
   h_i(w)\, x[n - i] + 32\right) / 64 \right\rfloor\right)

where ``h_i(w)`` is tap i as used by word w (section 6.3) and samples before
the first valid word after reset are zero. The slot sample is
``q[n] = sat_6(floor((y[n] + 2) / 4))``, so ``EQ_UNIT`` is 8. ``sat_10`` and
``sat_6`` clamp to the signed range of their widths, so the rounding is half up.

4. Slicer and ideal values
==========================

The decision ``b[n]`` is 1 for NRZ ``a[n] = +1`` and 0 for ``a[n] = -1``. With
the target taps ``g1(w)`` and ``g2(w)`` of word w as signed integers (units of
1/32, the same as ``y``),

.. math::

   b[n] = \left[\, y[n] \ge g_1 a[n-1] + g_2 a[n-2] \,\right], \qquad
   \mathit{ideal}[n] = 32\, a[n] + g_1 a[n-1] + g_2 a[n-2]

Decisions before the first valid word after reset are 0 (``a = -1``). The
error is ``err[n] = y[n] - ideal[n]``. Every lane of a word uses the same
taps and the same target.

5. Outputs
==========

A word sampled on ``i_word`` at edge t gives ``o_word`` and ``o_feedback``
after edge t+4, both with ``valid`` high for one cycle. ``o_word`` carries
``q`` and ``b`` of the eight samples. ``o_feedback`` carries ``y`` as
``sample`` and ``ideal``.

After edge t+6 ``o_err_valid`` is high with the sums over the word

.. math::

   \mathit{base} = \sum_{k} \mathit{err}_k, \qquad
   \mathit{gain} = \sum_{k} \mathit{err}_k \cdot \mathrm{sgn}(\mathit{ideal}_k)

each clamped to 14 bits signed, with ``sgn(0) = 0``.

After edge t+5 ``o_capture_target`` holds the target that word w used, so the
capture side of flw_sync, which holds word w in that cycle, sees the target
of the word it processes.

6. Adaptation
=============

6.1 Coefficient state
---------------------

The state holds 18 accumulators of 16 bits, signed: ``H_0`` to ``H_15`` for
the taps (Q1.14) and ``G_1`` and ``G_2`` for the target (Q2.13). The
coefficient used by the datapath is the accumulator shifted right by eight
bits with the fraction dropped,

.. math::

   h_i = \lfloor H_i / 256 \rfloor, \qquad g_j = \lfloor G_j / 256 \rfloor

and ``o_taps`` and ``o_target`` show these values of the current state.
Loading a register value v sets the accumulator to ``256 v + 128``, so that
the fraction starts at one half and the coefficient moves by one LSB only
after half an LSB of net gradient in either direction. At reset the
accumulators load the reset values of ``EQ_SHADOW`` and ``TARGET_SHADOW``.

6.2 Gradient
------------

Word w updates coefficient ``r(w) = w mod 18``. Indices 0 to 15 are the taps,
16 is ``g1`` and 17 is ``g2``. The counter w counts every valid word since
reset, whether or not the update is applied, so the index does not depend on
the enables or on loads. The gradient is taken at lane 7 of the word, sample
``n = 8w + 7``.

The signed 8-bit error and operand are

.. math::

   e = \mathrm{clamp}(\mathit{err}[n], -127, 127), \qquad
   u = \begin{cases}
     x[n - r] & r < 16 \\
     -64\, a[n-1] & r = 16 \\
     -64\, a[n-2] & r = 17
   \end{cases}

where ``x[n - r]`` is the 8-bit input sample (lane ``7 - r`` of word w for
``r`` up to 7, lane ``15 - r`` of word ``w - 1`` above) and ``a[n-1]``,
``a[n-2]`` are the decisions of lanes 6 and 5 of word w as NRZ. The product
``p = e u`` is a signed 16-bit value. With the step ``s`` (``TAP_STEP`` for
``r < 16``, ``TARGET_STEP`` otherwise) the increment is

.. math::

   \Delta = \begin{cases} p & s = 0 \\
   \lfloor (p + 2^{s-1}) / 2^{s} \rfloor & s > 0 \end{cases}

and the update sets the accumulator of ``r`` to
``clamp(A - Δ, -32768, 32767)``, with two exceptions at the cursor ``c = 8``
(``CURSOR``). The update of ``r = c`` is never applied, so ``H_c`` changes
only by a load. The update of ``r = c - 1`` or ``r = c + 1`` is applied to both
``H_{c-1}`` and ``H_{c+1}``, each clamped on its own, so their difference
keeps its loaded value unless one of them clamps. The reset taps have their
largest tap at ``c``, and a loaded set should too. The sign convention makes
both kinds of coefficient descend the squared error: a tap moves against
``e x``, and a target tap moves with ``e a`` because the target enters the
error with a negative sign. The step fields are read when the increment is formed, seven
edges after the word is sampled, so they must be changed only while no data
field is being read.

6.3 Update timing
-----------------

The update computed from word w is applied at the edge that samples word
``w + 12`` (``LMS_DELAY``), if it is enabled (section 6.4) and not discarded by
a load (section 6.5). Word w is filtered and sliced with the state after the
edge that samples it. A change therefore takes effect between two words, for
all eight lanes and for the taps and the target together, and never in the
middle of a word. Each coefficient is updated at most once in 18 words, so an
update always sees the previous update of the same coefficient. The 12-word
delay leaves room for the gradient pipeline and for the mark of word
``w + 1`` at the highest word rate.

The multiplier forms one product per valid word. When a word arrives in every
cycle, that is one coefficient per cycle, and the two readings of the rule are
the same. At the zone rates of the top level a word arrives in 4 to 7 cycles
out of 8, so a coefficient is updated in that share of the cycles and a full
round of 18 takes 21 to 36 cycles. A cycle without a word brings no new error
sample, so the multiplier idles there rather than repeat the last gradient.

6.4 Enable and freeze
---------------------

Whether the update of word w is applied is decided at the edge that samples
the data mark of word ``w + 1`` (section 7.1). The update is enabled when, at
that edge, all of the following hold:

* the mark has ``emit`` set, which means that lane 7 of word w is a data-field
  sample;
* the mark has ``erased`` low, so the data word lies outside the erasure span
  known at that point;
* ``i_lms_en`` is high;
* ``i_hold`` is low at that edge and at each of the 64 edges before it
  (``HOLD_TAIL``);
* ``i_avg_hold`` is low at that edge.

``i_avg_hold`` is high from the cycle after the announcement of an averaged
read through its ``DATA_END`` or ``NO_DATA`` event (scheduler, section 7.1).
Every data mark of the read's words comes after its announcement and before
that event, so no update is decided from its samples, and the coefficients
stay as they were at its data start while its samples pass. Updates decided
in the previous sector's data field before the hold rose are still applied.
The hold needs no tail, because it is already in the time of the marks.

``i_hold`` is in the time of the ADC port and covers the wedge hold and the TA
flag with its guard. A sample reaches this decision about 35 cycles after it
was at the ADC port, so the 64-edge tail keeps adaptation frozen until every
sample seen under the hold or the TA has passed, and the lead of the flag
freezes the words just before it. A pop that clips the ADC raises the TA flag
within about 12 cycles, well inside that lead. Updates enabled before the hold
rose are still applied in its first 12 words (section 6.3). They come from
samples that were at the ADC port at least 35 cycles before the hold, so from
the thirteenth word of a hold to the end of its tail the coefficients do not
change. Outside the data field there is no mark
with ``emit`` set, so the preamble, the sync marks, the postamble and the
wedge never adapt the coefficients.

6.5 Loads
---------

A high ``i_load_taps`` at an edge loads the 16 tap accumulators from
``i_bank_taps``, and a high ``i_load_target`` loads ``G_1`` and ``G_2`` from
``i_bank_target`` (section 6.1). They are raised ``EQ_LOAD_DELAY`` (26) cycles
after the cycle in which flw_regs applies a bank switch at a sector boundary,
which is the latency of the samples from the ADC port to ``i_word``, so the
previous sector's last samples are still equalized with the old set. A word
sampled at the load edge or later uses the loaded values. Every update computed from a word sampled
before a load edge, of either group, is discarded, so the adapted values never
leak into the loaded set and adaptation continues from the loaded values.

6.6 Change pulse
----------------

``o_set_changed`` is high for one cycle after every edge at which a load of
either group is made (section 6.5) or an update is applied to a tap or to the
target (section 6.3), whether or not a coefficient of ``o_taps`` or
``o_target`` moves, so it is high in the cycle in which the accumulators
first hold the new state. With ``CTRL.LMS_EN`` set, every data field read
outside an averaged read therefore gives pulses. flw_sched
uses it to tell whether two averaged reads met the same equalizer and target
set (scheduler, section 7.6). Reset gives no pulse.

7. Data-field statistics
========================

7.1 Data marks
--------------

flw_sync returns one mark for every valid word of ``o_word``. The mark of the
word sampled on ``i_word`` at edge t is sampled at edge t+7. Its fields are
listed in the table below.

========== ================================================================
Field      Meaning
========== ================================================================
``emit``   the word completes data word m of the sector
``first``  m is 0
``last``   m is 4,607
``erased`` m lies in the erasure span that the capture side holds
``offset`` lane of the first bit of data word m in the word before
========== ================================================================

Data word m is made of lanes ``offset`` to 7 of the previous word and lanes 0
to ``offset - 1`` of the marked word (none of it when ``offset`` is 0), so
every data sample is counted exactly once. Lane 7 of word w is a data sample
exactly when the mark of word ``w + 1`` has ``emit`` set.

7.2 Squared-error sum
---------------------

For every sample the squared error is ``min(|err[n]|, 127)^2``. At each mark
with ``emit`` set, the squared errors of the eight samples of data word m are
added to a 32-bit sum, which restarts from them when ``first`` is set. The sum
of a full data field is at most 36,864 x 127^2, so it cannot overflow. When
``last`` is set, the sum including data word 4,607 is placed on ``o_mse`` and
the target of the marked word on ``o_target_snap`` after the edge that follows
the mark edge, with ``o_mse_valid`` high for that cycle. The register map
shows ``o_mse`` as ``LAST_MSE``. A sector whose data field is cut short gives
no strobe, and ``LAST_MSE`` keeps the previous value.

7.3 Target of the sector
------------------------

The detector uses one target for the whole sector. It is the target of the
word that completes data word 4,607, which flw_sync takes from
``o_capture_target`` with that word. ``o_target_snap`` holds the same value.
When the target adapts during the data field, the detector therefore sees the
most recent target, which is the one the last samples of the sector were
equalized toward.

8. Registers
============

The unit uses ``CTRL.LMS_EN``, the equalizer and target shadow sets through
the bank switch, and the fields of ``EQ_CFG`` listed below. ``EQ_ACTIVE`` and
``TARGET_ACTIVE`` read ``o_taps`` and ``o_target``.

====== =============== ======= ===================================================
Bits   Field           Reset   Description
====== =============== ======= ===================================================
3:0    ``TAP_STEP``    2       step of the tap updates, a right shift (section 6.2)
7:4    ``TARGET_STEP`` 4       step of the target updates, a right shift
====== =============== ======= ===================================================

9. Interaction with the loops
=============================

The adapted coefficients share two degrees of freedom with the loops around
the equalizer. A common scale of the taps trades against the gain loop, and a
shift of the taps along the delay line, with the matching change of the
target, trades against the sampling phase of the timing loop. Once the
coefficients have adapted, the error is uncorrelated with the samples and the
decisions at any sampling phase that the taps can reach, so the equalizer's
error alone would not set the phase.

The timing detector works on the interpolator's outputs before the
equalizer (Timing recovery, section 6), so the adaptation of the taps does
not move its lock point, and its offset applies whether or not
``CTRL.LMS_EN`` is set. The taps still follow a phase that the loop holds
away from their own optimum, until they run out of span.

A shift of the taps themselves is still seen by neither loop. The cursor rule of section 6.2
fixes the scale of the taps and keeps the two taps next to the cursor from
shifting the response by a fraction of a bit. It does not hold the outer taps
or the target, so a slow wander of the equalized response along the delay
line remains.

On the tracking loop of release 1.0, whose detector read the equalizer, the
front-end model was read through the adaptation model at 24 dB from the reset
taps and target with the reset steps, at offsets of +0.1% and -0.1% (``make
model-eq-loops``, seed 1), and with ``EQ_LOOPS_KEEP=1`` the detector offset was
kept in the loop while adapting. With the offset kept, one sector of six was
lost at each offset at PW50/T 0.9 in zone 0, and at +0.1% in zone 7 at both
PW50/T values. These runs were not repeated on the short path.

With the offset kept the phase walked 0.28 to 0.35 bit away from its
fixed-tap value over the six sectors of every run and the VGA code rose by up
to 27. With the offset removed the phase stayed within 0.09 bit and the VGA
code within 2 codes. Over 40 sectors a run (``make model-eq-loops
EQ_LOOPS_SECTORS=40``, seeds 1 to 4) the last sector's phase lay up to 0.22
bit from the fixed-tap value and its VGA code up to 9 codes above it. One
sector of those 1,280 slipped (PW50/T 0.9, zone 7, +0.1%, seed 2), after the
phase had stood about 0.2 bit off for the 17 sectors before it.

10. Convergence
===============

A read with adaptation must bring the squared error below that of the fixed
reset taps when the plant differs from the design point. On the plant at
PW50/T of 0.9 and of 1.15, starting from the reset taps and target with the
reset steps, ``LAST_MSE`` of the fourth sector read with ``LMS_EN`` set and of
every later sector must be below the mean ``LAST_MSE`` of six sectors read
under the same plant, zone and SNR with
``LMS_EN`` low. With ``LMS_EN`` low the taps and the target must not change.

The table below gives ``LAST_MSE`` at the block's ports at 24 dB, from the
reset taps, target and steps, in four runs a row with offsets drawn within
0.1% either way (seeds 1 to 4). Each run reads six sectors with ``LMS_EN``
low and then ten sectors of the same track with it set. The fixed value is
the range of the four runs' means, and the adapted value is the range of
each run's worst sector from the fourth to the tenth, with its ratio to that
run's mean. The CTLE code is either the reset code or the code that the
testbench uses for the zone. The table was measured by ``make eq-converge``.

======= ==== ==== ===================== ================= ============= ==================
PW50/T  Zone CTLE Fixed taps, mean      Worst adapted     Ratio         At or above mean
======= ==== ==== ===================== ================= ============= ==================
0.9     0    6    1,290,950-1,296,704   195,027-214,452   0.151-0.166   none of 28
0.9     0    10   1,929,662-1,937,194   222,467-227,974   0.115-0.118   none of 28
0.9     7    6    2,154,340-2,170,311   579,456-604,834   0.268-0.280   none of 28
0.9     7    3    1,151,091-1,159,240   555,290-611,466   0.482-0.529   none of 28
1.15    0    6    291,244-302,526       220,853-234,166   0.747-0.804   none of 28
1.15    0    10   549,977-559,995       236,162-246,022   0.423-0.447   none of 28
1.15    7    6    913,813-932,463       464,122-481,542   0.505-0.516   none of 28
1.15    7    3    590,398-594,658       436,530-464,689   0.738-0.787   none of 28
======= ==== ==== ===================== ================= ============= ==================

Every row meets the requirement. The smallest margin is at PW50/T 1.15 in
zone 0 with the reset CTLE code, where the worst adapted sector reached 0.80
of its run's mean.
