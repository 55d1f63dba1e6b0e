..
   ===========================================================================
   unit_det.rst : detector unit, bit-exact algorithm
   ===========================================================================

==============================
Detector (flw_det)
==============================

1. Design
=========

flw_det is a max-log-MAP detector on a 16-state trellis with pattern-dependent
noise prediction. It reads the equalized samples of one sample array and, on a
later pass, the decoder's extrinsic values from the sector's LLR array, and
writes one channel-form LLR field per bit back into the same LLR array.

Eight engines run in lockstep. Engine e (0 to 7) owns the contiguous segment
of bits 4,608e to 4,608e + 4,607 (block columns 18e to 18e + 17). Each engine
works at radix 4, two bits per cycle, and runs three recursions at once: a
forward recursion, a backward acquisition over the next 64-bit window and a
backward recursion over the window before. The forward metrics of one window
are kept in a per-engine 1R1W RAM of 32 words of 224 bits.

State metrics are kept modulo 2^14, so the recursion holds no normalization.
Each radix-4 step is a single-cycle loop that adds, selects the smallest of
four candidates with six parallel comparisons and a one-hot select, and
registers the result. A step that starts a window has its initial metrics
loaded into that register in the cycle before, so the start select follows
the comparisons and its control has the whole cycle to arrive. The branch metrics are formed in a four-stage pipeline ahead of
each recursion: input register, whitened error, pattern weight, and branch
cost with the radix-4 sum.

The acquisition only has to bring the backward metrics close to their
steady state, so its branch costs are formed without noise prediction and
with one scale for all patterns (section 2.2). Its cost then depends on three
bits of the branch, so its unit forms 8 costs per bit where the forward and
backward units form 32, and its metrics are equal in the four states that
share their two newest bits.

1.1 Storage
-----------

The storage of the detector is listed in the table below. Only the forward
metrics exceed 4,096 bits per instance, so they alone sit behind the RAM
wrapper. Every other store is built from flops.

================== ========= ======= ======= ===========================================
Store              Instances Depth   Width   Content
================== ========= ======= ======= ===========================================
Forward metrics    8         32      224     16 metrics of 14 bits, one word per bit pair
Capture register   8         1       652     66 samples and 64 a-priori values
Acquisition stack  8         1       652     66 samples and 64 a-priori values
Forward stack      8         32      20      two samples and two a-priori values
Backward stack     8         32      20      two samples and two a-priori values
Next-segment copy  8         1       256     a-priori values of the next segment
Window output      8         2       320     assembly and hold of one window
================== ========= ======= ======= ===========================================

The forward metrics hold 57,344 bits of SRAM in all.

1.2 Window store
----------------

Every recursion reads its bit pair at a fixed place in the window store, the
top of a stack or one of its two ends, so no store is read through an
address multiplexer. The acquisition reads each
window first, the forward recursion a period later and the backward
recursion a period after that, and each hands the pairs it reads to the
next. The passage of window w through the store of one engine is given in
the table below, with the periods of section 3.2 counted at the steps. The
reads run four cycles, the depth of the branch-metric pipeline, ahead of
the steps.

The backward recursion runs two cycles behind the periods. Its steps over
window w fall in cycles 2 to 31 of period w + 1 and cycles 0 and 1 of period
w + 2, and its reads in cycle 30 of period w to cycle 29 of period w + 1.
The lag is needed because pair 31, which is read first, takes the entry that
is pushed in cycle 30 of period w.

.. list-table:: Passage of one window
   :header-rows: 1
   :widths: 20 20 60

   * - Store
     - Holds window w
     - Written and read
   * - Capture register
     - from its arrival in period w - 2 to the arrival of window w + 1
     - written whole, with the last two samples of window w - 1 ahead of its
       own 64
   * - Acquisition stack
     - period w - 1
     - loaded whole from the capture register in the cycle before the first
       acquisition read of the window, then shifted by one pair a cycle, so
       that its top holds the pair that the acquisition reads (pair 31 first)
   * - Forward stack
     - periods w - 1 and w
     - pushed with each pair as the acquisition reads it, and popped in bit
       order by the forward recursion
   * - Backward stack
     - periods w and w + 1, and cycles 0 and 1 of period w + 2
     - pushed with each forward pair two cycles after its read, and popped
       last pair first by the backward recursion

