==============================
Sector buffer (flw_buf)
==============================

1. Design
=========

flw_buf holds three slots. Each slot has a sample array and an LLR array, and
the two are owned separately. flw_sched writes the owner of every array, and
flw_buf connects each array to the port of its owner. A unit addresses rows
only and never names a slot, because it owns at most one array of each kind at
a time.

While a multi-read averaging session is open, the last slot (slot 2) is the
accumulator. Its two arrays hold the sum of the averaged reads, and the merge
engine (``flw_buf_merge``, section 4) adds each averaged read into them.

Every array is built from single-port RAMs through the project's RAM wrapper.
The sample array is one RAM of 144 rows. The LLR array is split by row parity
into an even and an odd bank, and each bank into four quarter-row RAMs, so that
a read and a write of one port can share a cycle when they touch different
RAMs. The RAMs are listed in the table below. The wrapper builds each sample
RAM from six 256x256 macros and each LLR quarter from five 128x64 macros, as
given in the Common blocks specification, section 4.

============= ========= ======= ======= ========= ==========
Array         Per slot  Depth   Width   Address   Bits, all
============= ========= ======= ======= ========= ==========
Samples       1         144     1,536   row       663,552
LLR quarters  8         72      320     row / 2   552,960
============= ========= ======= ======= ========= ==========

Quarter ``q`` of row ``j`` holds fields ``64q`` to ``64q + 63`` of the row, and
it sits in word ``floor(j / 2)`` of RAM (bank ``j mod 2``, quarter ``q``).
Field ``i`` of a row is in bits ``5i + 4`` to ``5i`` and sample ``i`` in bits
``6i + 5`` to ``6i``.

2. Ports
========

The ports are listed below.

====================== ===== ================================ ==========================================
Port                   Dir   Type                             Description
====================== ===== ================================ ==========================================
``i_clk``              in    logic                            clock
``i_rst_n``            in    logic                            synchronous reset, active low
``i_sample_owner``     in    ``sample_owner_e [SLOTS]``       owner of each sample array
``i_llr_owner``        in    ``llr_owner_e [SLOTS]``          owner of each LLR array
``i_fe_sample_req``    in    ``sample_req_t``                 row writes of flw_sync
``i_det_sample_req``   in    ``sample_req_t``                 row reads of flw_det
``o_det_sample_rdata`` out   [SAMPLE_ROW_W-1:0]               sample row toward flw_det
``i_det_llr_req``      in    ``llr_req_t``                    LLR port of flw_det
``o_det_llr_rdata``    out   [LLR_ROW_W-1:0]                  LLR row toward flw_det
``i_ldpc_llr_req``     in    ``llr_req_t``                    LLR port of flw_ldpc
``o_ldpc_llr_rdata``   out   [LLR_ROW_W-1:0]                  LLR row toward flw_ldpc
``i_fmt_llr_req``      in    ``llr_req_t``                    LLR reads of flw_fmt
``o_fmt_llr_rdata``    out   [LLR_ROW_W-1:0]                  LLR row toward flw_fmt
``i_merge_start``      in    logic                            start a merge pass, one cycle
``i_merge_cmd``        in    ``merge_cmd_t``                  erasure span and sign limit of the read
``i_merge_clear``      in    logic                            empty the per-row counts, one cycle
``o_merge_done``       out   logic                            merge pass done, one cycle
``o_merge_result``     out   ``merge_result_t``               new erasure span and rows rejected
====================== ===== ================================ ==========================================

``o_merge_done`` and ``o_merge_result`` are driven from flops, and
``o_merge_result`` holds from the done pulse until the next one.

3. Access
=========

3.1 Timing
----------

A request is taken in the cycle in which its enable is high. The owner table
of that cycle selects the array, and the request is registered toward the RAM.
Read data appear on the unit's ``rdata`` output exactly ``BUF_READ_LATENCY`` (3)
cycles after the request and hold until the next read of that port returns. A
write is performed by the RAM in the cycle after the request. An owner change
after the request cycle does not affect a request already taken, so a unit may
give an array back in the cycle after its last request.

A read and a write to the same row of the sample array in one request are not
allowed, because the RAM has one port. A sample request with ``we`` high is a
write and one with ``we`` low a read.

3.2 LLR port
------------

