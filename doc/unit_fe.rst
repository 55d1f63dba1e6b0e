==============================
Front end (flw_fe)
==============================

1. Design
=========

flw_fe takes the eight ADC samples of every cycle, removes the DC offset and
the baseline wander, applies a digital gain and passes eight corrected samples
to the interpolator in the same cycle pattern. It drives the VGA code and the
CTLE code of the analog front end. Gain is acquired feed-forward on the first
part of the preamble: the amplitude is measured once, the correction is applied
at once through the digital gain, and the digital gain is then handed back to
the VGA one code at a time as the analog gain follows. After acquisition a slow
decision-directed loop moves the VGA code. A thermal-asperity (TA) detector
watches the low-passed input against the loop correction. While a pop lasts,
that estimate is subtracted from the samples directly and the loops hold.

Every lane is processed alike and lane 0 is the earliest sample. The unit has
no handshake. ``o_valid`` is low in reset and high from the third cycle after
reset is released, and then stays high.

2. Ports
========

The ports are listed below. Configuration inputs come from the register unit
and follow the register layouts of section 5.

================= ===== ============================ =========================================
Port              Dir   Type                         Description
================= ===== ============================ =========================================
``i_clk``         in    logic                        clock
``i_rst_n``       in    logic                        synchronous reset, active low
``i_adc``         in    [LANES][ADC_W]               ADC samples, two's complement
``i_mode``        in    ``read_mode_e``              read-path mode from flw_sync
``i_hold``        in    logic                        hold from flw_sync (wedge or TA)
``i_cont``        in    logic                        continuation flag from flw_sync
``i_ctle``        in    [CTLE_W]                     CTLE code of the active zone
``i_cfg``         in    ``fe_cfg_t``                 ``FE_CFG`` register
``i_vga_load``    in    logic                        load ``VGA_INIT`` into the VGA code
``i_ta_en``       in    logic                        ``CTRL.TA_EN``
``i_ta_cfg``      in    ``ta_cfg_t``                 ``TA_CFG`` register
``i_err_valid``   in    logic                        error words from flw_eq valid
``i_base_err``    in    signed [ERR_IN_W]            baseline error from flw_eq (14 bits)
``i_gain_err``    in    signed [ERR_IN_W]            gain error from flw_eq (14 bits)
``o_vga_code``    out   [VGA_W]                      VGA gain code
``o_ctle_code``   out   [CTLE_W]                     CTLE boost code
``o_sample``      out   [LANES][FE_W]                corrected samples, two's complement
``o_valid``       out   logic                        samples valid
``o_mode``        out   ``read_mode_e``              ``i_mode`` of the samples on ``o_sample``
``o_hold``        out   logic                        ``i_hold`` of the samples on ``o_sample``
``o_cont``        out   logic                        ``i_cont`` of the samples on ``o_sample``
``o_ta``          out   logic                        TA flag or guard active
================= ===== ============================ =========================================

3. Sample path
==============

Each cycle has three register stages. The ADC word is registered as ``a``.
The corrected sample ``c`` is then formed in half ADC LSBs and registered, and
the output ``s`` is formed from ``c`` and the linear gain ``g`` (unsigned Q2.6)
and registered on ``o_sample``. A sample on ``i_adc`` at edge t is on
``o_sample`` after edge t+2, and ``FE_LATENCY`` = 2 in ``flw_fe_pkg`` gives
that latency to the top level. ``i_mode``, ``i_hold`` and ``i_cont`` pass
through the same three register stages to ``o_mode``, ``o_hold`` and
``o_cont``, so the next unit sees each sample with the mode and continuation
flag that flw_sync gave it at the ADC port. They reset to ``MODE_IDLE``, low
and low.

.. math::

   c = \mathrm{sat}_8(2a - \mathit{corr}), \qquad
   s = \mathrm{sat}_8\left(\left\lfloor \frac{c \cdot g + 32}{64} \right\rfloor\right)

