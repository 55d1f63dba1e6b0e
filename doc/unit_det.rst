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
writes one channel-form LLR field per bit back into the same LLR array. On a
training pass it reads the samples and decoded bits of a corrected sector and
adapts a working set of noise predictors by LMS, which the register block
writes into the active predictor set (section 2.7).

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
Trainer set        1         16      82      working predictor set (section 2.7)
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

2.7 Predictor training
----------------------

The trainer adapts a working set of the 16 predictors to the noise of
decoded sectors by LMS, and hands the set in register form to the register
block. It sees the bits of a training pass (section 3.4) one per cycle, in
bit order, and makes at most one update per bit. The working set of pattern
p is listed in the table below.

========== ======= ============================ =====================================
Field      Width   Content                      Register value
========== ======= ============================ =====================================
T1(p)      20      tap P1, signed, 2^-18 units  ``p1`` = T1(p) >> 12
T2(p)      20      tap P2, signed, 2^-18 units  ``p2`` = T2(p) >> 12
V(p)       25      variance, 2^-19 NRZ^2 units  none
S(p)       8       scale, unsigned Q2.6         ``inv_scale`` = S(p)
W(p)       8       bias, unsigned               ``bias`` = W(p)
F(p)       1       V(p) not formed since load   none
========== ======= ============================ =====================================

A load sets, for every pattern, T1(p) = 4,096 P1 + 2,048 and
T2(p) = 4,096 P2 + 2,048 from the taps of the loaded set, so that the
register taps read back unchanged. The working taps thus carry an offset of
half a register step, and the register tap T >> 12 is (T - 2,048) / 4,096
rounded to nearest. S(p) and W(p) take the loaded scale and bias and F(p) is
set. While F(p) is set the variance of pattern p is taken as 256 R(S(p)),
where R(0) = 129,032 and, for S = 1 to 255,

   R(S) = min(floor((2^23 + S^2) / (2 S^2)), 129,032),

which is 2^22 / S^2 rounded to nearest in 2^-11 NRZ^2 units. R(64) is 1,024
(0.5 NRZ^2).

Bit k of a training pass has the sample y(k) and the decoded bit b(k), which
is bit 4 of its LLR field. Its noise sample, in 1/32 units with I of section
2.2 under the pass's target, is

   n(k) = sat(4 y(k) - I(b(k), b(k-1), b(k-2)), -128, 127).

A noise sample is used only by the trained bits k to k + 2, so no bit before
bit 0 is ever needed.

Bit k is trained when k is 4 or more and none of the bits k - 4 to k lies in
the erasure span. The first four bits of the sector and the first four bits
after the span lack the predecessors that the noise samples need and are
skipped, and so is every bit of the span. A trained bit k with pattern
p = {b(k), b(k-1), b(k-2), b(k-3)} (b(k) in bit 3, the pattern B[4:1] of
section 2.1) is processed in the steps below. The rounding used in them is

   rne(x, s) = (x + 2^(s-1) - 1 + x[s]) >> s for s > 0, and rne(x, 0) = x,

where x[s] is bit s of x in two's complement. This is x / 2^s rounded to
nearest with ties to even.

#. The prediction uses the register taps Q1 = T1(p) >> 12 and
   Q2 = T2(p) >> 12 as they stand after the updates of the trained bits up to
   k - 2. The update of bit k - 1 is still in the pipeline and is not seen
   here.
#. E = 64 n(k) + Q1 n(k-1) + Q2 n(k-2), in 1/2,048 units. The fine error is
   f = sat(E >> 3, -2,048, 2,047), in 1/256 units, and the whitened error is
   e = f >> 4, in 1/16 units (-128 to 127), which equals
   sat(E >> 7, -128, 127). While no noise sample saturates, E equals
   4 F(p) - C(B) of section 2.2 for the branch of the decoded bits, so e is
   the detector's whitened error w.
#. T1(p) = sat(T1(p) - rne(f n(k-1), TAP_STEP), -524,288, 524,287) and
   T2(p) = sat(T2(p) - rne(f n(k-2), TAP_STEP), -524,288, 524,287). This is
   P = P - mu e n with mu = 2^-(TAP_STEP + 5).