A stack of 32 entries serves two windows at once because it turns round
every period. In one period it is pushed at entry 0 and read at entry 31 while
it shifts up, and in the next it is pushed at entry 31 and read at entry 0
while it shifts down, so the pair pushed last in a period is the first read
in the next. A forward stack entry holds the two samples of its pair, and the
two samples before the pair come from a register of the pair read before.

The backward stack is pushed in every cycle, and an entry holds the two
samples before its pair, taken from that register. The two samples of the
pair itself come from the entry read the cycle before. For pair 31 they come
from the entry pushed in the same cycle, two cycles after the forward read
of pair 0 of the next window, when the register still holds pair 31. The
register changes only on a forward read, so after the last forward read of
a pass (pair 31 of window 71) the push in cycle 30 of period 71 still
carries the samples of that pair. The last two bits of the segment are
therefore detected from their own samples, although no forward read of
window 72 takes place.

The forward warm-up window w = -1 never passes the acquisition. It goes from
the capture register straight into the forward stack when window 0 arrives,
and the register of the earlier samples is cleared at the same time.

2. Arithmetic
=============

2.1 Conventions
---------------

Bit k of the sector has the NRZ value A(k) = 2b(k) - 1 and the equalized
sample y(k), a signed 6-bit value with 8 LSBs per NRZ unit. An LLR is positive
toward a zero bit. All shifts written ``>>`` are arithmetic (floor), and
sat(x, lo, hi) clamps x to the range lo to hi. The trellis state at boundary t
(after bits 0 to t - 1) is the 4-bit number s = {b(t-1), b(t-2), b(t-3),
b(t-4)}, with b(t-1) in bit 3. A branch at bit t is the 5-bit index
B = {b(t), s}, and its pattern is p = B[4:1].

The sector snapshot gives the target taps G1 and G2 (signed Q2.5) and, for each
pattern p, the predictor taps P1(p) and P2(p) (signed Q1.6), the
inverse-variance scale S(p) (unsigned Q2.6) and the bias W(p) (unsigned
integer). The three scale fields of ``DET_CFG`` are listed in section 4.

2.2 Branch cost
---------------

The ideal sample of three bits in 1/32 units is

   I(x2, x1, x0) = 32 A(x2) + G1 A(x1) + G2 A(x0)

and the branch constant of branch B, in 1/2,048 units, is

   C(B) = 64 I(B[4:2]) + P1(p) I(B[3:1]) + P2(p) I(B[2:0]).

The 32 constants are computed once per pass from the snapshot. For bit t and
branch B the cost is formed in the steps below.

#. F(p) = 64 y(t) + P1(p) y(t-1) + P2(p) y(t-2).
#. w = sat((4 F(p) - C(B)) >> 7, -128, 127), the whitened error in 1/16 units.
#. v = min(abs(w) S(p) >> 6, 127), where the product is taken of the magnitude.
#. cost = min((v * v >> 4) + W(p), 511).
#. cost = 0 when bit t lies in the erasure span.

The scale S(p) weights the error before it is squared, so S(p) is programmed as
the square root of the pattern's inverse variance. With S(p) = 1/(sigma
sqrt(2)) the cost is 16 times the Gaussian metric in nats. Samples before the
first bit of a forward chain (section 2.4) are taken as zero. Every other
recursion uses the stored samples of the two bits before its window.

The acquisition cost follows the same steps with P1(p) = P2(p) = 0 and
W(p) = 0, and with S(p) replaced by the mean scale S_A, the sum of S(p) over
the 16 patterns shifted right by 4. F is then 64 y(t), the constant is
64 I(B[4:2]) and the error is w = sat((4 y(t) - I(B[4:2])) >> 1, -128, 127).
With zero predictor taps, zero biases and equal scales the acquisition cost
equals the branch cost.

2.3 A-priori value
------------------

On a first pass the a-priori value of every bit is La = 0. On a later pass the
decoder-form field of bit t gives the 4-bit two's complement extrinsic e(t)
(bits 3:0, -8 to 7), and La = e(t) * K_AP, where K_AP is the a-priori scale.
The a-priori cost adds max(La, 0) to every branch with b(t) = 1 and
max(-La, 0) to every branch with b(t) = 0. The a-priori value is used inside
the erasure span as well. The radix-4 branch metric is the sum of the costs of
its two bits, which is at most 2,030.

2.4 Recursions and windows
--------------------------

