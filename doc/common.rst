==========================================
Common blocks (RAM wrappers and FIFO)
==========================================

1. Design
=========

Every array of more than 4,096 bits in the design is placed through one of
two RAM wrappers, ``flw_ram_sp`` and ``flw_ram_1r1w``. The wrappers build the
array from the macros of the ASAP7 platform, single-port fakeram7 macros for
``flw_ram_sp`` and fakeregfile macros for ``flw_ram_1r1w``, and they are the
only RTL that names a macro. Smaller arrays are built from registers, either
inside a wrapper or in the unit itself. The wrappers have no reset, and
neither the array nor the read data register is reset, as in the macros. Both
take the parameters ``DEPTH`` and ``WIDTH``, and the address width is
``$clog2(DEPTH)``.

``flw_fifo`` is a small synchronous FIFO in flops with a valid/ready handshake
on both sides. The wrappers, the FIFO and the macro models are listed in
``rtl/common/flw_common.f``.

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

4. Macro tiling
===============

Each wrapper tiles its array from one macro shape, in rows of ``MACRO_DEPTH``
words and columns of ``MACRO_WIDTH`` bits. The low address bits address every
macro, and the high bits select the row of macros, whose enable alone is
raised. The row of a read is registered with the read, so the read data of the
wrapper holds between reads as the macro outputs do. The last column is padded
with zeros on write and its extra bits are dropped on read. The macros have no
reset. The fakeregfile macros have a bit mask, which the wrapper holds at all
ones.

The shapes that a wrapper may choose from are listed in the table below, with
their area from the platform's Liberty files. The wrapper picks the shape with
the least macro area for the array, in whole square micrometres, and on a tie
the one with fewer macros. The 64-word fakeram7 shapes are not offered,
because they would multiply the macro count of the wide arrays, nor is
64 x 256, which costs twice the area per bit of the others.

============== ==================== ======== ======= ==============
Wrapper        Macro                Depth    Width   Area (um2)
============== ==================== ======== ======= ==============
flw_ram_sp     fakeram7_256x256     256      256     2,751.9
flw_ram_sp     fakeram7_128x64      128      64      344.0
flw_ram_sp     fakeram7_256x32      256      32      344.0
flw_ram_1r1w   fakeregfile_32x46    32       46      82.4
flw_ram_1r1w   fakeregfile_64x64    64       64      229.3
flw_ram_1r1w   fakeregfile_128x64   128      64      275.2
============== ==================== ======== ======= ==============

An array of up to 4,096 bits, or of fewer than 16 words, is built from
registers inside the wrapper, with the same timing and read-during-write
behaviour. A shallow array would leave most rows of every macro empty. The
check-state banks of the decoder (4 words of 3,840 bits) are such an array.
In 32x46 macros each bank would take 84 macros using 4 of their 32 rows.

The tiling of every RAM instance in the block is listed in the table below,
with the tiled bits of one instance and the totals over its instances.
Logical bits are depth times width, the size that a memory compiler would
build, and they are the figure held against the SRAM limit of 1.5 Mbit. Tiled
bits are those of the macros used (rows x columns x macro depth x macro
width), or the logical bits for register arrays. ``make sram`` prints both for
every instance.

================================ ===== =========== ================== ========= =========== ===========
Array                            Count Depth x     Tiling             Tiled     Logical     Tiled bits,
                                       width                          bits      bits, all   all
================================ ===== =========== ================== ========= =========== ===========
Buffer samples (flw_buf)         3     144 x 1,536 1 x 6 of 256x256   393,216   663,552     1,179,648
Buffer LLR quarters (flw_buf)    24    72 x 320    1 x 5 of 128x64    40,960    552,960     983,040
Forward metrics (flw_det)        8     32 x 224    1 x 5 of 32x46     7,360     57,344      58,880
Edge signs (flw_ldpc)            3     144 x 256   2 x 4 of 128x64    65,536    110,592     196,608
Check state (flw_ldpc)           3     4 x 3,840   registers          15,360    46,080      46,080
Total                            41                                             1,430,528   2,464,256
================================ ===== =========== ================== ========= =========== ===========

The block holds 202 macros: 18 of 256x256 and 120 of 128x64 in the buffer, 40
of 32x46 in the detector and 24 of 128x64 regfiles in the decoder. The tiling
takes 72 percent more bits than the arrays, mostly in the buffer, whose 144
and 72 word arrays fill 56 percent of 256 and 128 word macros.

5. Macro models
===============

The platform ships no simulation models for its macros, so
``rtl/common/macros`` holds one model per shape that the wrappers use. A
single-port model performs a write or a read when ``ce_in`` is high and
updates ``rd_out`` only on a read. A register-file model writes the bits of
``wdata_in`` that ``wmask_in`` selects when ``wen_in`` is high, and a read
when ``ren_in`` is high returns the word as it was before a write at the same
edge. Both hold their output between reads. The models are for simulation
only. Synthesis takes the macros from their Liberty files, which give their
area and timing (read data 218 ps after the clock, 50 ps setup at the inputs),
and place and route from their LEF files.

6. FIFO (flw_fifo)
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

7. Assertions
=============

Each module ends with concurrent assertions. The RAM wrappers check that an
enabled address is below ``DEPTH`` and that control inputs carry no X. Because
the wrappers have no reset, the X check on an enable starts once that enable
has been seen at a known value. The FIFO checks that no word is pushed when
full or popped when empty, that the fill level stays within ``DEPTH`` and
that a valid output word is held until it is taken.

8. Verification
===============

The benches ``dv/common/tb_flw_ram.sv`` and ``dv/common/tb_flw_fifo.sv``
drive random traffic against a reference array or queue, with backpressure, a
reset in the middle of the traffic and an access in the first cycle after
reset. The RAM bench drives two pairs of wrappers at once: one pair small
enough to be built from registers (24 x 12 single-port, 16 x 10 1R1W) and one
tiled from macros in several rows and columns with a partly used last row and
column (144 x 100 single-port in 2 x 2 macros of 128x64, 72 x 90 1R1W in
3 x 2 macros of 32x46). It fails unless some read of a written word coincides
with a write of the same address in each 1R1W wrapper. They run as tests
``common_ram`` and ``common_fifo`` under ``make test``, with seeds 1 to 3.