#. With a = min(abs(e), 127) and V0 = 256 R(S(p)) when F(p) is set and V(p)
   otherwise, V(p) = V0 + rne(2,048 a^2 - V0, VAR_STEP) and F(p) is cleared.
   The average of the squared error has the weight 2^-VAR_STEP and stays
   within 0 to 33,032,192 without saturation.
#. S(p) and W(p) are taken from the table variance U = V(p) >> 8, in
   2^-11 NRZ^2 units. When U is below 64, S(p) = 255 and W(p) = 0. Otherwise,
   with the leading one of U at bit x (6 to 16) and m the four bits below it
   (bits x - 1 to x - 4), S(p) and W(p) are the entries (x, m) of the tables
   below.

Steps 3 to 5 start from the values that the update of the previous trained
bit of the same pattern left, however close it came, so no update is lost.
Only the prediction of step 1 lags, by one bit. A delayed update of this kind
settles on the same mean taps as an immediate one, and the lag only lowers
the largest step at which the loop is stable.

The working taps hold 12 bits below the register step and are moved by the
product of the fine error, so the quantum of step 3 is 1/4,096 of a register
step and small products of quiet, correlated patterns still move the taps.
The rounding to nearest even has no mean bias.
The prediction itself uses the register taps, so e is exactly the error that
the detector will see.

The variance holds 8 bits below the table unit, so it is a leaky average of
2,048 a^2 with no floor. For a constant input it settles within
2^(VAR_STEP - 9) table units, two units at the reset ``VAR_STEP`` of 10.
The floor of E >> 7 adds about 8/3 units, so white noise of sigma NRZ trains
U to about 2,048 sigma^2 + 8/3.

The trained scale follows the inverse of the noise sigma of its pattern.
With S(p) = 2,048 / sqrt(U) an error of r sigma has the cost 8 r^2 + W(p) in
step 4 of section 2.2, so the cost reaches its limit of 511 at an error of
8 sigma whatever the scale (7.5 sigma at the largest bias of 61). A scale
of 180 thus saturates at an error of 2 NRZ because its sigma is 0.25 NRZ.
The cost range is 32 nats, twice the clamp of 255 (16 nats) on the
extrinsic value of section 2.6, and the metric width of section 2.5 does not
depend on the scale. The scale table is therefore not capped below 255. A
cap would under-weight the quiet patterns against the noisy ones, which is
what the pattern-dependent scale is for. Below U = 64 (sigma of 0.18 NRZ)
the scale stays at 255, so the costs of such patterns are lower than their
likelihood and the detector is more cautious there.

The tables are generated by ``scripts/gen_train_tables.py``, which also
writes them into the RTL package ``flw_det_train_pkg``. Entry (x, m) is taken
at the centre of its interval, Vc = 2^x (1 + (m + 0.5) / 16), with
S = min(round(2,048 / sqrt(Vc)), 255), the square root of the inverse
variance in the form of section 2.2, and W = round(8 ln(Vc / 64)), the
log-variance term of the cost, which is zero at the smallest variance that
the scale can hold. The scale is given in the first table and the bias in
the second, with x by row and m by column.

=====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
x         0     1     2     3     4     5     6     7     8     9    10    11    12    13    14    15
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
6       252   245   238   232   226   221   216   211   207   203   199   195   192   189   185   182
7       178   173   168   164   160   156   153   149   146   143   141   138   136   133   131   129
8       126   122   119   116   113   110   108   106   103   101    99    98    96    94    93    91
9        89    87    84    82    80    78    76    75    73    72    70    69    68    67    66    65
10       63    61    60    58    57    55    54    53    52    51    50    49    48    47    46    46
11       45    43    42    41    40    39    38    37    37    36    35    35    34    33    33    32
12       32    31    30    29    28    28    27    26    26    25    25    24    24    24    23    23
13       22    22    21    20    20    20    19    19    18    18    18    17    17    17    16    16
14       16    15    15    14    14    14    13    13    13    13    12    12    12    12    12    11
15       11    11    11    10    10    10    10     9     9     9     9     9     8     8     8     8
16        8     8     7     7     7     7     7     7     6     6     6     6     6     6     6     6
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