The forward metric alpha and the backward metric beta follow the usual min-sum
recursions over the branch costs:

   alpha(t+1, {b, s[3:1]}) = min over s[0] of alpha(t, s) + cost(t, {b, s})

   beta(t, s) = min over b of cost(t, {b, s}) + beta(t+1, {b, s[3:1]})

The radix-4 step is two of these steps, and min is exact, so the hardware's
radix-4 result equals two radix-2 steps. Every initial metric below is zero in
all 16 states.

The windows of engine e are numbered w = 0 to 71, and window w covers bits
4,608e + 64w to 4,608e + 64w + 63. The metrics are started as follows.

#. Forward: engine 0 starts at boundary 0. Every other engine starts at
   boundary 4,608e - 64 and runs through the last window of the previous
   segment (the forward warm-up) into its own segment.
#. Backward over window w: beta at the window's end boundary is the result of
   a backward acquisition on the acquisition costs that starts at zero at the
   end boundary of window w + 1 and runs over window w + 1. For engines 0 to 6 the acquisition after
   window 71 runs over the first window of the next segment. For engine 7
   beta at boundary 36,864 is zero.

All recursions use the a-priori values as they were in the LLR array at the
start of the pass. This includes the first window of the next segment, which
each engine copies at pass start before the next engine rewrites it.

2.5 Metric width
----------------

Metrics are held modulo 2^14 and compared by the sign of their 14-bit
difference. Every branch cost is at most 1,015, so the spread of 16 state
metrics is at most 4,060, the spread of the four candidates of a radix-4 step
at most 6,090, and the spread of alpha + beta at most 8,120. All are below
2^13, so the modulo results are exact.

2.6 Output value
----------------

At each even boundary t inside window w (t = 4,608e + 64w + 2 to
4,608e + 64w + 64) the a-posteriori values of bits t - 1 and t - 2 are formed
from M(s) = alpha(t, s) + beta(t, s):

   L(t-1) = min over s[3] = 1 of M(s) - min over s[3] = 0 of M(s)

   L(t-2) = min over s[2] = 1 of M(s) - min over s[2] = 0 of M(s)

For each bit k, with the values of section 2.3, the field is formed as follows.

#. The extrinsic value is x = L(k) - La(k).
#. The detector part is D = 0 inside the erasure span. Otherwise it is
   D = sign(x) * min((min(abs(x), 255) * K_EXT + 32) >> 6, 15), rounding half up
   on the magnitude.
#. On a later pass the decoder part is E = sign(e) * ((abs(e) * K_DEC + 4) >> 3),
   with K_DEC in eighths and rounding half up. On a first pass E = 0.
#. z = sat(D + E, -15, 15).
#. The field is {h, abs(z)}, where h = 1 when z < 0, and when z = 0 h = 1 exactly
   when L(k) < 0.

Inside the erasure span a first pass therefore writes magnitude 0 with the
detector's own decision, and a later pass writes the scaled decoder extrinsic
alone.

3. Interfaces
=============

3.1 Ports
---------

The ports of flw_det are listed in the table below. Types are those of
``flw_pkg``.

==================== ====== =================== ==============================================
Port                 Dir    Type or width       Description
==================== ====== =================== ==============================================
``i_clk``            in     1                   clock
``i_rst_n``          in     1                   synchronous reset, active low
``i_start``          in     1                   start a pass, one cycle
``i_cmd``            in     ``det_cmd_t``       pass command, sampled with ``i_start``
``i_ext_scale``      in     8                   K_EXT, ``DET_CFG[7:0]``
``i_apriori_scale``  in     6                   K_AP, ``DET_CFG[13:8]``
``i_dec_scale``      in     4                   K_DEC, ``DET_CFG[19:16]``
``i_stop``           in     1                   finish early, one cycle
``o_busy``           out    1                   high from the cycle after ``i_start`` to ``o_done``
``o_done``           out    1                   one cycle, the array acknowledgement
``o_sample_req``     out    ``sample_req_t``    sample array reads, ``we`` always 0
``i_sample_rdata``   in     1,536               row data, ``BUF_READ_LATENCY`` after the read
``o_llr_req``        out    ``llr_req_t``       LLR array reads and quarter writes
``i_llr_rdata``      in     1,280               row data, ``BUF_READ_LATENCY`` after the read
==================== ====== =================== ==============================================

The scale inputs are sampled with ``i_start`` and hold for the pass. Every
output is a function of flops only.

3.2 Array accesses
------------------