``sat_8`` clamps to -128 to 127, so the rounding is half up. The correction
``corr`` and the loop correction ``corr_L`` are registers, updated every cycle
from the two loop accumulators and the TA term ``T`` of section 4.5 as

.. math::

   \mathit{corr_L} = \mathrm{sat}_8\left(\left\lfloor \frac{\mathit{off}}{2^{12}}
   \right\rfloor + \left\lfloor \frac{\mathit{base}}{2^{12}} \right\rfloor\right),
   \qquad
   \mathit{corr} = \mathrm{sat}_8\left(\left\lfloor \frac{\mathit{off}}{2^{12}}
   \right\rfloor + \left\lfloor \frac{\mathit{base}}{2^{12}} \right\rfloor + T\right)

using the values before the same edge. ``g`` is also a register, loaded every
cycle from the gain exponent ``G`` as given in section 4.3.

4. Loops
========

4.1 Freeze
----------

The loops are frozen when ``i_mode`` is ``MODE_HOLD``, ``i_hold`` is high or
``o_ta`` is high. A frozen loop keeps its accumulator. The VGA delay line of
section 4.3 keeps shifting when frozen, because the analog steps already
issued still arrive.

The offset loop learns only on the preambles of written sectors, as section
4.2 gives. With the read gate low the head can be over erased track, a servo
wedge or a write splice, none of which is DC-free. A DC-erased track in
perpendicular recording reads as a constant level as large as the peak of an
isolated transition. Inside a sector the decision-directed baseline loop
cancels the low-frequency content of the data, an erased level behind a missed
mark and the offset that wrong decisions leave. An offset loop that ran there
as well would correct the same level from a different error, and the
difference of the two accumulators would drift until one of them clamps.

4.2 Offset and baseline
-----------------------

Both accumulators are 20-bit signed (Q8.12 half LSBs) and clamp at their
limits. A lane-sum register ``E`` takes the sum of the eight ``c`` values at
every edge, and a second register takes the sum of their magnitudes, so both
lag ``c`` by one edge. Before an edge these registers hold the samples that
are on ``o_sample`` before the same edge, so ``o_mode`` is their mode (the
sample mode).

The offset loop runs where the signal is the preamble tone, which is DC-free
over the eight lanes of a cycle, and the baseline loop does not run. At every
edge that is not frozen and at which the sample mode is ``MODE_GAIN_ACQ`` or
``MODE_TIMING_ACQ``, the offset accumulator adds ``E`` as it is before that
edge:

.. math::

   \mathit{off} \leftarrow \mathrm{clamp}_{20}\left(\mathit{off} +
   \left\lfloor E \cdot 2^{12} / 2^{\mathtt{OFF\_SHIFT}} \right\rfloor\right)

The ADC words before the preamble carry the mode of the gate-low cycles, so
none of their sums is added. The sample mode is ``MODE_IDLE`` from reset until
the samples taken after reset reach ``o_sample`` (section 3), so no sum from
before reset is added either.

A second 20-bit register holds the carried offset, which is the value every
later sector starts from. At every edge at which the sample mode is
``MODE_DATA`` the carried offset takes the offset accumulator. Only a fragment
whose mark was found reaches ``MODE_DATA``, and the accumulator does not move
there, so the carried offset is the value learned over the preamble of that
fragment. The offset accumulator is loaded with the carried offset at the
entry edge of section 4.3 and at every edge at which ``i_mode`` is
``MODE_IDLE``, whether or not the loops are frozen. The load takes precedence
over the add. A preamble that no mark follows, such as erased track under the
gate or a read whose mark is missed, therefore leaves the carried offset as it
was, and so does the data field of every sector.

The baseline accumulator adds the baseline error of flw_eq in the same way, with
``BASE_SHIFT``, at edges where ``i_err_valid`` is high, the loops are not
frozen and ``i_mode`` is ``MODE_SYNC_SEARCH`` or ``MODE_DATA``. A positive
error raises the correction. The entry edge of section 4.3 clears it
(section 4.6).

