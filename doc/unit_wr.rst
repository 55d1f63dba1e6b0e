..
   ===========================================================================
   unit_wr.rst : write path, bit-exact algorithm
   ===========================================================================

==============================
Write path (flw_wr)
==============================

1. Design
=========

flw_wr turns one AXI4-Stream packet per sector into the fields of the sector
on the write bus. It handles one sector at a time, because the write gate of
the next sector can rise only after the gate of the current one has fallen.

The unit is a chain of four stages. The input stage applies the packet rules
of the interface specification and pushes 32-bit payload words into a
four-entry FIFO, with zeros in place of missing beats. The coder takes one
word per cycle, updates the CRC-64, scrambles the word and pushes it into a
16-entry word FIFO. It also collects eight words into a 256-bit block and
adds the block into twelve parity accumulators in three rotate-and-XOR steps
through one 256-bit shifter. The field sequencer builds the fields of each
fragment from the patterns, the word FIFO and the parity blocks, and drives
the write bus from flops with the precompensation codes.

Inside a sector the coder runs ahead of the write bus by one to two blocks,
so the data field and the parity follow each other without a gap.

2. Arithmetic
=============

2.1 Bit order
-------------

Payload byte 4i + j (i = 0 to 1,053, j = 0 to 3) is ``TDATA[8j+7:8j]`` of
beat i. Inside the unit a word is kept in time order, so that stream bit
8j + t of word i is ``TDATA[8j+7-t]`` of beat i. Codeword bit m is stream bit
m mod 32 of word floor(m / 32), and bit i of block column c is codeword bit
256c + i. On the write bus, ``o_wb_nrz[t]`` of data transfer n is codeword bit
8n + t.

2.2 CRC and scrambler
---------------------

