..
   ===========================================================================
   interface.rst : Fleawort-RDC interface specification
   ===========================================================================

#####################################
Fleawort-RDC interface specification
#####################################

.. sectnum::

Design
======

Fleawort-RDC is a read/write channel for a perpendicular-recording drive. It
runs on one clock (``i_clk``, 400 MHz) with one synchronous active-low reset
(``i_rst_n``). The APB4 registers run on the same clock, so the block has a
single clock domain. The ADC delivers eight 6-bit samples every cycle
(3.2 GS/s), and zone rates of 1.6 to 2.8 Gb/s give 4.0 to 7.0 channel bits per
cycle.

A sector carries 4,096 user bytes, 120 metadata bytes and a 64-bit CRC, which
is exactly the k = 33,792 information bits of the QC-LDPC code. The code adds
3,072 parity bits, so a codeword has n = 36,864 bits in 144 block columns of
256 bits.

The write path takes one AXI4-Stream packet per sector, appends the CRC,
scrambles, encodes and writes the sector fields to the write bus. The read path
recovers gain and timing, equalizes, finds the sync marks and stores the
equalized samples of the data field in one of three sample arrays. The detector
and the decoder then iterate on the sector, and the formatter delivers the
descrambled data as one AXI4-Stream packet per announced sector, in order, with
a status word.

The bit-exact algorithms of the units are given in the unit sections at the
end of this document. This part gives everything that is seen at the ports and
registers.

Conventions
===========

The following conventions hold throughout.

* A channel bit ``b`` is written as the magnetization ``a = 2b - 1``
  (NRZ, no precoding).
* Within a byte the most significant bit is sent first. On a 32-bit AXI beat,
  ``TDATA[7:0]`` is the first byte in time and ``TDATA[31:24]`` the last.
* On the ADC bus and on the write bus, lane 0 is the earliest in time.
* An LLR is ln(P(b = 0) / P(b = 1)), so a positive value favours a zero bit.
* All multi-bit register fields and status fields are unsigned unless a table
  says signed, and signed fields are two's complement.
* A cycle count "after" an event counts clock edges from the edge at which the
  event is sampled.

Ports
=====

The top level ``flw_top`` has the ports below. All inputs are sampled on the
rising edge of ``i_clk``, and all outputs are driven from flops unless the
table says otherwise.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_adc_data``
     - in
     - 8 x 6
     - ADC samples, ``[7:0][5:0]``, signed, lane 0 earliest, every cycle
   * - ``o_vga_code``
     - out
     - 8
     - VGA gain code; the gain doubles every 32 codes, code 128 is 0 dB
   * - ``o_ctle_code``
     - out
     - 4
     - CTLE boost code
   * - ``o_wb_valid``
     - out
     - 1
     - Write bus transfer valid
   * - ``i_wb_ready``
     - in
     - 1
     - Writer ready; a transfer happens when valid and ready are both high
   * - ``o_wb_nrz``
     - out
     - 8
     - NRZ bits, bit 0 earliest
   * - ``o_wb_precomp``
     - out
     - 8 x 2
     - Precompensation code of each bit, ``[7:0][1:0]``
   * - ``i_read_gate``
     - in
     - 1
     - Read gate
   * - ``i_write_gate``
     - in
     - 1
     - Write gate
   * - ``i_servo_gate``
     - in
     - 1
     - Servo gate
   * - ``i_frag_lba``
     - in
     - 48
     - Descriptor: logical block address
   * - ``i_frag_tag``
     - in
     - 8
     - Descriptor: sector tag
   * - ``i_frag_cont``
     - in
     - 1
     - Descriptor: continuation of a sector split by a servo wedge
   * - ``i_frag_len``
     - in
     - 16
     - Descriptor: data bits in this fragment, 0 for the rest of the sector
   * - ``i_wr_tvalid``
     - in
     - 1
     - Write data AXI4-Stream valid
   * - ``o_wr_tready``
     - out
     - 1
     - Write data ready. It is combinational from ``i_rst_n``, and from
       ``i_wr_tuser`` while a late tag is kept (write path unit, section 5).
       The block's constraints leave 1,500 ps of the 2,500 ps cycle for
       these paths, after 500 ps of input and 500 ps of output delay.
   * - ``i_wr_tdata``
     - in
     - 32
     - Write data
   * - ``i_wr_tlast``
     - in
     - 1
     - Last beat of a sector packet
   * - ``i_wr_tuser``
     - in
     - 8
     - Sector tag, on every beat
   * - ``o_wst_valid``
     - out
     - 1
     - Write status strobe, one cycle
   * - ``o_wst_tag``
     - out
     - 8
     - Write status tag
   * - ``o_wst_code``
     - out
     - 3
     - Write status code
   * - ``o_rd_tvalid``
     - out
     - 1
     - Read data AXI4-Stream valid
   * - ``i_rd_tready``
     - in
     - 1
     - Read data ready
   * - ``o_rd_tdata``
     - out
     - 32
     - Read data
   * - ``o_rd_tlast``
     - out
     - 1
     - Last beat of a sector packet
   * - ``o_rd_tuser``
     - out
     - 72
     - ``[7:0]`` tag on every beat, ``[71:8]`` status word on the last beat,
       zero on other beats
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address; bits 1:0 are ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, high while any enabled status bit is set

Sector format
=============

A sector on the media has the fields below, in this order. Lengths are in
channel bits and are constants of ``flw_pkg``.

.. list-table:: Sector fields
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Content
   * - Preamble
     - 128
     - ``0011`` repeated, a tone at one quarter of the bit rate
   * - SM1
     - 16
     - ``BC12`` hexadecimal, most significant bit first
   * - Gap
     - 32
     - ``0011`` repeated
   * - SM2
     - 16
     - ``51F6`` hexadecimal
   * - Data
     - 36,864
     - codeword bits 0 to 36,863 in order
   * - Postamble
     - 16
     - ``9075`` hexadecimal

A sector without a wedge is 37,072 bits, exactly 4,634 write-bus transfers.