A window is one quarter of a row. Window w of engine e is quarter w mod 4 of
block column 18e + floor(w / 4). The detector reads a sample row only whole and
takes one quarter from it. It reads an LLR quarter (``rd_quarters`` one-hot)
only on a later pass, and writes every LLR window as one quarter, with the 64
fields repeated in all four quarters of ``wr_data``.

The pass is divided into periods of 32 cycles, numbered from -2. Period -2
starts in the cycle after ``i_start``. The table below gives the requests of
engine e in cycle c of period P. Requests for a window outside the sector
(before bit 0 or after bit 36,863) are not issued, and the engine uses zeros.

============ ============= ==================================================
Cycle c      Port          Request
============ ============= ==================================================
e            sample, LLR   window P + 2 (P = -1 to 70), window -1 (P = -2)
8 + e        sample, LLR   window 0 (P = -2 only)
9 + e        LLR write     window P - 2 (P = 2 to 73)
16 + e       LLR read      first window of the next segment (P = -2 only)
============ ============= ==================================================

A read and a write therefore never share a cycle. No LLR field of the segment
is read after the engine has written it, and the first window of the next
segment is read before the next engine writes it.

3.3 Pass timing
---------------

A pass runs the forward recursion in periods -1 to 71 and the acquisition in
periods 0 to 71. The backward recursion runs two cycles behind (section 1.2),
from cycle 2 of period 1 to cycle 1 of period 73. The fields of window 71
leave the output stages in cycle 6 of period 73, are held in cycle 7 and are
written in cycle 9 + e. The last write is issued in cycle 16 of period 73,
and ``o_done`` is asserted
``BUF_READ_LATENCY`` cycles later. With ``i_start`` in cycle 0, the last write
is in cycle 2,417 and ``o_done`` in cycle 2,420, on every pass.

``i_stop`` is honoured while ``o_busy`` is high, up to the cycle before the
last write, and has no effect after it. A request already on the port in the cycle of ``i_stop`` completes, no
further request is issued, and ``o_done`` is asserted ``BUF_READ_LATENCY``
cycles after the cycle of ``i_stop``. Windows already written hold the values
of section 2.6, and every other field keeps its old content. ``i_start`` must not be
asserted while ``o_busy`` is high. ``o_busy`` counted over cycles gives the
``DET_BUSY`` statistic.

4. Registers
============

``DET_CFG`` holds the three scales below. The reset value of the decoder
scale gave the fewest failed sectors of the floating-point model at its 1e-2
point, measured with ``make errate-kdec``.

======= ========== ======= ===================================================
Bits    Name       Reset   Content
======= ========== ======= ===================================================
7:0     K_EXT      0x08    output scale of the extrinsic, unsigned Q2.6
13:8    K_AP       8       a-priori scale, metric units per decoder LLR unit
19:16   K_DEC      1       share of the decoder extrinsic, unsigned, eighths
======= ========== ======= ===================================================

5. Verification
===============

The unit testbench (``make test-det_unit``, seeds 1 to 3) compares every
written field with a behavioral model in the testbench. The model follows
section 2 with plain integers, radix-2 steps and no modulo arithmetic, and
shares no code with the RTL. The buffer ports are modelled as arrays with
``BUF_READ_LATENCY``. The passes below are run on each seed, with random
targets, predictors, scales, samples and LLR contents.

.. list-table:: Testbench passes
   :header-rows: 1
   :widths: 30 70

   * - Pass
     - Checks beyond the field comparison
   * - First pass, matched settings
     - zero predictors, equal scales and low noise, at most 36 wrong hard
       decisions against the written bits
   * - First pass, noisy and uniform samples
     - pass length of 2,420 cycles, every window written exactly once
   * - Later passes
     - a-priori input and decoder part, on the detector's own output and on
       random extrinsic values
   * - Erasure spans
     - across a segment boundary, on a whole window, at the first and the
       last bit, inside windows and over the last windows of a segment
   * - Stop and reset
     - ``o_done`` exactly ``BUF_READ_LATENCY`` cycles after ``i_stop``, a
       stop after the last write, a reset in mid-pass and a start in the first
       cycle after the reset

Every pass also checks that ``o_busy`` covers the pass exactly and that no
request is made while the detector is idle. The concurrent assertions of
flw_det check that a read and a write never share a cycle, that quarter
selects are one-hot and rows in range, that no request follows ``o_done``
and that the branch constants are ready before the first branch metric.
Those of each engine check that the window stores load and turn round only
between windows.