An LLR request reads the quarters ``rd_quarters`` of row ``rd_row`` and writes
the quarters ``wr_quarters`` of row ``wr_row`` with the matching 320-bit slices
of ``wr_data``. Quarters outside the mask are neither read nor written. A read
and a write in one cycle must touch different banks (``rd_row`` and ``wr_row``
of different parity) or disjoint quarter masks. In the read data only the
quarters read are defined. The others hold older RAM output.

3.3 Ownership
-------------

Each owner value connects one port, as listed below. ``SAMPLE_SCHED``,
``LLR_SCHED``, ``SAMPLE_ACC``, ``LLR_ACC`` and the free values connect none.

=============== =============================== ================================
Owner           Sample array port               LLR array port
=============== =============================== ================================
FE              ``i_fe_sample_req``             none
DET             ``i_det_sample_req``            ``i_det_llr_req``
LDPC            none                            ``i_ldpc_llr_req``
FMT             none                            ``i_fmt_llr_req``
MERGE           merge engine, new samples       none
ACC_MERGE       merge engine, low sum bits      merge engine, high sum bits
=============== =============================== ================================

The values ``SAMPLE_ACC``, ``SAMPLE_ACC_MERGE``, ``LLR_ACC`` and
``LLR_ACC_MERGE`` are given only to slot 2, and ``SAMPLE_MERGE`` only to
slot 0 or 1. The merge engine owns one sample array as ``SAMPLE_MERGE`` and
the accumulator's two arrays as ``ACC_MERGE`` at the same time, which the
rule of one array of each kind allows because its ports are separate.

A unit must own at most one array of each kind at a time, and must issue a
request only while it owns an array of that kind. flw_sync only writes and
flw_fmt only reads. Each of these rules is a design error when broken and is
checked by a concurrent assertion and by an immediate assertion of the same
expression for the formal proof. A request that breaks the ownership rule
reaches no RAM.

4. Merge engine
===============

4.1 Sum layout
--------------

The accumulator holds, for each of the 36,864 positions of a sector, the sum
of the samples of the reads merged into that position, as an 11-bit two's
complement value (``AVG_SUM_W``). Samples are 6-bit two's complement (-32 to
31), so the sum of up to 31 reads is exact. Position ``i`` of row ``r`` is
data bit ``256r + i``. Bits 5:0 of its sum are sample ``i`` of row ``r`` of
the accumulator's sample array, and bits 10:6 are LLR field ``i`` of row
``r`` of the accumulator's LLR array, in the places given in section 1.

The arrays are never cleared. The engine keeps a count of reads for each of
the 144 rows (5 bits each, in flops), and a row whose count is zero takes the
new samples as its sum, whatever the arrays held. The counts are cleared by
reset and by ``i_merge_clear``. A clear in the cycle of ``i_merge_start``
empties the counts before the pass reads them. A clear while a pass runs is a
design error and is asserted against.

4.2 Row step
------------

A pass reads the new samples from the array owned as ``SAMPLE_MERGE`` and
treats rows 0 to 143 in order. The erasure span of ``i_merge_cmd`` is the
interval of data bits from ``lo = erase_start`` to
``hi = erase_start + erase_len - 1``, and it is empty when ``erase_len`` is
zero. For row ``r`` with count ``c``, new samples ``x[i]`` and sums
``s[i]``, the steps below are taken.

1. When the span touches the row (``lo <= 256r + 255`` and ``hi >= 256r``),
   the row is not added, and ``s`` and ``c`` stay.
2. Otherwise, when ``c`` is zero, ``s[i]`` becomes ``x[i]`` sign-extended
   and ``c`` becomes 1.
3. Otherwise the disagreements are counted. They are the positions at which
   ``x[i] < 0`` differs from ``s[i] < 0``. When there are more of them than
   ``sign_limit``, the row is not added, ``s`` and ``c`` stay, and the row
   counts as rejected. Otherwise ``s[i]`` becomes ``s[i] + x[i]`` and ``c``
   becomes ``c + 1``.
4. The row of the new samples is then written with the average. When ``c``
   (after the steps above) is zero the row keeps ``x``. Otherwise sample ``i``
   becomes ``clamp((s[i] * M[c] + 2^(S[c] - 1)) >>> S[c], -32, 31)``, where
   ``>>>`` is an arithmetic shift (a floor) and ``M`` and ``S`` are the
   reciprocal table of section 4.3.

