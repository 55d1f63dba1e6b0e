==============================
Decoder (flw_ldpc)
==============================

1. Design
=========

flw_ldpc is a layered normalized min-sum decoder for the code of the
specification's code section. It owns no sector storage. It reads the channel
LLRs of one slot, keeps the compressed check-node state of the round in its own
memories, and at the end of the round writes the hard decision and a 4-bit
extrinsic of every bit back into the same LLR array.

The decoder holds no a-posteriori memory. For the circulant of layer L in block
column j, the variable-to-check message is rebuilt each time as

.. math::

   Q = ch + R(a) + R(b)

where ch is the channel LLR and a and b are the other layers of column j. Every
message R is rebuilt from the compressed state of its layer and the stored sign
of its edge. The layers fall into three groups (A, B and C), and every column
has at most one circulant per group, so the state and the edge signs are kept
in three banks, one per group. Each bank is read and written at most once per
cycle.

One circulant is processed per cycle. An iteration takes 421 cycles in schedule
order with no stall. 256 check-node units, one per row of the current layer,
collect the two smallest magnitudes, the position of the smallest, the sign
product and the row parity. Three 256-wide barrel shifters, one per group and
each followed by a register, bring their rows into the order the sum needs.
During the layers the shifter of the current layer's group rotates the channel
row, and the other two rotate the messages of the other layers of the column.
In the output pass all three rotate messages back into column order.

1.1 Memories
------------

The memories are listed in the table below. Both kinds sit behind the
project's one-read one-write RAM wrapper. The wrapper builds each edge-sign
bank from 2 x 4 register-file macros of 128 x 64 and each check-state bank,
which is four words deep, from registers, as given in the Common blocks
specification, section 4. The read enable and address of a check-state bank
are registered one stage ahead, beside the control word of the read stage,
because each drives a whole layer of registers.

The two banks of a group, its message rebuild and the register in front of
its shifter form one module (flw_ldpc_bank), with the number of check rows as
its parameter ``ROWS`` (256 in the decoder, fewer for a layout at a reduced
size). Rows are independent in all of them.

The control pipeline, the normalization table, the bank enables and
addresses, the bypass of the own message, the layer parity and the requests
to the LLR array form another module (flw_ldpc_pipe), so that the decoder's
top holds only instances.

=================== =========== ======= ======== =========================================
Array               Instances   Depth   Width    Word
=================== =========== ======= ======== =========================================
Check state         3 (A, B, C) 4       3,840    256 rows of 15 bits, one word per layer
Edge signs          3 (A, B, C) 144     256      signs of one circulant, row j = column j
=================== =========== ======= ======== =========================================

The two memories hold 46,080 and 110,592 bits. Word w of a bank belongs to the
w-th layer of that group in ascending layer order (group A holds layers 0, 3,
7 and 9, group B layers 1, 4, 6 and 10, group C layers 2, 5, 8 and 11). Both
arrays are kept in the row order of their own layer, so element i is check row
i of the layer.

The check-state word of a row packs four fields, listed below from bit 0
upward. Row i occupies bits 15i+14 to 15i.

======= ====== ==================================================
Bits    Name   Content
======= ====== ==================================================
3:0     min1   smallest magnitude of the row, 0 to 15
7:4     min2   second smallest magnitude, 0 to 15
13:8    index  position in the layer of the edge that gave min1
14      sign   XOR of the signs of all edges of the row
======= ====== ==================================================

2. Arithmetic
=============

2.1 Number formats
------------------

An LLR is positive toward a zero bit. A channel-form field (hard, m) has the
value m when hard is 0 and -m when hard is 1. A message R is held in the same
sign-magnitude form. The sum of a channel value and two messages, and the sum
of three messages, lie in -45 to 45. An APP lies in -60 to 60. Sums are held
in 7-bit two's complement, and no intermediate sum saturates.

The edge position p of a circulant is its place in its layer's part of the
schedule, counted from 0. Positions run from 0 to 35.