The baseline error returns about 31 cycles after the correction that caused it
(front end, interpolator and equalizer), so the baseline loop must stay well
below one correction step per 30 cycles. At ``BASE_SHIFT`` 6 it oscillates by
about one NRZ unit on a read-back signal, and the reset value is therefore 9.
The loop cannot follow a thermal asperity, which section 4.5 corrects without
it.
At the reset ``OFF_SHIFT`` of 14 the offset loop removes 1/2,048 of the
remaining offset at every preamble edge, so it follows the analog front end
over some hundred sectors and the noise of one preamble moves it little.

The reset ``AMP_TARGET`` of 21 is the mean magnitude of the 0011 preamble at
PW50/T of 1.0 when an NRZ unit is 32 LSBs, which is the level the default
equalizer taps expect.

4.3 Gain acquisition and hand-back
----------------------------------

The acquisition starts at the edge where ``i_mode`` is ``MODE_GAIN_ACQ`` and was
not in the previous cycle (the entry edge). At the entry edge ``G`` is set to 0
(unity digital gain), the amplitude sum, the pending count, the tracking
accumulator and the VGA delay line are cleared. The amplitude is measured over
the samples that came with the entry mode, because the magnitude register
lags the ADC port by three edges (section 3). At each of the
``W = 4 * 2^GAIN_WIN`` edges from the third edge after the entry edge on, the
magnitude register is added to a 16-bit amplitude sum ``A``, or zero where
``o_valid`` is low. With the gate first seen high in cycle ``g``, the entry
edge is ``g + 1`` and the window holds the ADC words of cycles ``g + 1`` to
``g + W``, which are the first ``W`` words of the preamble. The window keeps
its length if the gate falls inside it. The logarithms are registered at the
edge after the last add, and the gain exponent is loaded at the edge after
that:

.. math::

   G = \mathrm{clamp}\left(L(\mathtt{AMP\_TARGET}) - L(A) + 32 \cdot
   (5 + \mathtt{GAIN\_WIN}),\ -128,\ 63\right)

``G`` is in units of 1/32 octave. ``L(v)`` is the logarithm used by the unit:
with ``k`` the position of the most significant one of ``v`` and ``f`` the five
bits below it (zero filled), ``L(v) = 32k + LOG[f]`` and ``L(0) = 0``, where
``LOG[f] = round(32 log2(1 + f/32))``. The linear gain is
``g = floor(EXP[G mod 32] / 2^(1 - floor(G/32)))`` with
``EXP[f] = round(128 * 2^(f/32))``. The tables are listed below.

=========== ==================================================================================================
Table       Entries f = 0 to 31
=========== ==================================================================================================
``LOG[f]``  0 1 3 4 5 7 8 9 10 11 13 14 15 16 17 18 19 20 21 22 22 23 24 25 26 27 27 28 29 30 31 31
``EXP[f]``  128 131 134 137 140 143 146 149 152 156 159 162 166 170 173 177 181 185 189 193 197 202 206 211 215 220 225 230 235 240 245 251
=========== ==================================================================================================

If ``o_ta`` is high at the entry edge or at any later edge up to the one that
would load ``G``, the amplitude was measured under a TA and nothing is loaded,
so ``G`` and ``P`` stay 0 and the sector is read with the VGA code it started
with. Otherwise the edge that loads ``G`` also sets the pending count
``P = G``. The unit assumes a VGA law of 32 codes per octave, rising with the
code. At every later edge that is not frozen and not inside a measurement or
gain load, a nonzero ``P`` moves the VGA code one step toward its sign, moves
``P`` one step toward zero, and pushes the step into the VGA delay line. A step pushed at edge t is subtracted from ``G`` at
edge t + ``VGA_DELAY`` + 1, so the digital gain gives back exactly what the
analog gain has taken over. If the VGA code is at 0 or 255 in the wanted
direction, ``P`` is cleared and the digital gain keeps the rest.

4.4 VGA tracking
----------------