A sector split by a servo wedge is written as two or more fragments. The first
fragment holds the preamble, SM1, gap, SM2 and the first ``len`` data bits of
its descriptor. Every later fragment starts with a resync field of 64 bits of
``0011`` and the 16-bit resync mark ``7E51``, followed by the next data bits of
the sector. The last fragment (``len`` = 0) ends with the postamble. A fragment
length must be a multiple of 8 and smaller than the data bits that remain.

Data field
----------

The CRC-64 is computed over the 4,216 payload bytes in order, most significant
bit first, with the polynomial ``42F0E1EBA9EA3693`` (ECMA-182), no reflection
and no final inversion. Its register starts at ``{16'hFFFF, LBA[47:0]}``. For
each payload bit ``d`` the register is updated as
``fb = crc[63] ^ d; crc = {crc[62:0], 1'b0} ^ (fb ? POLY : 0)``. The final
register is appended as bytes 4,216 to 4,223, ``crc[63:56]`` first.

The 4,224 bytes (33,792 bits, most significant bit of each byte first) are then
scrambled. The scrambler is a 16-bit register ``r`` loaded with ``ACE1`` at the
start of every sector. For each bit the key is ``r[15]``, the scrambled bit is
the data bit XOR the key, and then
``r = {r[14:0], r[15] ^ r[13] ^ r[12] ^ r[10]}``. The scrambler restarts for
every sector and runs only over the 33,792 information bits.

Information bit ``m`` is codeword bit ``m``. The parity bits follow the
encoding of the code section, and parity block ``t`` is codeword block column
``132 + t``.

Write path
==========

Write gate and descriptor
-------------------------

The fragment descriptor (``i_frag_*``) is sampled in the cycle in which
``i_write_gate`` is first seen high. A fragment with ``i_frag_cont`` low starts
a new sector with the given tag and LBA. A fragment with ``i_frag_cont`` high
continues the sector in progress and must carry its tag; a continuation with
another tag, or with no sector in progress, is ignored and reported as
``GATE_DROP``. The write path drives the fields of the fragment on the write
bus and then holds ``o_wb_valid`` low until the gate falls and rises again.

Write data packets
------------------

The host sends one packet of exactly 1,054 beats per sector, with the sector's
tag on ``i_wr_tuser`` of every beat and ``i_wr_tlast`` on beat 1,054. The rules
below decide what happens to a packet.

* ``o_wr_tready`` stays low at the first beat of a packet until a sector has
  been announced by the write gate whose data have not yet started. The first
  beat's tag is then compared with that sector's tag. Early data therefore wait
  under backpressure, and a packet sent ahead of its write gate is not lost.
* A first beat with another tag is discarded, with the rest of its packet up to
  ``TLAST``, and reported with code ``DISCARDED`` and the packet's tag. The
  announced sector keeps waiting for its packet.
* When the sector needs a data bit that has not arrived (underrun), the rest of
  the sector's payload is written as zeros, the CRC and parity are computed over
  the bytes actually written, and the packet's later beats are discarded up to
  its ``TLAST``. The code is ``UNDERRUN``.
* A sector that underruns before any beat of its packet was taken keeps its
  tag as the late tag. The next first beat with that tag is taken at once,
  whatever the tag of a sector then waiting, and its packet is discarded up to
  ``TLAST`` with no write status (write path unit, section 4.3). A waiting sector
  with the same tag therefore takes the packet after it.
* A packet whose ``TLAST`` comes before beat 1,054 is padded with zero bytes
  (``SHORT``). Beats after beat 1,054 up to ``TLAST`` are discarded (``LONG``).
* When the write gate falls before the sector has been written completely, the
  bits not yet sent are dropped, the packet's remaining beats are discarded up
  to ``TLAST``, and the code is ``GATE_DROP``.
* A write gate that is high when reset is released is ignored until it falls.
* A packet whose sector has already underrun before any of its beats arrived
  is drained without a status when it arrives, so that it does not hold back
  the packets behind it. Only the most recent such tag is kept.

Discarded beats are taken at the host's rate while the next sector's preamble
is written, so a stray packet can make the next sector underrun. The cycles at
which each data beat is needed, and so the exact underrun checks, are given in
the write path unit section. The three low bits of a fragment length are
ignored, and a length of zero, or one not smaller than the data that remain,
makes the fragment the last one.

One write status strobe is given per announced sector when its last bit has
been accepted by the writer or when it ends early, and one for each discarded
packet. When several causes apply, the first in the order ``GATE_DROP``,
``UNDERRUN``, ``SHORT``, ``LONG`` is reported.

.. list-table:: Write status codes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - sector written from a complete packet
   * - 1
     - ``UNDERRUN``
     - input ran dry, zeros written
   * - 2
     - ``SHORT``
     - early ``TLAST``, zeros padded
   * - 3
     - ``LONG``
     - extra beats discarded
   * - 4
     - ``DISCARDED``
     - packet with no announced sector discarded up to ``TLAST``
   * - 5
     - ``GATE_DROP``
     - write gate fell early, or a continuation did not match

Write bus and precompensation
-----------------------------

Each transfer carries eight NRZ bits and a 2-bit precompensation code for each
bit. The writer takes transfers at the zone rate through ``i_wb_ready``.
Inside a fragment the write path keeps ``o_wb_valid`` high, except in an
underrun where the zeros are also written without a gap.

The code of bit ``k`` is entry ``{b[k-2], b[k-1], b[k]}`` (a 3-bit index with
``b[k-2]`` most significant) of the active zone's 8-entry table. Bits before
the first bit of a fragment count as zero. A code ``c`` asks the writer to
move a transition at bit ``k`` earlier by ``c / 32`` of a bit period; it has no
effect where ``b[k] = b[k-1]``.

Read path
=========

Read gate and descriptor
------------------------

The descriptor is sampled in the cycle in which ``i_read_gate`` is first seen
high. A fragment with ``i_frag_cont`` low announces a new sector. Every
announced sector is delivered exactly once, in the order of announcement, as
a data packet or as a status-only packet. The controller raises the read gate
so that the preamble reaches the ADC port in the cycle after the gate is first
seen high, within 4 bits, because gain and timing acquisition start there. The
read path searches for the sync marks until the data field starts, the search
window of the sync unit section ends, or the gate falls.

If the sequence queue already holds eight sectors when a sector is announced,
that sector is lost (see Output stream stalled).

After a write that changes the frequency of the selected zone (``CTRL.ZONE``
or that zone's ``ZONE_FREQ``), the read gate must first be seen high 20 edges
or more after the edge that ends the access phase of the write, because timing
recovery forms a new reciprocal of the frequency (timing recovery section, Tone
kernel) and the front end delays the gate's mode by three register stages. A
gate first seen high 19 edges or fewer after that edge acquires at least in
part with the reciprocal of the earlier frequency, and it sets
``STATUS.ITR_ERROR``, ``IRQ.ITR`` and ``itr_error`` in the status of its
sector. After reset the reciprocal of the reset
zone's frequency is ready, so this rule applies only after such a write.
Such a write may come as soon as the gate is first seen low. Timing recovery
keeps the frequency that it took at the start of each fragment, so the samples
of the ended fragment still in the read path are finished at their own zone's
frequency.

A fragment with ``len`` not zero ends after ``len`` data bits. The read path
then holds its loops until the gate rises again with ``i_frag_cont`` high and
the same tag. The next fragment is found by its resync mark. A gate that rises
with ``i_frag_cont`` high and another tag, or with no split sector pending, has
no effect, and the loops keep holding (or stay idle) until the right
continuation. A gate that falls inside a data field before the sector is
complete, with no continuation announced, truncates the sector.

The gate may fall as soon as the last data bit of a fragment has passed the
ADC port, that is, in the first cycle whose ADC word starts after that bit.
The read path takes the samples that the data field needs whatever the gate
does after that bit. A fragment whose ``len`` is not zero then ends normally.
For the last fragment, a gate first seen low in a cycle whose ADC word starts
8 bits or more after the last postamble bit always has the postamble checked.
A gate that falls after the last data bit and before that point never
truncates the sector. It sets ``cycle_slip`` unless the decisions of the
postamble were already complete, in which case the postamble is checked as
usual. That can happen at the faster zones for a fall in its last bits.

The gate may stay high past the postamble, or past the last data bit of a
fragment whose ``len`` is not zero. The read path then ends the fragment at its
data as if the gate had fallen there. The samples after it are ignored, the
loops stop following the track (or hold for the continuation) within a
pipeline delay, and the later gate fall has no further effect. The sector
boundary at which the parameter banks are copied still waits for the gate to
fall.

Read data packets
-----------------

A sector with a complete data field is delivered as a packet of 1,054 beats
carrying the descrambled payload in the byte order of the write packet. A
sector with no complete data field (no sync mark, truncated or overrun), and a
sector finished by force before its first decoder round or during a detector
pass, is delivered as a status-only packet of one beat with ``TDATA`` zero and ``TLAST`` high.
``TUSER[7:0]`` carries the tag on every beat, and ``TUSER[71:8]`` carries the
status word on the last beat and zero on the others. ``o_rd_tvalid`` is never
taken back before the beat is accepted, and ``TDATA`` and ``TUSER`` hold while
``o_rd_tvalid`` is high and ``i_rd_tready`` low.

Status word
-----------

The status word is 64 bits, given below from bit 0.

.. list-table:: Status word
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``result``
     - 0 clean, 1 corrected, 2 failed, 3 no data
   * - 2
     - ``crc_ok``
     - CRC of the delivered payload matches
   * - 3
     - ``syndrome_zero``
     - hard decisions of the last decoder round have zero syndrome
   * - 10:4
     - ``iterations``
     - decoder iterations used by the sector, all rounds
   * - 13:11
     - ``passes``
     - detector passes used
   * - 14
     - ``sm1_missed``
     - data field started by SM2
   * - 15
     - ``no_sync``
     - neither sync mark found
   * - 16
     - ``truncated``
     - read gate fell inside the data field
   * - 17
     - ``overrun``
     - no sample array was free at the start of the data field
   * - 18
     - ``forced``
     - finished by force to free its sample array, or its LLR array for a
       newer sector (see Forced release)
   * - 19
     - ``cycle_slip``
     - postamble found one bit early or late, not found, or left unchecked
       by a gate fall (see Read gate and descriptor). Noise alone can also
       set it.
   * - 20
     - ``ta``
     - thermal asperity inside the data field
   * - 21
     - ``itr_error``
     - an error of timing recovery whose event came 34 cycles
       (``TRACK_DELAY`` + 2) or more before the sync unit ended the sector
       (sync and sequencing section, Other flags). A later error, which can
       come over the last data words, sets only ``STATUS.ITR_ERROR`` (with
       ``IRQ.ITR`` when that bit rises), or this bit of the next sector when
       that sector's gate is first seen high within about 20 cycles after
       those words passed the ADC port.
   * - 22
     - ``split``
     - the sector was split by a servo wedge
   * - 23
     - ``lost_before``
     - a sector announced before this one was lost
   * - 39:24
     - ``erase_start``
     - first data bit of the erasure span
   * - 55:40
     - ``erase_len``
     - data bits in the erasure span, 0 when there is none
   * - 63:56
     - ``changed``
     - hard decisions of the last round that differ from the channel LLR
       signs, saturated at 255

A status-only packet has result no data, except for a sector released by
force before its first decoder round or during a detector pass, whose
status-only packet has result failed. A sector is reported clean or corrected only when both ``crc_ok`` and
``syndrome_zero`` are set. It is clean when it converged in its first decoder
round with ``changed`` zero and corrected otherwise. Every other sector with a
data field is failed, and its payload is the descrambled hard decisions of its
last decoder round.

Sector sequence
---------------

Every sector announced while fewer than eight sectors are queued takes a place
in the sequence queue. It keeps that place until the last beat of its packet
has been accepted, so the sector whose packet is in flight counts in the queue.
``STATUS`` gives the queue depth. The detector and the decoder can work on two
sectors at once, but packets leave in the order of announcement, and a sector
that finishes early waits for the older ones.

A sector takes the limit and predictor sets that are active in its
announcement cycle and keeps them until it is delivered. Its samples meet the
equalizer coefficients that were loaded up to its announcement, as adapted
since, and the detector takes the target of the end of its data field (see
Parameter banks).

The statistics and interrupts of each sector are updated when its packet is
delivered, or, for a lost sector, when it is announced (see Statistics).

Read gate dropped with sectors in process
-----------------------------------------

A fall of the read gate ends only the capture of the sector that is in its
data field, if there is one. Sectors whose data field is complete keep their
arrays, run their detector passes and decoder rounds up to their limits as
with the gate high, and are delivered in order, each exactly once. A sector
whose mark has not been found when the gate falls is delivered as a
status-only packet with ``no_sync``. No sector is released by force while the
gate is low, because no array is being filled. ``STATUS`` shows the read path
busy until the last queued packet has been accepted.

Read gate dropped inside a data field
-------------------------------------

A gate that falls after the first mark of a sector has been found and before
its last data bit has passed the ADC port, in a fragment whose ``len`` is zero,
truncates the sector. A fall within the last few data bits can still leave the
data field complete, with ``cycle_slip``, because the read path takes three
stream words after the fall (sync and sequencing section, Data field).
The sample array is freed without a detector pass, and the sector is
delivered in its place in the order as a status-only packet. Its status word
has ``result`` no data, ``truncated`` set and ``crc_ok``, ``syndrome_zero``,
``iterations``, ``passes`` and ``changed`` zero. The flags found before the
fall (``sm1_missed``, ``split``, ``ta`` with the erasure span, ``itr_error``)
are reported as found, and ``cycle_slip`` is clear. The packet counts in
``CNT_NO_DATA`` and sets ``IRQ.DONE`` only.

The same outcome holds when a new sector is announced while a split sector
waits for its continuation, and when the resync mark of a continuation is not
found. A gate fall after the last data bit of a fragment whose ``len`` is not
zero has passed the ADC port is the normal end of that fragment.

Output stream stalled
---------------------

While ``i_rd_tready`` is low the formatter holds its beat and the queued
sectors keep decoding. A finished sector with a data field keeps its LLR array
until its packet has been sent, so at most three such sectors can wait for
delivery. Later sectors keep their sample arrays while they wait for an LLR
array, and each of them is released by force when a newer sector is captured
into the last free sample array. They are delivered as failed status-only
packets with ``forced``, so a stall does not cause an overrun.

A sector announced while eight sectors are queued is lost. It is never
delivered, ``CNT_LOST`` is incremented and ``IRQ.LOST`` is set. The next
sector that is queued after it carries ``lost_before``, which therefore marks
the place in the order where one or more sectors are missing. When the
stream accepts beats again, the queued sectors are delivered in order. As an
example, a stall that begins while the queue is empty and lasts over the
announcement of n > 8 sectors loses the last n - 8 of them. The queue has room
again only once the last beat of the oldest packet has been accepted, and the
first sector announced after that carries ``lost_before``.

Forced release
--------------

A sector is released by force when a newer sector is being captured into the
last free sample array and the number of rows that the capture has written
reaches the release row of the zone's ``ZONE_CTRL``. The released sector is
the oldest sector that holds a sample array and is not being captured. Once
the number of rows written reaches the last-pass row, that sector starts no
further detector pass. Both conditions act one cycle after the row count
reaches them. A sector is
released at most once, and the release frees its sample array so that the
next sector finds one.

The oldest sector in the queue is released by force instead, while the rows
written leave at least the return time of its LLR array (scheduler, section
5.2) below both the last-pass row and the release row, when all three LLR
arrays are held and the sector that the release would take is waiting for an
LLR array for its first pass, while the oldest sector has ended its last
detector pass and is in its last decoder round, or waits for that round while
the decoder is idle. With fewer rows left, or with the decoder busy on a
younger sector, the release could not save the waiting sector, so it is not
made. The oldest sector is the first sector whose
packet can free an LLR array, so a hard sector that runs to its limits gives
way to the easier sector behind it. It is delivered as the table below gives
for a sector waiting for the decoder or in a decoder round, and the waiting
sector then takes the LLR array of its packet. The release at the release
row is not held back by this one, so it still takes the waiting sector while
that sector holds its sample array. The two releases never fall due in the
same cycle, because the rows written lie at or past the release row when the
waiting sector is released and at least the return time below it when the
oldest sector is.

A released sector that is delivered with data carries the decisions of its
last decoder round, as listed below, and its status has ``forced`` set. It is reported clean or
corrected only when that round ended with zero syndrome and the CRC of the
payload matches, and failed otherwise. When it is delivered it counts in
``CNT_FORCED`` and in the counter of its result, and it sets ``IRQ.FORCED``,
``IRQ.DONE`` and, when failed, ``IRQ.FAILED``. A failed status-only packet
counts in ``CNT_FAILED``, not in ``CNT_NO_DATA``, and its ``passes`` and
``iterations`` update ``LAST_ITERS``.

.. list-table:: Forced release
   :header-rows: 1
   :widths: 30 70

   * - Sector when released
     - Outcome
   * - Waiting for a detector pass, after a decoder round
     - delivered with the decisions of its last round
   * - Waiting for the decoder
     - one decoder round of exactly one iteration, then delivered with its
       decisions
   * - In a decoder round
     - the round ends at its next layer boundary and writes its decisions,
       which are delivered
   * - No decoder round yet (waiting for or in its first pass)
     - the pass, if any, is stopped, and the sector is delivered as a failed
       status-only packet with ``passes`` as started and ``iterations`` zero
   * - In a later detector pass
     - the pass is stopped, and the sector is delivered as a failed
       status-only packet with ``passes`` as started, ``iterations`` as used
       and ``syndrome_zero`` clear. The pass has overwritten part of the
       decisions of the last round, so no payload is sent.

A detector pass takes 2,420 cycles (``make test-det_unit``), which is 38 rows
of data at 1.6 Gb/s and 67 rows at 2.8 Gb/s. When the release row is at least
that many rows past the last-pass row, a pass of the released sector that was
running at the last-pass row has ended before the release row, so the last
case of the table does not occur. The reset
values of ``ZONE_CTRL`` (last-pass row 58, release row 140) meet this in every
zone.

The case can be told from the packet alone. A forced status-only packet with
``iterations`` above zero comes from a stopped later pass, and a forced packet
with a payload was never stopped in a pass, so its payload holds the decisions
of its last decoder round.

Predictor training
------------------

While ``TRAIN_CTRL.EN`` is set, the detector trains a working set of the 16
noise predictors on sectors that the decoder has corrected, and the trained
set is written into the active predictor set at sector boundaries. The
arithmetic of the trainer is given in the detector unit section and the
choice of sectors in the scheduler unit section.

A sector is trained on when its last decoder round ends with zero syndrome
while ``EN`` is set, the detector is idle, no other sector waits for a
detector pass and the pressure condition of the forced release does not hold,
that is, no newer sector is being captured into the last free sample array. A
sector whose last detector pass used up the pass limit has given up its
samples by then and is not trained on either. The training pass reads the
first ``TRAIN_CTRL.ROWS`` rows of the sector's samples and decoded bits, and
the sector is then delivered with the packet and status word that it would
have without training. A sector that ends with zero syndrome while ``EN`` is
set and is not trained on is skipped. ``TRAIN_PASSES`` and ``TRAIN_SKIPPED``
count the two cases. A sector whose last round does not end with zero syndrome
counts in neither. The CRC is checked only at delivery, so a sector whose
round ends with zero syndrome and whose CRC then fails (for example one read
with a wrong LBA) is a candidate like any other, and its hard decisions, a
codeword, are trained on. When the pressure condition comes up during a
training pass, the pass ends at its next row and the updates already made
stand. A training pass delays the delivery of its sector, and of the sectors
queued behind it, by its own length. It also holds the detector, so a sector
whose data field ends during it waits for its own detector pass. Because no
training pass starts while a sector waits for the detector, training delays
a sector with P detector passes by at most P + 1 training passes (scheduler,
section 6.4).

The working set is loaded from the active predictor set at reset, in the
cycle after a predictor bank switch and in the cycle after the access phase
of a write that sets ``EN`` from 0 to 1. A load drops the updates that have
not been written back. The first sector boundary after the end of a training
pass writes the trained set into ``PRED_ACTIVE`` when ``EN`` is set in the
boundary cycle, and drops it otherwise. A sector uses the predictor set that
was active in its announcement cycle (see Sector sequence), so a trained set
is used from the first sector announced at its boundary or later, and never
inside a sector. Clearing ``EN`` stops new training passes, and a training
pass that is running then runs to its end without a write-back.

Events that meet in one cycle, or on one register, are resolved as the table
below gives. The boundary is the sector boundary of Parameter banks, and a
write acts in the cycle of its access phase.

.. list-table:: Predictor training events in one cycle
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - A predictor bank switch and a write-back at the same boundary
     - The shadow set is copied and the trained set is dropped. The working
       set is loaded from the copied set in the next cycle, and
       ``IRQ_STATUS.BANK`` is set.
   * - A write-back, and a write that clears ``EN`` at the boundary
     - The write-back is made, because ``EN`` is taken as it is in the
       boundary cycle. No training pass starts after the write.
   * - A write that sets ``EN`` from 0 to 1 at the boundary, with a
       training pass ended before it
     - No write-back at that boundary. The working set is loaded in the next
       cycle from the active set as the boundary left it.
   * - A write that sets ``EN`` from 0 to 1, and a predictor bank switch at
       the same boundary
     - One load, from the copied shadow set, in the next cycle.
   * - A training pass that ends in the boundary cycle
     - Its updates are written at the next boundary.
   * - A boundary during a training pass, with the updates of an earlier
       pass not yet written
     - No write-back. All the updates are written at the first boundary after
       the pass.
   * - A load (a predictor bank switch, or a write that sets ``EN``) during
       a training pass
     - The pass ends its updates, runs to its end and is not written back.
   * - A boundary in the cycle of a load, the cycle after a predictor bank
       switch or after a write that sets ``EN``, with updates pending (for
       example those of a training pass that ended in the boundary cycle of
       the switch)
     - No write-back in the load cycle. The load drops the pending updates.
   * - A write that sets ``EN`` from 0 to 1 with its access phase in the
       cycle before a boundary, with updates pending
     - The boundary is the load cycle, so no write-back is made there and the
       load drops the updates.
   * - An APB read of ``PRED_ACTIVE`` whose setup phase is in the boundary
       cycle of a write-back
     - The read returns the value before the write-back. A read set up in the
       next cycle or later returns the trained value.
   * - A write of ``BANK_SWITCH`` bit 2 at the boundary of a write-back
     - The write-back is made. The switch is applied at the next boundary,
       where it wins over any write-back due there.
   * - A reset during a training pass or with a write-back due
     - Both are dropped. The working set and ``PRED_ACTIVE`` take the reset
       predictors, and ``TRAIN_CTRL``, ``TRAIN_PASSES`` and
       ``TRAIN_SKIPPED`` their reset values.

Multi-read averaging
--------------------

Multi-read averaging recovers a sector that fails when read once. Firmware
reads the sector again on later revolutions, and the channel sums the
equalized samples of the good reads and decodes each read from the average,
so that noise that differs from read to read falls while the written signal
stays. Noise fixed at write time (transition jitter and shift) is the same in
every read and is not reduced. With a share ``a`` of the noise power
independent from read to read, N reads gain at most
``-10 log10(a / N + 1 - a)`` dB, and every read must still acquire gain,
timing and the sync marks on its own.

Firmware opens a session by writing the sector's LBA to ``AVG_LBA_LO`` and
``AVG_LBA_HI`` and setting ``AVG_CTRL.EN``. A sector announced (``i_frag_cont``
low) while ``EN`` is set and whose descriptor LBA equals ``AVG_LBA`` is an
averaged read, and every other sector is read as before. An averaged read
keeps the ``EN``, ``SIGN_LIMIT`` and pending ``CLEAR`` of its announcement
cycle for all of its processing, and its continuation fragments belong to it.

The session keeps the sum in the arrays of slot 2, the accumulator. It takes
them in the first cycle after ``EN`` is set in which the sequence queue is
empty (``STATUS`` queue depth zero) and holds them until ``EN`` is
cleared and every averaged read announced with the accumulator held has
posted its outcome. ``AVG_STATUS.HELD`` shows it. While the accumulator is
held, the sectors share the other two slots, so a forced release (see Forced
release) falls due when a newer sector is captured into the last free of
those two, and at most two finished sectors can wait for delivery under a
stalled stream. Averaging is meant for a sector read alone, with the gate
raised for it and firmware idle on the stream. An averaged read announced
before the accumulator is held, for example when ``EN`` is set while
sectors are streamed, is read as a single read with outcome ``NO_ACC``.

An averaged read is captured exactly as a single read. Its samples do not
adapt the equalizer or the target while it is captured. Once its data field
has ended and its postamble check is done, it is merged into the sum only
when it has a complete data field, no ``cycle_slip``, no ``itr_error``, the
equalizer and target set of the session's first merged read, the accumulator
held at its announcement, ``READS`` below 31, and a merge that can start
before the last-pass row. Otherwise it is decoded from its own samples as a
single read, and ``AVG_STATUS.OUTCOME`` gives the first check that failed in
the order of the scheduler section (section 7.3). The merge adds each row of
the read to the stored sum, except rows touched by its erasure span and rows
whose signs disagree with the sum in more than ``SIGN_LIMIT`` places, and
the read is then decoded from the average of each row (buffer section 4).
A merge takes at most 2,400 cycles and precedes the read's first detector
pass, so a merged read is delivered up to that much later than a single
read would be.

Every averaged read is delivered once, in order, as any sector. Its packet
has the same format and its status word the same fields. The payload and the
status come from decoding the average for a merged read and from the read's
own samples otherwise. The flags (``sm1_missed``, ``cycle_slip``, ``ta``,
``itr_error``, ``split`` and the others) are those of this read. The
erasure span of a merged read is the part of its own span that lies in rows
that no merged read has added since the last clear (buffer section 4.4), so
a span shrinks as later reads fill its rows, and it is empty once each of
its rows has been added once. An averaged read is never trained on and
counts in neither ``TRAIN_PASSES`` nor ``TRAIN_SKIPPED``.

``AVG_CTRL.CLEAR`` empties the sum before the next averaged read. Clearing
``EN`` ends the session. Neither touches an averaged read already announced,
which completes under the sum and settings it began with. A block reset ends
the session and empties the sum.

While a session is open, the release row of the zone must lie at least the
rows of a detector pass (2,420 cycles, 38 rows at 1.6 Gb/s and 67 rows at
2.8 Gb/s) past its last-pass row, as the reset values do, because a merge is
never stopped and ends before the release row only under this rule.

Events that meet an averaged read are resolved as the table below gives. A
write acts in the cycle of its access phase.

.. list-table:: Averaging events
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - ``EN`` cleared while an averaged read is announced, captured or
       merging
     - The read completes as it began. It is merged when its checks pass,
       its outcome is posted, and the accumulator is freed in the cycle
       after the posting. Sectors announced after the write are single reads
       and post nothing.
   * - ``EN`` set again before the accumulator has been freed
     - The session goes on with its sum and ``READS``.
   * - ``CLEAR`` written while an averaged read is announced, captured or
       merging
     - The read completes under the old sum. The sum is emptied after its
       merge, or at the decision of the first averaged read announced after
       the write, before that read's checks, and ``READS`` reads zero from
       then on.
   * - ``CLEAR`` written with no averaged read in process
     - The sum is emptied at once. A read set up in the third cycle after
       the access phase or later finds ``READS`` zero and ``CLEAR`` low.
   * - A bank switch of the equalizer or target group between two averaged
       reads, or an LMS update while a single read is captured between them
     - With ``READS`` above zero, the second read and every later one is not
       merged, with outcome ``EQ_SET``, until ``CLEAR`` or the end of the
       session. With ``READS`` zero the second read starts a new record.
   * - A bank switch of the predictor or limit group between averaged reads
     - No effect on the merge. The next averaged read takes the new sets.
   * - A bank switch in the cycle in which a merge starts
     - The merge reads no bank register. The switch acts on the next sector
       announced, as any switch at a boundary.
   * - Read gate dropped inside the data field of an averaged read
     - Not merged, outcome ``TRUNCATED``. Delivered as a status-only packet
       as in Read gate dropped inside a data field.
   * - Neither sync mark found in an averaged read
     - Not merged, outcome ``NO_SYNC``, status-only packet with
       ``no_sync``.
   * - A servo wedge inside an averaged read
     - The sector is split as any sector and is merged when its checks pass.
       A slip in the first fragment is not flagged, because the resync mark
       restarts the data count (sync unit, section 4.4). It leaves the
       rows after it with signs that disagree with the sum, and the sign
       check keeps them out.
   * - An averaged read released by force before its merge
     - Not merged, outcome ``LAST_PASS``, delivered as Forced release gives.
   * - An averaged read released by force after its merge and before its
       first decoder round
     - Delivered as a failed status-only packet with ``forced``. Its
       samples stay in the sum, and its outcome is ``MERGED``.
   * - An averaged read followed by another sector in the same gate
     - The merge and the first pass run while the next sector is captured.
       The averaged read may reach the release row before its first decoder
       round and is then delivered as above.
   * - An averaged read with ``READS`` at 31
     - Not merged, outcome ``READS_FULL``, decoded as a single read.
   * - Reset during a merge
     - The merge is dropped, the session ends, every count is cleared and
       ``AVG_CTRL`` and ``AVG_STATUS`` take their reset values. An APB
       access in the first cycle after reset finds the reset values.
   * - An APB read of ``AVG_STATUS`` set up in the cycle that ends at the
       edge of a change
     - All fields as before the change. A read set up in the next cycle finds
       all fields as after it, and ``IRQ_STATUS.AVG`` and the averaging
       counters one cycle later (see Multi-read averaging in Registers).

Reset
=====

The block has one clock domain, so a reset always resets all of it. Reset
begins at the first edge at which ``i_rst_n`` is sampled low and ends at the
first edge at which it is sampled high, called edge E below. At the first low
edge every sector in flight is dropped without a packet or a write status,
every array becomes free and the registers take their reset values. From the
cycle after that edge until edge E the outputs hold the values below, so no
port completes a transfer while the block is in reset, and inputs offered in
reset are neither taken nor remembered.

.. list-table:: Outputs in reset
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value
   * - ``o_wr_tready``, ``o_rd_tvalid``, ``o_wb_valid``, ``o_wst_valid``
     - 0
   * - ``o_pready``, ``o_pslverr``, ``o_prdata``, ``o_irq``
     - 0
   * - ``o_vga_code``
     - ``VGA_INIT`` reset value
   * - ``o_ctle_code``
     - zone 0 CTLE reset value

Inputs sampled at edge E are taken as in normal operation. The ports behave
as below in the first cycles after reset, so that every port can be used in
the cycle that ends at edge E.

.. list-table:: Ports after reset
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Behaviour
   * - APB
     - A setup phase sampled at edge E is taken, and its access phase
       completes in the next cycle with ``o_pready`` high. An access phase
       that was already in progress when reset ended completes in the same
       way, one cycle after edge E, as if its setup phase had been sampled
       there.
   * - Read, write and servo gates
     - A gate sampled high at edge E is ignored until it falls, so a sector
       or wedge in progress at reset is never resumed. A gate sampled low at
       edge E and high at a later edge is a rise. Timing recovery holds the
       reciprocal of the reset zone's frequency from edge E on, so a read
       gate can rise at the edge after edge E.
   * - Write data stream
     - ``o_wr_tready`` stays low until a sector is announced by a write gate.
       The first beat offered after reset is taken as the first beat of a
       packet, also when it is the rest of a packet cut by reset.
   * - Write bus and write status
     - ``o_wb_valid`` and ``o_wst_valid`` stay low until a sector announced
       after reset is written.
   * - Read data stream
     - A packet in flight at reset is cut without ``TLAST``, and the sink must
       drop what it has of it. ``o_rd_tvalid`` stays low until a sector
       announced after reset is delivered.
   * - ADC and VGA code
     - Samples are ignored and the VGA code keeps its reset value until a
       read gate rise or a write of ``FE_CFG``.
   * - CTLE code
     - Follows the ``ZONE_CTRL`` CTLE field of the selected zone one cycle
       later.
   * - Interrupt
     - ``o_irq`` stays low until an enabled status bit is set after reset.

Errors and special cases
========================

The outcome of each error and special case is given below.

.. list-table:: Errors and special cases
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - SM1 corrupted or missed
     - SM2 starts the data field, ``sm1_missed`` set
   * - Both marks missed
     - status-only packet with ``no_sync``, ``IRQ.NO_SYNC``
   * - TA pop mid-sector
     - fast baseline recovery, other loops held, erasure span in the status
   * - Servo wedge inside a sector
     - loops held, reacquisition on the resync field, same arrays continue,
       ``split`` set
   * - Read gate dropped with sectors in process
     - they finish and are delivered in order, each once (see Read gate
       dropped with sectors in process)
   * - Read gate dropped inside a data field
     - status-only packet with ``truncated`` and result no data (see Read gate
       dropped inside a data field)
   * - No sample array free at data start
     - status-only packet with ``overrun``, ``IRQ.OVERRUN``
   * - Sample array needed while all three are busy
     - oldest sector finished by force with the decisions of its last decoder
       round and delivered with ``forced``, ``IRQ.FORCED``; a sector forced
       before its first decoder round is a failed status-only packet (see
       Forced release)
   * - Sample array needed while the sector that would be released waits
       for an LLR array for its first pass
     - oldest sector in the queue, in its last decoder round, finished by
       force with the decisions of that round and delivered with ``forced``,
       ``IRQ.FORCED`` (see Forced release)
   * - A newer sector captured into the last free sample array during a
       training pass
     - the training pass ends at its next row with its updates, and the
       trained sector is delivered as without training (see Predictor
       training)
   * - Bank switch requested mid-sector
     - the sector keeps the old sets, and the next sector announced takes the
       new ones (see Parameter banks)
   * - Write input runs dry inside a sector
     - zeros written, late beats discarded to ``TLAST``, ``UNDERRUN``,
       ``IRQ.WRITE``
   * - Write packet short, long or with a wrong tag
     - padded, cut or discarded at ``TLAST``, write status code, ``IRQ.WRITE``
   * - Sequence queue full when a sector is announced, for example under
       a stalled output stream
     - sector never delivered, ``CNT_LOST``, ``lost_before`` on the next
       sector queued, ``IRQ.LOST`` (see Output stream stalled)
   * - Reset in mid-operation
     - sectors in flight dropped, every port idle until reset ends (see Reset)
   * - Postamble one bit early or late, or missing, or corrupted by noise
     - ``cycle_slip``
   * - Interpolator count differs from the phase advance
     - sticky ``STATUS.ITR_ERROR``, ``IRQ.ITR``, and ``itr_error`` in the
       sector status except for an error found too late (see Status word)
   * - Read gate raised over a track without a preamble, for example an
       erased sector
     - the range check of timing recovery works on noise and can set
       ``STATUS.ITR_ERROR`` and ``IRQ.ITR``
   * - Averaged read that fails a check of the merge
     - decoded as a single read, outcome in ``AVG_STATUS``, ``IRQ.AVG``
       (see Multi-read averaging)

Servo
=====

Servo format
------------

Servo wedges are written once, at a fixed servo bit rate of 1.6 Gb/s (two ADC
samples per servo bit) in every zone. The servo gate is high from at most 16
servo bits before the servo preamble to the end of burst D. A wedge has the
fields below, in this order.

.. list-table:: Servo wedge fields
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Servo bits
     - Content
   * - Servo preamble
     - 64
     - ``0011`` repeated, a tone of 8 ADC samples per period
   * - Address mark
     - 16
     - ``E2B4`` hexadecimal, most significant bit first
   * - Track number
     - 32
     - 16-bit Gray code, most significant bit first, each bit as a
       Manchester pair (``1`` as ``10``, ``0`` as ``01``)
   * - Wedge number
     - 16
     - 8-bit Gray code, most significant bit first, Manchester pairs
   * - Pad
     - 8
     - ``0000``  ``0000``
   * - Bursts A, B, C, D
     - 4 x 40
     - 32 bits of ``0011`` repeated, then 8 zero bits, in each burst. The
       amplitude of each burst depends on the head's offset from the track.

The burst amplitudes of a head at offset ``x`` (in track pitches, -0.5 to
0.5) are ``A = 0.5 + x`` and ``B = 0.5 - x``, and ``C = 0.5 + y`` and
``D = 0.5 - y`` with ``y = x + 0.5`` for negative ``x`` and ``y = x - 0.5``
otherwise, relative to the data-field amplitude.

Servo results
-------------

For each wedge the servo demodulator reports the decoded track and wedge
numbers (Gray code converted to binary), the four burst amplitudes and
the position error ``PES = (A - B) / (A + B)`` as a signed fraction with 15
fractional bits. The amplitude of a burst is the magnitude of a single-bin DFT
at the burst tone over a window inside the burst. An address mark that is not
found in the search window sets ``am_missed`` and no other result. The window,
the bit-phase rule and the amplitude scale are given in the servo unit section. Results are given in
the ``SERVO_*`` registers and raise ``IRQ.SERVO``.

At the ports, with the plant model's servo wedges at an SNR of 30 dB or more
and a head offset ``x`` from -0.5 to 0.5, the track and wedge numbers must be
exact, ``am_missed`` low and ``|SERVO_PES / 2^15 - 2x|`` at most 0.06. The
plant's burst amplitudes give ``(A - B) / (A + B) = 2x``, and the bound
leaves room for the noise and the 6-bit ADC rounding of the 48 samples of
each burst window.

Servo field checks
------------------

The track and wedge numbers carry no check bits, so a number decoded wrongly
at low SNR is reported like a correct one. One wrong Manchester bit of a
Gray code changes the binary number by up to ``2^(i+1) - 1`` for bit ``i``,
so a single error can name a track far from the head. The channel does
not flag such a result, and the controller must check every wedge against the
wedges before it:

* A wedge number is accepted only when it is the previous accepted wedge
  number plus one, modulo the number of wedges per revolution.
* A track number is accepted only when it lies within the distance the head
  can travel in one wedge interval of the track predicted from the previous
  accepted wedges, that is, the last track plus the present velocity.
* A wedge that fails either check is treated as missing, like one reported
  with ``am_missed``. Its position error is not used, and the servo loop runs
  on its prediction for that wedge.
* Several missing wedges in a row, a number that the controller sets, count
  as a loss of servo, after which the controller stops writing and finds the
  track again from wedges that agree with each other.

Writing must stop at the first wedge that fails the checks, because a head
position taken from a wrong track number cannot be told from a real off-track
event.

Read path connections
=====================

The read path is joined inside ``flw_top`` as listed below, for a model that
runs the units of the read front end cycle by cycle. A connection is direct
unless the table gives registers, and each register delays by one cycle.

.. list-table:: Read path connections
   :header-rows: 1
   :widths: 38 30 32

   * - From
     - To
     - Connection
   * - flw_sync ``o_mode``, ``o_hold``, ``o_cont``
     - flw_fe ``i_mode``, ``i_hold``, ``i_cont``
     - direct
   * - flw_fe ``o_mode``, ``o_hold``, ``o_cont``
     - flw_itr ``i_mode``, ``i_hold``, ``i_cont``
     - direct (flw_fe carries them with its samples)
   * - flw_sync ``o_hold``
     - flw_eq ``i_hold``
     - direct
   * - flw_sync ``o_data_mark``
     - flw_eq ``i_data_mark``
     - direct
   * - flw_eq ``o_capture_target``
     - flw_sync ``i_target``
     - direct
   * - flw_regs bank switch of the equalizer or target group (the cycle of
       the boundary)
     - flw_eq ``i_load_taps``, ``i_load_target``, with the copied sets on
       ``i_bank_taps``, ``i_bank_target``
     - 26 registers (``EQ_LOAD_DELAY``, which is ``FE_LATENCY`` +
       ``ITR_LATENCY`` + 2)
   * - flw_fe ``o_sample``, ``o_valid``
     - flw_itr ``i_sample``, ``i_valid``
     - direct
   * - flw_itr ``o_word``
     - flw_eq ``i_word``
     - direct
   * - flw_eq ``o_err_valid``, ``o_base_err``, ``o_gain_err``
     - flw_fe ``i_err_valid``, ``i_base_err``, ``i_gain_err``
     - direct
   * - flw_eq ``o_word``
     - flw_sync ``i_word``
     - direct
   * - flw_fe ``o_ta``
     - flw_sync ``i_ta``
     - direct
   * - flw_itr ``o_error_event``
     - flw_sync ``i_itr_error``
     - direct
   * - ``ZONE_CTRL`` CTLE field of the zone
     - flw_fe ``i_ctle``
     - direct from the register
   * - ``ZONE_FREQ`` of the zone
     - flw_itr ``i_freq``, flw_sync ``i_zone_freq``
     - direct from the register
   * - ``STAT_CLEAR`` write
     - flw_itr ``i_error_clear``
     - direct, in the access phase of the write

``flw_top`` gives flw_sync ``TRACK_DELAY`` = 32, which is ``EQ_LOAD_DELAY`` +
``EQ_LATENCY`` + 2. The sector buffer is the
instance ``u_buf`` of ``flw_top``.

.. include:: registers.rst

.. include:: code.rst