A zero sample or sum counts as positive in the sign check. A ``sign_limit``
of 255 rejects a row only when all 256 signs disagree. A row rejected or kept
out by the span still receives the average of its stored sum in step 4, so
the detector sees the session's average wherever a sum exists.

4.3 Reciprocal table
--------------------

The average multiplies the sum by an 8-bit mantissa ``M[c]`` (128 to 255)
and shifts it right by ``S[c]``, with ``M[c] = round(2^S[c] / c)`` and
``S[c] = 7 + ceil(log2(c))``, the shift that puts ``M[c]`` in 128 to 255.
The quotients are never halfway between two integers, so the rounding needs
no tie rule. A count of one gives ``M = 128`` and ``S = 7``, an exact copy.
The table below gives every entry, and it is a constant table of the RTL and
of the C model, indexed by the count, with entry 0 (never used) set to zero.

===== ===== ===== ===== ===== ===== ===== ===== =====
c     M     S     c     M     S     c     M     S
===== ===== ===== ===== ===== ===== ===== ===== =====
1     128   7     12    171   11    23    178   12
2     128   8     13    158   11    24    171   12
3     171   9     14    146   11    25    164   12
4     128   9     15    137   11    26    158   12
5     205   10    16    128   11    27    152   12
6     171   10    17    241   12    28    146   12
7     146   10    18    228   12    29    141   12
8     128   10    19    216   12    30    137   12
9     228   11    20    205   12    31    132   12
10    205   11    21    195   12
11    186   11    22    186   12
===== ===== ===== ===== ===== ===== ===== ===== =====

The product of the 11-bit sum and the 8-bit mantissa is exact. The lanes
form it from two partial products (section 4.8).

4.4 Erasure span
----------------

After the pass the engine gives on ``o_merge_result.erasure`` the part of the
read's span that lies in rows whose count is still zero. A row has a count of
zero after a pass only when the span of every read merged since the last
clear has touched it, so these rows form one interval, from row ``za`` to row
``zb``. The new span is ``max(lo, 256 za)`` to ``min(hi, 256 zb + 255)``,
given as ``erase_start`` and ``erase_len``. When the read's span is empty or
no row of it has a count of zero, the new span is empty, with
``erase_start`` and ``erase_len`` both zero. ``o_merge_result.rejected`` is
the number of rows rejected in step 3.

4.5 Timing
----------