=====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
x         0     1     2     3     4     5     6     7     8     9    10    11    12    13    14    15
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
6         0     1     1     2     2     2     3     3     3     4     4     4     5     5     5     5
7         6     6     7     7     8     8     8     9     9     9    10    10    10    10    11    11
8        11    12    12    13    13    13    14    14    14    15    15    15    16    16    16    17
9        17    17    18    18    19    19    19    20    20    20    21    21    21    22    22    22
10       22    23    23    24    24    25    25    25    26    26    26    27    27    27    27    28
11       28    28    29    29    30    30    30    31    31    31    32    32    32    33    33    33
12       34    34    34    35    35    36    36    36    37    37    37    38    38    38    38    39
13       39    40    40    40    41    41    42    42    42    43    43    43    43    44    44    44
14       45    45    46    46    46    47    47    47    48    48    48    49    49    49    50    50
15       50    51    51    51    52    52    53    53    53    54    54    54    55    55    55    55
16       56    56    57    57    57    58    58    59    59    59    59    60    60    60    61    61
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

The working set is loaded from ``i_pred_active`` in every cycle in which
``i_train_load`` is high. It has no reset of its own. The register block
holds ``i_train_load`` high during reset, so the working set leaves reset
with the reset predictors. A load in a training pass, from the cycle after its
``i_start`` up to and including the cycle of its ``o_done``, ends its updates.
Updates still in the pipeline are dropped, and no later bit of the pass is
trained on, so the working set leaves the pass as loaded. A load in the cycle
of ``i_start`` comes before the pass.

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
``i_train_cfg``      in     ``train_cfg_t``     ``TAP_STEP`` and ``VAR_STEP``, other fields unused
``i_pred_active``    in     ``predictor_set_t`` active predictor set, loaded on ``i_train_load``
``i_train_load``     in     1                   load the working set
``i_train_taken``    in     1                   the trained set was taken at a boundary
``o_train_pending``  out    1                   trained updates wait for a write-back
``o_train_set``      out    ``predictor_set_t`` the working set in register form
==================== ====== =================== ==============================================

The scale inputs are sampled with ``i_start`` and hold for the pass, and so
are the step sizes of ``i_train_cfg`` for a training pass. Every output is a
function of flops only.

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

3.4 Training pass
-----------------

A pass whose command has ``train`` set is a training pass. It reads rows 0 to
R - 1 of both arrays, where R is ``train_rows`` (1 to 144), and writes
nothing. Of the command it uses only the target and the erasure span. With
``i_start`` in cycle 0, row j is read in cycle 1 + 256 j, on the sample port
and on the LLR port with all four quarters. The read data hold until the next
read returns (see the sector buffer specification, section 3.1), and the
trainer takes field i of the row in cycle 4 + 256 j + i. ``o_busy`` is high
from cycle 1. ``o_done`` is asserted in cycle 256 R + 8, and the last update
is complete at the end of that cycle. A training pass of 8 rows lasts 2,056
cycles and one of 144 rows 36,872 cycles.

``i_stop`` in cycle c of a training pass, while ``o_busy`` is high, leaves the
rows read in cycles up to c, so the pass reads R' = min(R, floor((c - 1) / 256)
+ 1) rows and ends in cycle 256 R' + 8, as a pass of R' rows would. Every bit
of those rows is processed. ``o_done`` thus follows ``i_stop`` by at most 263
cycles, and by at least 8 when the stop shortens the pass. A stop in the
cycle of ``o_done`` or after the last row read has no effect.

``o_train_pending`` rises in the cycle after ``o_done`` of a training pass
that made at least one update and had no load from the cycle after its
``i_start`` to its ``o_done``. It falls in the cycle after a cycle with
``i_train_taken`` or ``i_train_load`` high. From the cycle after ``i_start``
of a training pass to its ``o_done``, ``o_train_pending`` is held low, so
that a write-back never takes a set that a pass is changing. The pending
updates of an earlier pass are then written after the running one.
``o_train_set`` is the working set in register form (section 2.7), and it
changes only in a training pass and at a load.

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

