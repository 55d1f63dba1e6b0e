==============================
Equalizer (flw_eq)
==============================

1. Design
=========

flw_eq filters each valid baud-rate word with a 16-tap FIR toward the 3-tap
monic target ``1 + g1 D + g2 D^2``, quantizes the result to the 6-bit slot
format and takes tentative decisions with a two-tap decision-feedback slicer.
The equalized samples and decisions go to flw_sync. The full-precision samples
and their ideal target values go back to flw_itr for the timing detector, and
the error sums go to flw_fe for the baseline and gain loops. The unit also sums
the squared error of every data field and keeps a snapshot of the target at the
end of it.

Adaptation of the taps and the target (``CTRL.LMS_EN``) is not built in this
release. The taps and the target are used as the active register sets give
them.

2. Ports
========

The ports are listed below.

================== ===== ============================ =========================================
Port               Dir   Type                         Description
================== ===== ============================ =========================================
``i_clk``          in    logic                        clock
``i_rst_n``        in    logic                        synchronous reset, active low
``i_word``         in    ``itr_word_t``               baud-rate word from flw_itr
``i_taps``         in    ``eq_set_t``                 active equalizer taps, signed Q1.6
``i_target``       in    ``target_t``                 active target, signed Q2.5
``i_mode``         in    ``read_mode_e``              read-path mode from flw_sync
``o_word``         out   ``eq_word_t``                equalized word toward flw_sync
``o_feedback``     out   ``timing_feedback_t``        timing detector inputs toward flw_itr
``o_err_valid``    out   logic                        error sums valid
``o_base_err``     out   signed [14]                  baseline error toward flw_fe
``o_gain_err``     out   signed [14]                  gain error toward flw_fe
``o_mse``          out   [31:0]                       squared-error sum of the data field
``o_mse_valid``    out   logic                        one-cycle strobe, data field ended
``o_target_snap``  out   ``target_t``                 target at the end of the data field
================== ===== ============================ =========================================

3. Filter and quantization
==========================

Samples are numbered in arrival order, lane 0 of a word first. For sample n
the filter output in full-precision units (32 per NRZ unit, ``EQ_FULL_W`` bits)
is

.. math::

   y[n] = \mathrm{sat}_{10}\left(\left\lfloor \left(\textstyle\sum_{i=0}^{15}
   h_i\, x[n - i] + 32\right) / 64 \right\rfloor\right)

where ``h_i`` is tap i of ``eq_set_t`` and samples before the first valid word
after reset are zero. The slot sample is
``q[n] = sat_6(floor((y[n] + 2) / 4))``, so ``EQ_UNIT`` is 8. ``sat_10`` and
``sat_6`` clamp to the signed range of their widths, so the rounding is half up.

4. Slicer and ideal values
==========================

The decision ``b[n]`` is 1 for NRZ ``a[n] = +1`` and 0 for ``a[n] = -1``. With
the target taps as signed integers (units of 1/32, the same as ``y``),

.. math::

   b[n] = \left[\, y[n] \ge g_1 a[n-1] + g_2 a[n-2] \,\right], \qquad
   \mathit{ideal}[n] = 32\, a[n] + g_1 a[n-1] + g_2 a[n-2]

Decisions before the first valid word after reset are 0 (``a = -1``). The
error is ``err[n] = y[n] - ideal[n]``.

5. Outputs
==========

A word sampled on ``i_word`` at edge t gives ``o_word`` and ``o_feedback``
after edge t+4, both with ``valid`` high for one cycle. ``o_word`` carries ``q`` and
``b`` of the eight samples. ``o_feedback`` carries ``y`` as ``sample`` and
``ideal``.

Two edges later ``o_err_valid`` is high with the sums over the word

.. math::

   \mathit{base} = \sum_{k} \mathit{err}_k, \qquad
   \mathit{gain} = \sum_{k} \mathit{err}_k \cdot \mathrm{sgn}(\mathit{ideal}_k)

each clamped to 14 bits signed, with ``sgn(0) = 0``.

The squared error ``sum_k min(|err_k|, 127)^2`` of the word is registered one
edge after the error sums and added at the next edge, if ``i_mode`` is
``MODE_DATA`` at that edge, to a 32-bit sum that saturates at its maximum. The sum is cleared at the edge where ``i_mode`` enters
``MODE_GAIN_ACQ``. At the edge where ``i_mode`` leaves ``MODE_DATA``,
``o_mse`` takes the sum, ``o_mse_valid`` is high for one cycle, and
``o_target_snap`` takes ``i_target``. The register map shows ``o_mse`` as
``LAST_MSE``.

6. Registers
============

The unit reads the active equalizer set (``EQ_ACTIVE``) and target set
(``TARGET_ACTIVE``). ``EQ_CFG`` has no field used by this release.