The CRC and the scrambler follow the Data field section of the interface
specification bit by bit, and each advances 32 bits per word. The CRC register
is seeded with ``{16'hFFFF, lba}`` at word 0. Words 1,054 and 1,055 are the
final register, with stream bit t of word 1,054 equal to ``crc[63-t]`` and of
word 1,055 equal to ``crc[31-t]``. The scrambler is loaded with ``ACE1`` at
word 0 and runs over all 1,056 words. The 32-bit steps are the modules
``flw_crc64`` and ``flw_scrambler``, shared with the formatter.

2.3 Encoder
-----------

With rot(x, s)[i] = x[(i + s) mod 256] and x_c the scrambled block c, the
accumulators are

   acc_r = XOR of rot(x_c, s(r, c)) over the information columns c of layer r

where s(r, c) is the shift of ``CODE_COLUMN_CIRCS`` in ``flw_code_pkg``. The
parity blocks are then formed in the order below, one per cycle.

=========== ==================================================== =========
Block       Value                                                Column
=========== ==================================================== =========
p0          acc_0 ^ acc_1 ^ ... ^ acc_11                         132
p1          acc_0 ^ rot(p0, 1)                                   133
p(t+1)      acc_t ^ p(t) for t = 1 to 10, and p0 too at t = 6    133 + t
=========== ==================================================== =========

Every codeword therefore has zero syndrome against H. The encoder steps are
internal and are not visible at the ports.

3. Write bus
============

3.1 Fields of a fragment
------------------------

Each transfer carries eight bits with ``o_wb_nrz[0]`` earliest. The fields of
a fragment are sent in the order of the table, in transfers of eight bits.
Patterns are sent most significant bit first.

================== ========== =========================================
Field              Transfers  Content of ``o_wb_nrz``
================== ========== =========================================
Preamble           16         ``8'hCC`` (bits 0011 0011 in time order)
SM1                2          ``BC12``
Gap                4          ``8'hCC``
SM2                2          ``51F6``
Resync             8          ``8'hCC``, continuation fragments only
Resync mark        2          ``7E51``, continuation fragments only
Data               L          next L transfers of the codeword
Postamble          2          ``9075``, last fragment only
================== ========== =========================================

A first fragment (``i_frag_cont`` low) starts with the preamble, SM1, gap and
SM2, and a continuation starts with the resync field and the resync mark. L is
``len[15:3]`` of the descriptor, so the three low bits of ``len`` are ignored.
When ``len`` is zero, or L is not smaller than the data transfers that remain,
the fragment carries the rest of the codeword and the postamble and is the
last fragment. A sector without a wedge is 4,634 transfers.

3.2 Timing
----------

The descriptor and the precompensation table ``i_precomp`` are sampled at the
edge at which ``i_write_gate`` is first seen high. ``o_wb_valid`` rises one
cycle after that edge and then stays high for every transfer of the fragment,
as each transfer is accepted (``o_wb_valid`` and ``i_wb_ready`` high at an
edge). After the last transfer of a fragment ``o_wb_valid`` stays low until the
gate falls and rises again. ``o_wb_nrz`` and ``o_wb_precomp`` hold while
``o_wb_valid`` is high and ``i_wb_ready`` low.

3.3 Precompensation
-------------------

Bit k of a fragment has the index e = {b(k-2), b(k-1), b(k)}, with b(k-2) the
most significant bit and bits before the first bit of the fragment taken as
zero. Its code is ``i_precomp[2e+1:2e]`` of the table sampled for the
fragment, and is placed in ``o_wb_precomp[t]`` for the bit in
``o_wb_nrz[t]``. The index runs across field boundaries inside a fragment.

4. Packets and status
=====================

4.1 Gates
---------

The gate is sampled every cycle. A rise is an edge at which the gate is high
and was low at the previous edge. After reset the gate counts as high, so a
gate that is high when reset is released is ignored until it falls. The table
gives the action at each event.

=================================== ==================================================
Event                               Action
=================================== ==================================================
Rise, ``i_frag_cont`` low           A sector in progress ends with ``GATE_DROP``. A
                                    new sector starts, and it is announced.
Rise, ``i_frag_cont`` high          The next fragment starts if the sector in progress
                                    waits for a continuation with this tag. Otherwise
                                    nothing is written, and a ``GATE_DROP`` strobe
                                    carries ``i_frag_tag``.
Fall, fragment not complete         The sector ends with ``GATE_DROP``.
Last transfer of the last fragment  The sector ends with its status.
=================================== ==================================================

A fragment is complete when its last transfer has been accepted, at the same
edge as the fall or earlier. When a sector ends with ``GATE_DROP``, everything
held for it in the unit is dropped at that edge and the rest of its packet is
discarded.

4.2 Packet acceptance
---------------------

A sector is waiting from its announcement until the first beat of its packet
is accepted or an underrun is declared for it. ``o_wr_tready`` follows the
packet state in the table, and it is low while ``i_rst_n`` is low.

================ ================================================= ==========
State            Meaning                                           Ready
================ ================================================= ==========
First beat       next beat starts a packet                         a sector
                                                                   is waiting
                                                                   and the
                                                                   FIFO has
                                                                   room, or
                                                                   the late
                                                                   tag is on
                                                                   offer
Data             beats of the waiting sector's packet              FIFO has
                                                                   room
Discard          beats dropped up to ``TLAST``                     always
================ ================================================= ==========

A first beat whose tag equals the waiting sector's tag starts that sector's
packet, unless it carries the late tag (section 4.3). A first beat with
another tag is dropped with the rest of its packet, and a ``DISCARDED`` strobe
carries its tag. Beat 1,054 with ``TLAST`` ends the packet. Beat k < 1,054
with ``TLAST`` ends it early, sets ``SHORT`` and words k to 1,053 are zeros.
Beat 1,054 without ``TLAST`` sets ``LONG``, and the later beats are discarded.

4.3 Underrun
------------

From a sector's announcement until its packet ends, the writer's acceptance
of each transfer below checks the beats accepted for the sector, counting a
beat accepted at the same edge.

=========================================== ===================================
Transfer accepted                           Beats needed
=========================================== ===================================
First SM1 transfer of the first fragment    8
First transfer of information block b       min(8b + 16, 1,054), b = 0 to 130
=========================================== ===================================

With fewer beats the unit declares ``UNDERRUN``. The payload words from the
number of beats accepted up to 1,053 are zeros, the CRC and parity cover the
words as written, and the rest of the packet is discarded up to ``TLAST``.
Because the zeros are produced at one word per cycle, the write bus sees no
gap in an underrun.

If no beat of the packet had been accepted, the sector takes all zeros and its
tag becomes the late tag. A first beat that carries the late tag is then
accepted at once, whether or not a sector is waiting and whatever the waiting
sector's tag, and its packet is discarded up to ``TLAST`` without a strobe.
The late tag is forgotten when that packet starts, when a waiting sector's
packet starts, and at reset. One late tag is kept, so a later sector that
underruns in the same way replaces it. Only for such a beat does
``o_wr_tready`` depend on ``i_wr_tuser`` in the same cycle. This keeps a late
packet from holding back the packets behind it.

Discarded beats are taken at the host's rate. A sector whose packet follows a
stray packet, or the rest of a packet cut off by a gate drop, needs the stray
beats drained and its own first eight beats in before its first SM1 transfer,
or it underruns.

4.4 Write status
----------------

Every announced sector gets exactly one strobe, and every ignored continuation
and discarded packet one more. An event sampled at an edge gives
``o_wst_valid`` one cycle after that edge. When a sector ends and a packet is
discarded at the same edge, the sector strobe is first and the other follows
one cycle later. A sector that ends normally reports the first of
``UNDERRUN``, ``SHORT`` and ``LONG`` that was set, or ``OK``.

``o_busy`` is high while a sector is in progress, from its announcement to
the edge at which it ends.

5. Ports
========

The unit ports are listed below. Types are those of ``flw_pkg``.

=================== ====== ==================== ==========================================
Port                Dir    Type or width        Description
=================== ====== ==================== ==========================================
``i_clk``           in     1                    clock
``i_rst_n``         in     1                    synchronous reset, active low
``i_write_gate``    in     1                    write gate
``i_frag``          in     ``frag_t``           fragment descriptor
``i_precomp``       in     16                   active zone's ``ZONE_PRECOMP``
``i_wr_tvalid``     in     1                    write data valid
``o_wr_tready``     out    1                    write data ready
``i_wr_tdata``      in     32                   write data
``i_wr_tlast``      in     1                    last beat of a packet
``i_wr_tuser``      in     8                    tag
``o_wst_valid``     out    1                    write status strobe, one cycle
``o_wst_tag``       out    8                    write status tag
``o_wst_code``      out    ``write_status_e``   write status code
``o_wb_valid``      out    1                    write bus valid
``i_wb_ready``      in     1                    writer ready
``o_wb_nrz``        out    8                    NRZ bits, bit 0 earliest
``o_wb_precomp``    out    8 x 2                precompensation codes
``o_busy``          out    1                    a sector is in progress
=================== ====== ==================== ==========================================

Every output is driven from a flop, except ``o_wr_tready``. It is formed from
flop outputs and ``i_rst_n``, and from ``i_wr_tuser`` while a late tag is kept.