In ``MODE_DATA``, when the loops are not frozen, ``P`` is zero, no measurement
or gain load runs and ``o_ta`` is low, each edge with ``i_err_valid`` adds the gain error
of flw_eq to a tracking accumulator. When the accumulator reaches ``+T`` the VGA
code is lowered by one, when it reaches ``-T`` it is raised by one (within 0 to
255), and in both cases the accumulator is cleared. ``T = 2^(12 + 2 TRK_SEL)``.
These steps do not pass through the delay line.

4.5 Thermal asperity
--------------------

A deviation register ``D`` takes at every edge the sum over the eight lanes of
``2a - corr_L``, less the background ``B``, without clamping, from the ``a``
values that form ``c`` at that edge and the values of ``corr_L`` and ``B``
before it. ``D`` is therefore the lane sum the samples would have without the
TA term, and a pop stays visible in it while it is being corrected. With
``TA_EN`` set, a low-pass accumulator (18-bit signed, clamped), a background
accumulator ``bk`` (22-bit signed, clamped) and the flag register are updated
at every edge from their values before it as

.. math::

   \mathit{lp} \leftarrow \mathit{lp} + D - L, \qquad
   L = \left\lfloor \mathit{lp} / 2^{\mathtt{TA\_LP\_SHIFT}} \right\rfloor

.. math::

   \mathit{bk} \leftarrow
   \begin{cases}
   \mathit{bk} + D & \text{if } i\_mode \text{ at the edge is MODE\_IDLE or MODE\_HOLD} \\
   0 & \text{otherwise}
   \end{cases}, \qquad
   B = \left\lfloor \mathit{bk} / 2^{\mathtt{TA\_LP\_SHIFT} + 3} \right\rfloor

where ``D`` counts as zero at the first two edges after reset, because its
``a`` values were not taken after reset.

Inside a sector the offset and baseline loops keep the lane sum near zero, and
``B`` is 0 for every ADC word that comes with a sector mode. With the read gate
low the offset loop holds (section 4.1), and the lane sum carries the level of
whatever passes under the head. Erased track reads as a constant level of
about 256 in ``D`` at unity gain, and a servo wedge or a write splice has a
level of its own. There ``B`` follows the level with a time constant eight
times that of the low-pass, so the flag, its release and its guard follow the
pop alone. A pop that rises within a few cycles is measured almost in full,
and a step in level, such as the start of erased track behind a sector,
reaches about three quarters of its height in ``L`` and then decays with the
background. The first preamble word after a gate rise comes with
``MODE_GAIN_ACQ``, so ``bk`` is cleared at the edge that takes it, and the
change from the gate-low level to the preamble leaves no step in ``D``.

The flag rises when ``|L| >= 8 * TA_THRESHOLD`` and stays high while
``|L| >= floor(8 * TA_THRESHOLD / 2^TA_RELEASE)``. When the flag falls, a guard
counter of ``8 * TA_GUARD`` cycles starts, and ``o_ta`` is high while the flag
or the guard is active. Clearing ``TA_EN`` clears the flag, the guard,
``lp`` and ``bk``.

While ``o_ta`` is high, the TA term ``T = floor(L / 8)`` enters ``corr``
(section 3), so the low-passed pop is subtracted from every lane, and the
loops are frozen (section 4.1). Otherwise ``T`` is 0. The correction is feed
forward, because ``D`` does not contain ``T``, and it follows the pop with the
time constant of the low-pass (8 cycles at the reset ``TA_LP_SHIFT``). The
release level lets the flag stay up until the pop has decayed to a quarter of
the threshold at the reset ``TA_RELEASE``, and the guard covers the rest of the
decay, so the correction that is left to the baseline loop when ``T`` drops to
0 is small.

The baseline loop is not sped up under a pop instead, because its error
returns 31 cycles after the correction. With a shift of 2 while ``o_ta`` is
high, a pop of four NRZ units mid-sector (``top_case_ta``) drives the
correction into a full-scale limit cycle of about 80 cycles, the lane sum
keeps the flag high for about 4,400 cycles, and the next sector's gain
acquisition measures the oscillation. No gain of that loop is both stable and
fast enough for a pop that decays over 40 to 150 cycles.

