==========================================
Common blocks (RAM wrappers and FIFO)
==========================================

1. Design
=========

Every array of more than 4,096 bits in the design is placed through one of
two RAM wrappers, ``flw_ram_sp`` and ``flw_ram_1r1w``, so that the array can
later be tiled from the ASAP7 fakeram (single-port) and fakeregfile (1R1W)
macros without changes to the units. Smaller arrays are built from flops. The
wrappers have no reset, and neither the array nor the read data register is
reset, as in the macros. Both take the parameters ``DEPTH`` and ``WIDTH``, and
the address width is ``$clog2(DEPTH)``.

``flw_fifo`` is a small synchronous FIFO in flops with a valid/ready handshake
on both sides. The three files are listed in ``rtl/common/flw_common.f``.

2. Single-port RAM (flw_ram_sp)
===============================

The RAM performs one read or one write per cycle. A read returns its word on
``o_rdata`` one cycle after ``i_en`` is sampled with ``i_we`` low. The read
data holds its value in every cycle without a read, including write cycles.
There is no write mask. The ports are listed in the table below.

=========== ========= ============= =========================================
Port        Direction Width         Function
=========== ========= ============= =========================================
i_clk       in        1             Clock
i_en        in        1             Access in this cycle
i_we        in        1             Write when high, read when low
i_addr      in        ADDR_WIDTH    Word address
i_wdata     in        WIDTH         Write data
o_rdata     out       WIDTH         Read data, latency 1
=========== ========= ============= =========================================

3. One-read one-write RAM (flw_ram_1r1w)
========================================

The RAM accepts one read and one write in the same cycle. Read data appears
one cycle after ``i_re`` and holds its value while ``i_re`` is low. A read of
the address that is written in the same cycle returns the old word. A unit
that needs the new word must forward it around the RAM. The ports are listed
in the table below.

=========== ========= ============= =========================================
Port        Direction Width         Function
=========== ========= ============= =========================================
i_clk       in        1             Clock
i_re        in        1             Read in this cycle
i_raddr     in        ADDR_WIDTH    Read address
o_rdata     out       WIDTH         Read data, latency 1
i_we        in        1             Write in this cycle
i_waddr     in        ADDR_WIDTH    Write address
i_wdata     in        WIDTH         Write data
=========== ========= ============= =========================================

4. FIFO (flw_fifo)
==================

The FIFO holds up to ``DEPTH`` words, where ``DEPTH`` must be a power of two
and at least 2. A word is written when ``i_valid`` and ``o_ready`` are both
high and read when ``o_valid`` and ``i_ready`` are both high. ``o_ready`` and
``o_valid`` depend only on the fill level, so there is no combinational path
from an input to a handshake output. A word written into an empty FIFO appears
on ``o_data`` in the next cycle. The storage is not reset, and the pointers are
reset by ``i_rst_n``. The ports are listed in the table below.

=========== ========= ============= =========================================
Port        Direction Width         Function
=========== ========= ============= =========================================
i_clk       in        1             Clock
i_rst_n     in        1             Synchronous reset, active low
i_valid     in        1             Input word valid
o_ready     out       1             Space for a word (not full)
i_data      in        WIDTH         Input word
o_valid     out       1             Output word valid (not empty)
i_ready     in        1             Output word taken
o_data      out       WIDTH         Output word
=========== ========= ============= =========================================

5. Assertions
=============

Each module ends with concurrent assertions. The RAM wrappers check that an
enabled address is below ``DEPTH`` and that control inputs carry no X. Because
the wrappers have no reset, the X check on an enable starts once that enable
has been seen at a known value. The FIFO checks that no word is pushed when
full or popped when empty, that the fill level stays within ``DEPTH`` and
that a valid output word is held until it is taken.

6. Verification
===============

The benches ``dv/common/tb_flw_ram.sv`` and ``dv/common/tb_flw_fifo.sv``
drive random traffic against a reference array or queue, with backpressure, a
reset in the middle of the traffic and an access in the first cycle after
reset. The RAM bench fails unless some read of a written word coincides with a
write of the same address. They run as tests ``common_ram`` and
``common_fifo`` under ``make test``, with seeds 1 to 3.
