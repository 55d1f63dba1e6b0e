..
   ===========================================================================
   unit_fmt.rst : read formatter, bit-exact algorithm
   ===========================================================================

==============================
Read formatter (flw_fmt)
==============================

1. Design
=========

flw_fmt delivers one sector per command from flw_sched. For a sector with a
data field it reads the hard decisions of the 132 information block columns
from the sector's LLR array, descrambles them, checks the CRC-64 against the
stored CRC and sends the 1,054 payload words as one AXI4-Stream packet. For a
sector without a data field it sends one status-only beat.

Rows are read whole, in order, into a two-row buffer of hard decisions. A row
read is issued only when a buffer row is free for its data, so the array
reads need no stall. Two one-word stages sit between the row buffer and the
output register. The descrambler advances as a word enters the first, and
the CRC as it moves into the second, so the CRC has taken the last payload
word before the last beat is loaded and the comparison with the stored CRC
starts from flops. The output register holds its beat under backpressure.

2. Arithmetic
=============

2.1 Hard decisions and bit order
--------------------------------

Field i of LLR row r occupies bits ``5i+4:5i`` of the row, and its bit 4 is the
hard decision of codeword bit 256r + i (1 for a one bit). Codeword bit m is
stream bit m mod 32 of word floor(m / 32), as in the write path. Word w of
the packet (w = 0 to 1,053) is the descrambled stream word w, and
``TDATA[8j+7-t]`` carries its stream bit 8j + t.

2.2 Descrambler and CRC check
-----------------------------

The descrambler is the scrambler of the interface specification, loaded with
``ACE1`` at word 0 and advanced 32 bits per word over words 0 to 1,055. The
CRC register starts at ``{16'hFFFF, lba}`` with the LBA of the command and
takes the descrambled words 0 to 1,053. Descrambled words 1,054 and 1,055 hold
the stored CRC, with stream bit t of word 1,054 equal to ``stored[63-t]`` and
of word 1,055 equal to ``stored[31-t]``. ``crc_ok`` is set when the final
register equals the stored CRC.

2.3 Result
----------

The command carries the status word with every field except ``crc_ok`` and
``result``. The formatter sets those two as in the table, where ``first`` means
that the sector had one detector pass (``passes`` = 1), so its last decoder
round was its first.

========================================================= ========== ==========
Condition                                                 ``result`` ``crc_ok``
========================================================= ========== ==========
data, CRC match, ``syndrome_zero``, ``first``,             clean      1
``changed`` = 0
data, CRC match, ``syndrome_zero``, otherwise             corrected  1
data, CRC mismatch or ``syndrome_zero`` clear             failed     CRC match
no data, ``forced`` set                                   failed     0
no data, ``forced`` clear                                 no data    0
========================================================= ========== ==========

The payload of a failed sector is the descrambled hard decisions as read.

3. Interfaces
=============

3.1 Ports
---------

The unit ports are listed below. Types are those of ``flw_pkg``.

================ ====== ================ =============================================
Port             Dir    Type or width    Description
================ ====== ================ =============================================
``i_clk``        in     1                clock
``i_rst_n``      in     1                synchronous reset, active low
``i_start``      in     1                start a sector, one cycle
``i_cmd``        in     ``fmt_cmd_t``    command, sampled with ``i_start``
``o_ready``      out    1                idle, ``i_start`` is taken
``o_done``       out    1                one cycle, the array acknowledgement
``o_llr_req``    out    ``llr_req_t``    LLR array reads, writes always 0
``i_llr_rdata``  in     1,280            row data, ``BUF_READ_LATENCY`` after a read
``o_rd_tvalid``  out    1                read data valid
``i_rd_tready``  in     1                read data ready
``o_rd_tdata``   out    32               read data
``o_rd_tlast``   out    1                last beat
``o_rd_tuser``   out    72               tag, and the status word on the last beat
``o_stat_valid`` out    1                one cycle, status of a delivered sector
``o_stat``       out    ``status_t``     status word of that sector
================ ====== ================ =============================================

Every output is driven from a flop.

3.2 Timing
----------

``i_start`` is taken in a cycle in which ``o_ready`` is high, and ``o_ready``
is low from the next cycle until ``o_done``. ``i_start`` while ``o_ready`` is
low is a design error. Counting the cycle of ``i_start`` as cycle 0, the first
row read is issued in cycle 1. A read issued in cycle c (``rd_en`` high, all
four quarters) returns its row in cycle c + ``BUF_READ_LATENCY``. Rows 0 to
131 are read in order, and at most two rows are buffered or in flight.

The first beat of a data packet is valid in cycle 8. While ``i_rd_tready`` is
high, one beat is sent per cycle, so an unstalled packet ends in cycle 1,061.
A status-only beat is valid in cycle 2. The unit bench (``make
test-fmt_unit``) checks these cycle numbers with the sink always ready.
``o_rd_tvalid`` is never taken back before its beat is accepted, and
``TDATA``, ``TLAST`` and ``TUSER`` hold while it waits.

Every beat carries the tag in ``TUSER[7:0]``. ``TUSER[71:8]`` holds the status
word on the last beat and zero on the others. A status-only beat has
``TDATA`` zero and ``TLAST`` high.

``o_done`` and ``o_stat_valid`` are high for one cycle, in the cycle after the
edge at which the last beat is accepted. Every row read has then returned, so
the LLR array can change owner. ``o_ready`` rises in the same cycle, and a new
``i_start`` can be given in it.