4.6 Sector start
----------------

Every gate rise starts a sector, or the next fragment of a split sector, from
the state below. The entry edge of section 4.3 sets ``G`` and ``P`` to 0 and
clears the amplitude sum, the VGA delay line, the tracking accumulator and the
baseline accumulator, and it loads the offset accumulator with the carried
offset. The baseline loop is decision directed and does not run
during acquisition, so a baseline that a failed sector left behind (wrong
decisions after a slip or a false mark) would otherwise offset the whole
preamble of the next sector.

The offset accumulator starts every sector from the carried offset, and the
VGA code carries over, because both follow the analog front end and not the
data. The carried offset has learned only over the preambles of fragments
whose mark was found (section 4.2), so an erased stretch, a read without a
mark and the data field of a failed sector leave nothing that a later
preamble inherits. A VGA code that a failed sector moved through tracking is
measured and taken up again by the gain acquisition, within the range of ``G``
(four octaves down, two up), as long as the preamble does not clip the ADC.
The TA flag, guard and low-pass carry over as
well, so that a pop that starts before the gate is still corrected, while
the background is cleared (section 4.5). Timing recovery and the sync
unit restart at the same gate rise as their sections describe.

5. Registers
============

The ``FE_CFG`` fields are listed below. The reset value of the register is
``0x12791580``.

=========== ============ ======= ==================================================
Bits        Field        Reset   Description
=========== ============ ======= ==================================================
7:0         VGA_INIT     0x80    VGA code after reset and after a write (section 6)
15:8        AMP_TARGET   0x15    target mean ``|s|`` of the preamble, FE LSBs
17:16       GAIN_WIN     1       measurement window of ``4 * 2^GAIN_WIN`` cycles
21:18       OFF_SHIFT    14      offset loop gain shift
25:22       BASE_SHIFT   9       baseline loop gain shift
29:26       VGA_DELAY    4       analog VGA response delay, cycles
31:30       TRK_SEL      0       VGA tracking threshold ``2^(12 + 2 TRK_SEL)``
=========== ============ ======= ==================================================

The ``TA_CFG`` fields are listed below. The reset value is ``0x00321030``.

=========== ============= ======= =================================================
Bits        Field         Reset   Description
=========== ============= ======= =================================================
7:0         TA_THRESHOLD  0x30    flag threshold on the low-passed lane mean
15:8        TA_GUARD      0x10    guard after the flag, in units of 8 cycles
19:16       TA_RELEASE    2       flag falls below the threshold shifted right by this
22:20       TA_LP_SHIFT   3       low-pass shift, background shift less 3
=========== ============= ======= =================================================

6. Reset
========

Reset clears the accumulators, the carried offset, both corrections, the TA state, the delay line
and the pipeline valid, and sets ``G`` to 0.
The sample registers (``a``, ``c``, ``o_sample``, ``E``, the magnitude sum and
``D``) are not reset, and ``o_sample`` is undefined while ``o_valid`` is low.
The loops ignore those registers until they hold samples taken after reset
(sections 4.2, 4.3 and 4.5), so that no accumulator depends on their values
in reset.
``o_ctle_code`` is a register that follows ``i_ctle`` one cycle later outside
reset.

In reset the VGA code takes the reset value of ``VGA_INIT`` (0x80) and
``o_ctle_code`` the reset value of zone 0's CTLE field (6). Both are constants
of the unit, not the register bank's outputs, because the bank takes its own
reset values at the same edge and would pass on old values in the first reset
cycle.

A write of ``FE_CFG`` with byte 0 enabled loads ``VGA_INIT`` into the VGA code
at the edge after the access phase. The register unit raises ``i_vga_load``
for that one cycle, in which ``i_cfg`` already holds the new field. The load
wins over a hand-back or tracking step at the same edge, and the loops then go
on from the loaded code. Firmware uses it to set the starting gain of a head
or zone with the read gate low. A load during a sector moves the gain that the
acquisition has measured, so the sector can fail.