The channel cost, and with it the extrinsic value, grows with the square of
the predictor scales. Trained scales are usually well above the reset scale
of 64, so K_EXT is to be lowered by about (64 / S)^2 for the mean trained
scale S, to keep the output range that the reset predictors gave.

The step sizes of the trainer are fields of ``TRAIN_CTRL``, given below. A
write acts from the next training pass, because they are sampled with its
``i_start``.

======= ========== ======= ===================================================
Bits    Name       Reset   Content
======= ========== ======= ===================================================
7:4     TAP_STEP   4       tap step, mu = 2^-(TAP_STEP + 5)
11:8    VAR_STEP   10      weight of the variance average, 2^-VAR_STEP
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
request is made while the detector is idle, and that detector passes leave
the trainer's working set and ``o_train_pending`` unchanged.

The training testbench (``make test-det_train``, seeds 1 to 3) runs the
training passes listed below on random targets, step sizes and samples. It
compares ``o_train_set`` and ``o_train_pending`` after every pass with the
trainer of the C model over DPI and with a model of its own, which follows
section 2.7 with plain integers and computes the tables from their formulas.
The buffer model holds its read data until the next read returns. Every pass
checks the rows read and their cycles, that nothing is written, the cycle of
``o_done`` and that ``o_train_pending`` stays low during the pass.

.. list-table:: Training passes
   :header-rows: 1
   :widths: 30 70

   * - Pass
     - What it exercises
   * - Back-to-back updates
     - all bits one or all zero, so that every update follows one of the
       same pattern, and bit periods of two and three bits
   * - Passes
     - one row to 144 rows, erasure spans at the start, inside a row, over a
       row boundary and over the whole pass, uniform samples, a load of a
       random set before a pass, and taps loaded at either rail and trained
       with ``TAP_STEP`` 0 into saturation
   * - Stop
     - ``i_stop`` in a read cycle, in the cycle before a read, in the first
       cycle, in mid-row, after the last read and in the cycle of ``o_done``
   * - Load
     - ``i_train_load`` in mid-pass, in the cycle after ``i_start`` and in
       the cycle of ``o_done``, each of which ends the pass's updates
   * - Reset
     - reset in mid-pass with updates pending, and a training pass started
       in the first cycle after the reset

The concurrent assertions of flw_det check that a read and a write never
share a cycle, that quarter selects are one-hot outside a training pass and
rows in range, that no request follows ``o_done`` and that the branch
constants are ready before the first branch metric. Those of each engine
check that the window stores load and turn round only between windows.
Those of the trainer check that it writes only in a training pass, that the
variance stays in range, that the pipeline is empty at ``o_done`` and that
``o_train_set`` holds still outside training passes and loads.

6. Implementation
=================

The detector and its trainer are synthesized for the ASAP7 regular-Vt cells
at the slow corner and a clock of 2,500 ps, and 125 ps of the slack is kept
for layout. The results are given in the table below.

=============== ========== ======== ========= ========== ==============================
Top             Area (um2) Cells    Registers Slack (ps) Make target
=============== ========== ======== ========= ========== ==============================
flw_det_train   1,075.1    7,545    1,486     132        ``make synth-flw_det_train``
flw_det         95,923.6   671,242  73,265    127        ``make synth-flw_det``
=============== ========== ======== ========= ========== ==============================

The working set holds 1,312 of the trainer's registers and the pipeline the
rest. The latest path of the trainer runs from the fine error through the tap
update and its forwarding into the tap read of the next bit. The latest path
of the detector lies outside the trainer, from the pass control into a
backward branch metric of engine 1.

The trainer is laid out alone at the slow (WC) and fast (BC) corners with
``make pnr-flw_det_train``. It has 8,924 cells without fill and tap cells,
every net is routed and the router leaves no DRC violation. Its slacks are
given in the table below.

======  ================  ===============
Corner  Setup slack (ps)  Hold slack (ps)
======  ================  ===============
WC      381.8             54.9
BC      1,449.3           24.9
======  ================  ===============

The routed netlist is proved equivalent to the RTL from reset by
``make equiv-flw_det_train EQUIV_ROUTED=1``.