2.2 Message rebuild
-------------------

The message of layer l on edge (l, j) to check row k of layer l is rebuilt as
follows, where st is row k of the layer's state, e is bit k of the stored edge
signs of column j, and p is the position of column j in layer l.

#. The magnitude is m = st.min2 when st.index equals p, and m = st.min1
   otherwise.
#. The scaled magnitude is T(m) = floor((m * f + 4) / 8), where f is the
   normalization factor in eighths (round half up).
#. The message is -T(m) when st.sign XOR e is 1, and T(m) otherwise.
#. The message is 0 when layer l has not been committed in this round.

The factor comes from the 3-bit input i_alpha, sampled with i_start. The values
1 to 7 give f = 1 to 7, and the value 0 gives f = 8 (no scaling). The common
setting 6 gives f = 0.75.

2.3 Layer update
----------------

Check row i of layer L sees bit x_j[(i + s) mod 256] of block column j through
the circulant of shift s. For each circulant (L, j, s) in schedule order, and
for every row i, the decoder forms the values below.

#. ch is the channel value of bit 256j + ((i + s) mod 256).
#. For each other layer l of column j with shift s_l, R_l is the rebuilt
   message of edge (l, j) at row (i + s - s_l) mod 256 of layer l.
#. Q = ch + the sum of the R_l.
#. The old message R_old is the rebuilt message of edge (L, j) at row i, from
   the state and edge sign of layer L before this layer starts.
#. APP = Q + R_old. The hard decision h is 1 when APP < 0, or when APP = 0 and
   the channel hard decision of the bit is 1.
#. The edge sign is 1 when Q < 0, and the magnitude is min(abs(Q), 15).
#. The row accumulator starts the layer at min1 = min2 = 15, index = 0,
   sign = 0 and parity = 0. A magnitude strictly below min1 moves min1 to min2
   and becomes min1 with its position as index. Otherwise a magnitude strictly
   below min2 replaces min2. The sign and the parity are XORed with the edge sign
   and with h.

The new edge signs of (L, j) replace the old ones. The accumulators are
committed as the state of layer L after its last circulant, and the layer is
then marked as committed in this round. A layer reads only state and edge signs
that were committed before it started, because the schedule keeps every column
of the previous layer out of the first eight circulants of a layer (the
pipeline needs five).

2.4 Round control
-----------------

Every round starts cold. No layer is marked committed at i_start, so the first
visit of each layer sees R = 0 from layers not yet processed. Layers are
processed in the order 0 to 11 and iterations follow each other without a
gap. Counting the layers of a round from n = 0, the round ends after layer n
when one of the conditions below holds.

#. Layer n is the last layer of iteration limit − 1 (n = 12 * limit − 1).
#. Layer n − 1 completed a run of 12 consecutive layers whose 256 row
   parities were all even. Such a run is cleared by a layer with an odd row and
   is counted across iteration boundaries. Layer n, already started when the
   run completes, is finished and committed first.
#. The next layer would start its first read after a stop was seen (see
   section 3.3).

An iteration limit of 0 processes no layer and runs the output pass alone. The
result reports the number of iterations begun, that is ceil(N / 12) for N
processed layers. A round that converges on layer 11 of an iteration therefore
reports one more iteration than the one in which it converged.

2.5 Output pass
---------------

After the last layer the decoder visits block columns 0 to 143 in order. For
column j it rebuilds the message of each of its layers l (shift s_l) for every
bit n of the column, taking row (n − s_l) mod 256 of layer l, and forms the
following values.

#. E = the sum of the messages of the column's layers, -45 to 45.
#. APP = ch + E. The hard decision h follows the rule of section 2.3.
#. The extrinsic is E saturated to -7 to 7.

Field n of row j is written in decoder form: bit 4 is h and bits 3:0 hold the
extrinsic in two's complement. The syndrome of the written hard decisions is
computed exactly over all 3,072 checks. The count of changed decisions is the
number of bits, over all 36,864, whose h differs from bit 4 of the field that
was read.

