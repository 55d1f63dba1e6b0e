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
====================== ===== ================================ ==========================================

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
``LLR_SCHED`` and the free values connect none.

=============== =============================== ================================
Owner           Sample array port               LLR array port
=============== =============================== ================================
FE              ``i_fe_sample_req``             none
DET             ``i_det_sample_req``            ``i_det_llr_req``
LDPC            none                            ``i_ldpc_llr_req``
FMT             none                            ``i_fmt_llr_req``
=============== =============================== ================================

A unit must own at most one array of each kind at a time, and must issue a
request only while it owns an array of that kind. flw_sync only writes and
flw_fmt only reads. Each of these rules is a design error when broken and is
checked by a concurrent assertion and by an immediate assertion of the same
expression for the formal proof. A request that breaks the ownership rule
reaches no RAM.

4. Reset
========

Reset clears the request pipeline, and the RAM enables are gated by
``i_rst_n``, so no RAM is enabled while reset is low and a request in flight is
dropped. The RAM contents and the read data outputs are not reset.
Reading a row that has not been written since power-up returns unknown data.