flw_sched writes the owners ``SAMPLE_MERGE`` (the read's slot),
``SAMPLE_ACC_MERGE`` and ``LLR_ACC_MERGE`` (slot 2) in the same edge as
``i_merge_start``, and keeps them until the cycle after ``o_merge_done``.
Every pass started is answered by exactly one ``o_merge_done``, at most
``MERGE_MAX_CYCLES`` (2,400) cycles after the cycle of ``i_merge_start``, and
its last RAM write is requested no later than the done cycle. A start while a
pass runs is a design error. The engine treats a row in 16 cycles on average
(2,304 cycles for the 144 rows) plus the latency of its pipeline, which keeps
the pass shorter than a detector pass of 2,420 cycles. The arrays are
single-port with no write mask, so each row costs one read and one write of
the new sample array, one read and one write of the accumulator's sample
array and one LLR read and write, and the engine keeps at least two rows in
flight. It never reads and writes one array in the same cycle (section 4.8).
Multipliers are at most 8 x 8 in one stage, and the area aim of the engine
is 5,000 um2.

4.6 Properties
--------------

The properties below are asserted in the RTL.

* Every count lies in 0 to 31, and a count rises only in a pass, by one.
* No clear and no start arrive while a pass runs.
* The merge engine issues requests only while it owns the arrays as in
  section 4.5, and ``SAMPLE_ACC*`` and ``LLR_ACC*`` owners appear only on
  slot 2.

4.7 Unit bench
--------------

The unit bench of the merge engine drives it with random rows, spans,
counts and sign limits and checks every averaged row, every sum and count,
the new span and the rows rejected against the C model's row merge over
DPI-C (``flw_dpi_avg_merge_row`` and ``flw_dpi_avg_new_span``). It counts
the cycles of every pass, which must not exceed ``MERGE_MAX_CYCLES``, and
reports the cycles per row. One test shifts the samples of chosen rows by one
position after three reads, and those rows must be rejected while the others
are added. Another test flips the signs of exactly ``sign_limit`` positions of
one row and of one position more in another, at limits of 64 and 255, and
only the second row must be rejected. A reset in mid-pass must end the pass
with every count at zero.

A second bench runs merge passes through flw_buf itself. It writes each read
into slot 0 or 1 through the front end's port, merges it with the owners of
section 4.5, writes another sector into the other slot while the engine runs,
and reads both slots back through the detector's port against the model's
averages and the written sector.

4.8 Structure
-------------

The engine treats 16 positions a cycle in 16 lanes, so a row takes 16 cycles.
Its ports are listed below. Each array port has the timing of section 3.1.

====================== ===== ================================ ==========================================
Port                   Dir   Type                             Description
====================== ===== ================================ ==========================================
``i_clk``              in    logic                            clock
``i_rst_n``            in    logic                            synchronous reset, active low
``i_start``            in    logic                            ``i_merge_start``
``i_cmd``              in    ``merge_cmd_t``                  ``i_merge_cmd``
``i_clear``            in    logic                            ``i_merge_clear``
``o_busy``             out   logic                            a pass runs, from the cycle after the start
``o_done``             out   logic                            ``o_merge_done``
``o_result``           out   ``merge_result_t``               ``o_merge_result``
``o_read_req``         out   ``sample_req_t``                 new sample array, owned as ``SAMPLE_MERGE``
``i_read_rdata``       in    [SAMPLE_ROW_W-1:0]               new samples
``o_acc_sample_req``   out   ``sample_req_t``                 slot 2 sample array, low sum bits
``i_acc_sample_rdata`` in    [SAMPLE_ROW_W-1:0]               low sum bits
``o_acc_llr_req``      out   ``llr_req_t``                    slot 2 LLR array, high sum bits
``i_acc_llr_rdata``    in    [LLR_ROW_W-1:0]                  high sum bits
====================== ===== ================================ ==========================================

A row is read from the three arrays in one request, all four quarters of its
LLR bank at once, and its read data are held in the buffer's read registers
until the row is loaded. While the row before is treated, the sign check
counts the disagreements of the held row in two cycles (sixteen partial
counts, then their total against ``sign_limit``) and the row's count gives
its step, its new count and its table entry. In the load cycle the lanes take
the row's first 16 positions from the read data, and the other 240 enter a
row buffer of 256 entries, each an 11-bit sum and a 6-bit sample. The buffer
moves down 16 entries a cycle while the lanes take its lowest 16 and their
results enter at its top one cycle later. After 16 cycles it holds the first
240 new sums and averages of the row. The row is written in the next row's
load cycle, with its last 16 positions taken straight from the lanes' second
stage. The next row is
fetched in the cycle after a load, so that no array is read and written in
the same cycle. The accumulator is written only for a row whose sum changed.

Each lane works in two stages. The first adds the new sample to the sum (or
takes it alone in a row of count zero) and multiplies the two parts of the
sum by ``M[c]``: the low 8 bits as an unsigned number and the high 3 bits as
a signed one. Both partial products are registered with the sum. The second
stage adds them, the high one shifted left by 8 bits, adds
``2^(S[c] - 1)``, shifts and clamps. Its table entry comes from the settings
of the row in treatment, which are loaded with the row's first group and so
reach the second stage together with it. ``o_merge_done`` comes 2,311 cycles
after the cycle of ``i_merge_start``: the first row is fetched in the cycle
after the start, loaded six cycles later, and every row after it is loaded 16
cycles after the one before.

The engine's own assertions (start and clear only while idle, a count rising
by one at most and never past 31, no fetch in a write cycle, every row loaded
as its predecessor is written) are checked in simulation. The buffer proof of
``make formal-buf`` runs the engine with free starts and clears and bounds
its requests by the ownership rules, so it covers the routing of the engine's
requests but not these assertions.

5. Reset
========

Reset clears the request pipeline, and the RAM enables are gated by
``i_rst_n``, so no RAM is enabled while reset is low and a request in flight is
dropped. The RAM contents and the read data outputs are not reset.
Reading a row that has not been written since power-up returns unknown data.
Reset ends a merge pass without its done pulse and clears every count, so the
sum is empty after reset although the arrays keep their contents. It also
sets ``o_merge_result`` to an empty span and no rejected rows.