3. Interfaces
=============

3.1 Ports
---------

The ports of flw_ldpc are listed in the table below. Types are from the
shared package.

============= ====== =============== ================================================
Port          Dir    Type            Function
============= ====== =============== ================================================
i_clk         in     logic           clock
i_rst_n       in     logic           synchronous reset, active low
i_start       in     logic           start a round, only while o_busy is low
i_cmd         in     ldpc_cmd_t      iteration limit, sampled with i_start
i_alpha       in     logic [2:0]     normalization factor, sampled with i_start
i_stop        in     logic           end the round at the next layer boundary
o_busy        out    logic           round in progress, one busy cycle per cycle
o_done        out    logic           one-cycle pulse, the LLR array may change owner
o_result      out    ldpc_result_t   valid from o_done until the next i_start
o_llr_req     out    llr_req_t       LLR array port, registered
i_llr_rdata   in     logic [1279:0]  read row, BUF_READ_LATENCY cycles after a read
============= ====== =============== ================================================

The field first_round of ldpc_cmd_t is not used by the decoder.

3.2 Result
----------

The result fields are given in the table below.

============== ===========================================================
Field          Content
============== ===========================================================
syndrome_zero  1 when all 3,072 checks of the written decisions are even
iterations     iterations begun in the round, 0 to 63
changed        changed hard decisions, 0 to 36,864
============== ===========================================================

3.3 Timing
----------

Cycles are counted from the cycle in which i_start is high (cycle 0). The
decoder issues one LLR read per cycle, always of a whole row (all four
quarters). The circulant at schedule index e of iteration k is read in cycle
3 + 421k + e. The row read in a cycle is block column j of that circulant, and
no write happens during the layers.

A stop is seen in a cycle in which i_stop is high, from cycle 1 on. Layer n
(n ≥ 1) of the round is processed only if no stop was seen in cycles 1 to
c − 3, where c is the cycle of its first read. Layer 0 of the first iteration
always runs when the limit is not 0. A stop seen after the last layer has
started changes nothing.

Let N_e be the number of circulants processed in the round (421 for each full
iteration). The output pass reads column j in cycle N_e + 8 + j and writes it
in cycle N_e + 15 + j. The distance of 7 cycles puts every read and write of a
shared cycle on rows of different parity. o_done is high in cycle N_e + 161 and
o_busy is high in cycles 1 to N_e + 161. One round of k full iterations
therefore occupies 421k + 161 cycles.

4. Verification
===============

The unit testbench encodes random codewords with the staircase rule, checks
their syndrome, passes them through a BPSK AWGN channel and quantizes the LLRs
to channel form in steps of 1. A behavioral decoder in the bench follows
section 2 row by row. Every round is checked against it for every written
field, the three result fields, the cycle and row of every LLR read and write,
the o_done cycle and the o_busy window of section 3.3. The two tests are listed
in the table below.

============== ==================================================================
Test           Content
============== ==================================================================
ldpc_decode    clean frames that converge on layer 11 of the first iteration,
               random frames at Eb/N0 of 4.0 to 5.5 dB with factor codes 0 and
               4 to 7, and noisy frames whose run of even layers completes on
               layer 11 of a later iteration
ldpc_control   limits 3, 7 and 63 on a frame that does not converge, i_stop as a
               pulse or held at fixed and random cycles, limit 0, and a reset in
               the middle of a round followed by a round started in the first
               cycle after reset
============== ==================================================================

ldpc_control measures the iteration length as the difference of the o_done
cycles of rounds with 3 and 7 iterations (make test-ldpc_control), and checks
that it is 421 cycles.

The decoder asserts that a read and a write of the LLR array never share a
cycle on rows of the same parity, that no bank is read at the address it writes
in the same cycle, that i_start never arrives while o_busy is high, and, at
elaboration, that the schedule keeps the hazard distance of section 2.3.
