==============================
Sync and sequencing (flw_sync)
==============================

1. Design
=========

flw_sync has two halves. The mode sequencer works in the time of the ADC port.
It follows the read gate and tells flw_fe, flw_itr and flw_eq which mode the
samples of each cycle belong to. The capture side works on the equalized words
of flw_eq, which arrive a fixed pipeline delay later. It finds the sync marks
on the tentative decisions, counts the data field, packs the equalized samples
into rows of 256 and writes them to the sample array that flw_sched offers.
It also checks the postamble and reports every sector to flw_sched.

The capture side sees the sequencer's mode through a delay line of
``TRACK_DELAY`` cycles, so it knows which fragment the arriving words belong to
without a tag on the words. ``TRACK_DELAY`` is a module parameter (default 24).
It must lie between two and six cycles above the latency from the ADC port to
the ``eq_word_t`` input. A shorter delay cuts off the last words of a fragment,
and a longer one arms the mark search after SM1 has passed at the top zone.
The top level sets it two cycles above that latency, which it sums from the
``FE_LATENCY``, ``ITR_LATENCY`` and ``EQ_LATENCY`` constants of the unit
packages plus one edge at each of the two hand-offs (30 cycles, so
``TRACK_DELAY`` = 32).

2. Ports
========

The ports are listed below. Register inputs follow the layouts of section 8.

=================== ===== ============================ ================================================
Port                Dir   Type                         Description
=================== ===== ============================ ================================================
``i_clk``           in    logic                        clock
``i_rst_n``         in    logic                        synchronous reset, active low
``i_read_gate``     in    logic                        read gate
``i_frag``          in    ``frag_t``                   fragment descriptor, sampled at the gate rise
``i_zone_freq``     in    [23:0]                       ``ZONE_FREQ`` of the active zone, Q2.22
``i_sync_cfg``      in    [31:0]                       ``SYNC_CFG`` register
``i_word``          in    ``eq_word_t``                equalized samples and tentative decisions
``i_ta``            in    logic                        TA flag or guard of flw_fe
``i_itr_error``     in    logic                        interpolator count error, one cycle per event
``i_target``        in    ``target_t``                 target of flw_eq
``i_array_free``    in    logic                        flw_sched has a free sample array
``i_queue_full``    in    logic                        sequence queue full
``o_mode``          out   ``read_mode_e``              mode of the samples at the ADC port
``o_hold``          out   logic                        hold of the loops (wedge or TA)
``o_cont``          out   logic                        the mode's fragment continues a split sector
``o_announce``      out   logic                        a new sector is announced, one cycle
``o_announce_frag`` out   ``frag_t``                   descriptor of the announced sector
``o_event``         out   ``sync_event_t``             capture event toward flw_sched
``o_data_mark``     out   ``data_mark_t``              data-field mark of each word toward flw_eq
``o_sample_req``    out   ``sample_req_t``             row writes to the owned sample array
``o_filling``       out   logic                        a sample array is being filled
``o_fill_rows``     out   [ROW_W-1:0]                  rows written to that array
``o_read_idle``     out   logic                        gate low and no sector before the end of its data
``o_boundary``      out   logic                        sector boundary of the parameter banks
=================== ===== ============================ ================================================

All outputs but ``o_boundary`` are driven from flops.

3. Mode sequencer
=================

3.1 Mode timing
---------------

The mode on ``o_mode`` in a cycle belongs to the ADC samples presented in the
same cycle. Each downstream unit carries the mode along its pipeline with the
samples it applies to. The gate is first seen high in cycle ``g`` and first
seen low in cycle ``f``. The sequence is listed in the table below.

====================== ==========================================================
Mode                   Cycles
====================== ==========================================================
``MODE_IDLE``          gate low and no fragment pending, or gate held past the
                       postamble (section 3.2)
``MODE_GAIN_ACQ``      ``g + 1`` to ``g + L``
``MODE_TIMING_ACQ``    ``g + L + 1`` to ``g + 2L``
``MODE_SYNC_SEARCH``   from ``g + 2L + 1`` until the data field starts or the
                       search ends without a mark
``MODE_DATA``          from the cycle after the capture side finds a fragment's mark
``MODE_HOLD``          from ``f + 1`` when the fragment has ``len`` not zero, gate
                       held past such a fragment, or gate high after a search
                       that ended without a mark (section 3.2)
====================== ==========================================================

At the gate fall the mode becomes ``MODE_HOLD`` if the descriptor of the
fragment had ``len`` not zero, and ``MODE_IDLE`` otherwise. A gate fall
overrides every other mode, and a gate rise that is taken restarts the
sequence from ``MODE_GAIN_ACQ`` in every mode.

The sequencer keeps the tag and ``len`` of the last rise it has taken (none
after reset). A rise with ``i_frag.cont`` low is always taken. A rise with
``i_frag.cont`` high is taken only when that ``len`` is not zero and that tag
equals ``i_frag.tag``, that is, when it continues the pending split sector.
Any other continuation is ignored together with its gate. The mode, ``o_hold``,
``o_announce``, ``o_announce_frag`` and the descriptor queue do not change at
its rise, and its fall is not seen, so the loops keep holding for the pending
sector (or stay idle) until the right continuation rises.

``o_cont`` is set to ``i_frag.cont`` at every rise that is taken and keeps
that value until the next one, so it is high exactly while the mode belongs to
a continuation of the pending split sector. It is low after reset. It changes
in the same cycle as the mode, and the units carry it along their pipelines
with the mode. A unit tells a continuation from a new sector by ``o_cont``
alone, never by the mode that came before the entry into ``MODE_GAIN_ACQ``: a
new sector that rises while the sequencer holds for a split sector follows
``MODE_HOLD`` and is still a new sector.

The acquisition length ``L`` in cycles covers 64 channel bits of a new sector's
preamble and 32 bits of the 64-bit resync field of a continuation:

* ``L = floor(ZONE_FREQ / 2^19)`` when ``i_frag.cont`` is low (16 cycles at
  4.0 bits per cycle, 9 cycles at 7.0);
* ``L = floor(ZONE_FREQ / 2^20)`` when ``i_frag.cont`` is high.

The preamble is expected at the ADC port from cycle ``g + 1``. The units count
their own acquisition windows from the entry into ``MODE_GAIN_ACQ``, so
``MODE_TIMING_ACQ`` and ``MODE_SYNC_SEARCH`` only bound them. The mark that
ends the search is SM1 or SM2 for a new sector and the resync mark for a
continuation (section 4.2). The change to ``MODE_DATA`` comes a pipeline delay
after the mark has passed the ADC port. flw_itr and flw_eq
treat ``MODE_SYNC_SEARCH`` and ``MODE_DATA`` alike, while flw_fe tracks the VGA
gain only in ``MODE_DATA``, so the gain is tracked again in the data of a
continuation.

3.2 Gate held past the data or the search
-----------------------------------------

A gate that stays high after a fragment's data ends the fragment as a fall
would. When the capture side has compared the postamble of a sector, the mode
becomes ``MODE_IDLE``. When it has taken the last data word of a fragment whose
``len`` is not zero, the mode becomes ``MODE_HOLD``. The change is seen on
``o_mode`` three cycles after the stream word that completes the postamble or
the data word arrives on ``i_word``. Only ``MODE_DATA`` is left this way, and a
gate fall or rise in the same cycle takes precedence. The fall that follows
gives the mode it would give anyway, and the capture side ignores the words
after the end.

A mark search that ends at its search window without a mark (section 4.2)
gives ``MODE_HOLD``, seen on ``o_mode`` three cycles after the stream word that
closes the window arrives on ``i_word``. Only ``MODE_SYNC_SEARCH`` is left this
way, and a gate fall or rise in the same cycle takes precedence. The mode stays
``MODE_HOLD`` until the gate falls, and the fall then gives ``MODE_HOLD`` or
``MODE_IDLE`` as for any fragment. A search that ends at the delayed gate fall
changes nothing, because the gate has already set the mode.

The capture side also moves the mode from ``MODE_SYNC_SEARCH`` to
``MODE_DATA`` when it finds a mark (section 3.1). None of these three changes
is made in the cycles ``g + 2`` to ``g + TRACK_DELAY + 1`` of a rise taken in
cycle ``g``, because the capture side is then still working on an earlier
fragment, and its result must not change the mode of the new one.

The mode must end there because the baseline loop of flw_fe and the
tracking loops of flw_itr and flw_eq run in ``MODE_SYNC_SEARCH`` and
``MODE_DATA``. Over erased track after a sector, or over an unwritten sector
whose search found no mark, these decision-directed loops would follow the
track, and the next sector would start from their drift.
Because the change is made on the equalized words, the loops still follow
about ``TRACK_DELAY`` + 3 cycles of the track beyond the fragment, and the 40
words of the search window beyond its delayed rise. The offset loop of flw_fe
learns only in the acquisition modes and is not affected.

3.3 Hold
--------

``o_hold`` is high while ``o_mode`` is ``MODE_HOLD`` or ``i_ta`` is high. It is
registered, so it follows ``i_ta`` by one cycle.

3.4 Announcement
----------------

A gate rise with ``i_frag.cont`` low announces a sector. ``o_announce`` is high
in cycle ``g + 1`` with the descriptor sampled in cycle ``g`` on
``o_announce_frag``. A gate that is high when reset is released is ignored
until it falls, and a gate rise during reset is not seen.

``i_queue_full`` is sampled in cycle ``g + 1``. A sector announced while it is
high is lost. flw_sched counts it, and the capture side processes its fields
without writing a row or reporting an event.

4. Capture
==========

4.1 Armed words
---------------

Every valid word of ``i_word`` carries eight decisions and eight samples, lane
0 first. The capture side processes a word in the cycle it arrives. A word is
*armed* when the mode delayed by ``TRACK_DELAY`` cycles is
``MODE_TIMING_ACQ``, ``MODE_SYNC_SEARCH`` or ``MODE_DATA`` in that cycle. The
delayed gate falls when the delayed mode becomes ``MODE_IDLE`` or
``MODE_HOLD``, and the delayed rise is the first cycle of a delayed
``MODE_GAIN_ACQ`` after a gate rise. The descriptor of a fragment is taken at
its delayed rise.

4.2 Sync marks
--------------

The decisions form one bit stream ``b``. For each armed word the capture side
checks the eight windows that end in the word's lanes. The window ending at bit
``e`` is ``b[e-15] .. b[e]``, compared with mark bit 15 down to mark bit 0 (the
mark's most significant bit first). The distance is the number of differing
bits. Bits before the first word after reset count as zero.

A new sector looks for SM1 (``BC12``) and SM2 (``51F6``) with the threshold
``SYNC_THR`` in words whose delayed mode is ``MODE_SYNC_SEARCH`` or
``MODE_DATA``, and with a threshold of zero in words whose delayed mode is
``MODE_TIMING_ACQ``, so that only an exact mark is taken while timing is
acquired. A continuation looks for the resync mark (``7E51``)
with ``RESYNC_THR`` in every armed word. A mark is found at the smallest ``e``
whose distance is at most the threshold, and SM1 wins over SM2 at the same
``e``. The search stops at the
first mark found. It also stops when 40 words of the fragment have arrived
after its delayed rise without a mark, because random data would soon match a
mark within the threshold. A word that arrives at the edge of the delayed rise
is not one of the 40. The first data bit of the fragment is listed in the
table below.

=========== ===================== ==================
Mark found  First data bit        ``sm1_missed``
=========== ===================== ==================
SM1         ``e + 49``            0
SM2         ``e + 1``             1
Resync      ``e + 1``             unchanged
=========== ===================== ==================

The bits between SM1 and the data field (gap and SM2) are not checked.

The exact match keeps the preamble from passing for a mark. The preamble tone
lies 7 bits from SM1 and from SM2 in every window, so at the reset
``SYNC_THR`` of 2 five decision errors in one window are enough. At the top
level's ``TRACK_DELAY`` the first armed word starts between preamble bits 51
and 66, while the interpolator's load takes effect at bits 67 to 83, so the
first one to four armed words hold decisions made before the timing is known.
The table below gives the slip runner's decision error rates over 1,000
sectors a case, and the range of the first word compared with
``SYNC_THR`` (``FLW_SLIP_MARKS=1`` with ``make model-rfe-slip
RFE_SLIP_TRACKS=200`` at the given ``RFE_SLIP_SNR``, ``RFE_SLIP_ZONES`` and
``RFE_SLIP_OFFSETS``, and with ``RFE_SLIP_TRACKS=40`` at 30 dB).

====== ======== ======== ================ ================ ====================
Zone   Offset   SNR      Preamble bits    Preamble bits    First bit compared
                         8 to 71          88 to 127        with ``SYNC_THR``
====== ======== ======== ================ ================ ====================
0      -0.2 %   4.87 dB  7.4 to 8.5 %     0.2 to 0.4 %     115 to 127
7      +0.2 %   4.87 dB  6.9 to 7.3 %     0.7 to 1.0 %     116 to 129
0      -0.2 %   30 dB    1.6 to 2.7 %     0                116 to 127
7      +0.2 %   30 dB    1.1 to 2.1 %     0                116 to 129
====== ======== ======== ================ ================ ====================

With ``SYNC_THR`` in every armed word, sector 3 of track 78 in zone 7 at
+0.2% and 4.87 dB had five errors in preamble bits 48 to 63 (bits 49, 50,
57, 61 and 63), which brought the window ending at bit 63 within 2 of SM2.
Its data field was taken from preamble bit 64, 128 bits early, with
``sm1_missed`` set, and the sector was lost. The unit test ``sync_early``
replays that preamble, and ``make model-test`` replays the track.

In the 10,000-sector runs the data starts that were lost to a mark found in
the preamble are counted in the table below (``FLW_SLIP_VERBOSE=1`` with the
runner of ``make model-rfe-slip RFE_SLIP_TRACKS=2000 RFE_SLIP_SNR=4.87``).
Every one of them had its mark end at preamble bit 56 to 84, in timing
acquisition, and none remained with the exact match. The other 15 slipped
sectors of those runs slipped in the same places before and after, two of
them one bit off at the data start after load errors of -0.27% and -0.31%.

====== ======== ========================== ======================
Zone   Offset   ``SYNC_THR`` in every      Exact in timing
                armed word                 acquisition
====== ======== ========================== ======================
0      +0.2 %   3 (127 to 135 bits early)  0
0      -0.2 %   3 (107 to 116 bits early)  0
7      +0.2 %   2 (76 and 128 bits early)  0
7      -0.2 %   0                          0
====== ======== ========================== ======================

An exact match in timing acquisition needs all seven differing bits of a
window in error and no other. In the 2,000 sectors at 4.87 dB of the first
table the nearest window in timing acquisition came within 2 once (the
sector above) and within 3 in 29 others. A mark that ends in such a word with
a decision error is not taken, and the search goes on to SM2 or ends with
``no_sync``. At the top level SM1 ends in a word compared with ``SYNC_THR``,
because that comparison starts 14 bits or more ahead of its end, but a
``TRACK_DELAY`` further above the latency moves the start later and can put
SM1 in timing acquisition at the top zone. A continuation keeps
``RESYNC_THR`` in timing acquisition, because its resync mark follows a field
of only 64 bits. Its exposure to the same fault was not measured.

4.3 Data field
--------------

From its first data bit, a fragment contributes its bits in order, eight per
data word. Data word ``m`` of the sector holds data bits ``8m`` to ``8m + 7``,
and its samples are the equalized samples of the same stream positions. A
fragment with ``len`` not zero ends after ``len / 8`` words, and the next
fragment continues with the next data word. The data field ends after word
4,607 (36,864 bits).

Row ``j`` of the sample array holds data words ``32j`` to ``32j + 31``. Sample
``i`` of the row (data bit ``256j + i``) sits in bits ``6i + 5`` to ``6i``. A
row is written in one request (``en`` and ``we`` high) once its last word has
arrived, so a row is written exactly once and in ascending order. Rows of an
incomplete data field are written as far as they are complete. ``o_fill_rows``
counts the rows written to the current array, and ``o_filling`` is high from
the data start of a sector until its array is handed back.

The last data word of a fragment needs samples that reach the ADC port after
its last bit: those under the look-ahead taps of the interpolator and the
equalizer, and the stream word that completes the data word (section 7).
``TRACK_DELAY`` covers the pipeline latency but not this look-ahead, so the
capture side does not act at once on a delayed gate fall that comes while a
fragment is in its data field. It goes on taking the next three valid words of
``i_word`` as if the gate were still high. When they complete the fragment's
data, a fragment whose ``len`` is not zero ends normally, and a last fragment
ends in the cycle after its last data word with ``DATA_END`` and
``cycle_slip`` (section 4.4). Otherwise the fall is acted on in the cycle
after the third word, with the outcome of section 5. The three words are
enough at every zone for a gate that is first seen low in the cycle whose ADC
word starts just after the last data bit. A delayed gate rise that comes
within the three words makes the capture side act on the fall at once, before
it takes the new fragment.

4.4 Postamble
-------------

The 16 decisions that follow data bit 36,863 are compared with the postamble
(``9075``) in the same way as a mark. A distance above ``SYNC_THR`` sets
``cycle_slip``, which covers a postamble one bit early, one bit late or
missing. When the delayed gate falls before the 16 bits have arrived, or
falls in the data field and the words taken after it (section 4.3) complete
the data, ``cycle_slip`` is also set. The postamble is not drained, so that a
gate that falls inside it is always flagged. The gate must therefore stay high
a little past the last postamble bit (the interface gives the margin).

The flag therefore does not prove a slip. Noise can put more than
``SYNC_THR`` tentative decisions of a postamble in place in error, and the
sector is then flagged with its data field aligned. In the slip runner at
4.6 dB in zone 7, 4 of 2,000 sectors were flagged without a slip in their
output positions, each with exactly three decisions off the postamble at its
expected bit (``make model-rfe-slip RFE_SLIP_SNR=4.6 RFE_SLIP_ZONES=7
RFE_SLIP_TRACKS=200`` with ``FLW_SLIP_VERBOSE=1``). The 2 slipped sectors of
those runs had 9 and 10 such decisions. Zone 0 gave no flag in its 2,000
sectors (``RFE_SLIP_ZONES=0``). The flag of a postamble missed this way was
kept, because a postamble that is not found is also what a slip of two or more
bits gives.

A slip inside a fragment that a continuation follows is not flagged. The
resync mark restarts the data count wherever it is found, so the postamble
arrives on time. The only reference for the mark's position in the stream is
the continuation's gate, which may place the resync field 4 bits either way,
and the loops acquire the resync field afresh, so a mark found one bit off is
indistinguishable from a gate placed one bit off. The data of such a fragment
are shifted from the slip to its end, and only the decoder sees them.

``cycle_slip`` keeps an averaged read out of the sum (scheduler, section
7.3). A slip inside a first fragment leaves its rows one bit off, and the
merge's sign check keeps such rows out of the sum (buffer, section 4.2).

4.5 Erasure span
----------------

While a sector is active (from the delayed rise of a fragment until its data
end or its delayed fall, wedges excluded), every cycle with ``i_ta`` high marks
the span. Let ``p`` be eight times the data
words captured before that cycle (0 before the data field). The cycle gives
``lo = max(p - 8 TA_BACK, 0)`` and ``hi = min(p + 8 TA_FWD, 36,864)``. The first
such cycle sets ``erase_start = lo`` and ``end = hi``. Later cycles raise
``end`` to ``hi`` when it is larger. At the end of the sector
``erase_len = end - erase_start`` and ``ta`` is set, or both are zero when
``i_ta`` was never high. The span can be longer than the TA because ``i_ta``
is in the time of the ADC port while ``p`` lags by the pipeline delay.

4.6 Other flags
---------------

``i_itr_error`` is high in every cycle in which flw_itr finds an error, so a
sector is flagged even while the sticky ``STATUS.ITR_ERROR`` is already set.
An event in cycle ``t`` belongs to the sector of the fragment that ``o_mode``
shows in that cycle, which is the sector of the last rise taken before ``t``
while ``o_mode`` is not ``MODE_IDLE`` (``MODE_HOLD`` between fragments
included), and no sector while it is ``MODE_IDLE``. The event travels with the
mode through the ``TRACK_DELAY`` line, and it sets the sector's ``itr_error``
when the sector's last event on ``o_event`` comes in cycle
``t + TRACK_DELAY + 2`` or later. An event of a sector's acquisition is
therefore always reported. An event that flw_itr finds over the last words of
a data field can come too late, and it is then reported only in
``STATUS.ITR_ERROR``.

``split`` is set when a continuation fragment is taken. The target
snapshot is ``i_target`` in the cycle in which the last data word is captured.
flw_eq drives ``i_target`` with the target of the word being processed, so
the snapshot is the target that equalized the word completing data word
4,607.

4.7 Data marks
--------------

Every word processed by the capture side gives one mark on ``o_data_mark``,
two cycles after the word was on ``i_word``. ``emit`` is high when the word
completes data word m, ``first`` when m is 0 and ``last`` when m is 4,607.
``offset`` is the lane of the first bit of data word m in the word before.
``erased`` is high when a span has been seen in the sector and ``m`` lies in
words ``erase_start / 8`` to ``end / 8 - 1`` as they stand in that cycle.
``first``, ``last`` and ``erased`` are low when ``emit`` is low. flw_eq uses
the marks for its squared-error sum and its adaptation.

5. Sector outcome
=================

Each sector that was not lost gives one of the outcomes below. Events are
``o_event.kind`` values, one cycle each, carrying the sector's tag in
``o_event.frag.tag``. A delayed gate fall inside the data field is acted on
only when the three words of section 4.3 have not completed it.

==================================== ======================================================
Case                                 Events and flags
==================================== ======================================================
Data field complete                  ``DATA_START``, then ``DATA_END`` with the flags,
                                     erasure and target
No free array at the mark            ``NO_DATA`` with ``overrun`` at the mark
No mark in the search window         ``NO_DATA`` with ``no_sync`` at the window end
Delayed gate falls, no mark found    ``NO_DATA`` with ``no_sync``
Delayed gate falls inside data       ``DATA_START``, then ``NO_DATA`` with ``truncated``
Delayed gate falls in the postamble  ``DATA_START``, then ``DATA_END`` with ``cycle_slip``
New sector before a continuation     ``DATA_START``, then ``NO_DATA`` with ``truncated``
Resync mark not found                ``DATA_START``, then ``NO_DATA`` with ``truncated``
==================================== ======================================================

``DATA_START`` is given when the first mark of the sector is found and
``i_array_free`` is high. It takes the array, and flw_sched makes it the
capture array. ``DATA_END`` and ``NO_DATA`` hand the array back, if one was
taken, and are given only after the last row write has been issued. After an
overrun the rest of the sector, continuations included, is ignored. A
continuation that the sequencer takes (section 3.1) while the capture side has
no split sector waiting with its tag is ignored.

``o_read_idle`` is high when the gate is low, the mode is ``MODE_IDLE``, no
fragment waits for its delayed rise, and no sector is between its delayed rise
and its last event.

``o_boundary`` marks the sector boundaries at which flw_regs copies a bank. It
is high in cycle ``g`` of a rise with ``i_frag.cont`` low, and in every cycle
in which the conditions of ``o_read_idle`` hold, with the gate of that cycle
rather than of the one before. It is formed from ``i_read_gate`` without a
register, so that the copy takes place at the edge that first samples the gate
at its new level, and it is never high together with ``o_announce``.

6. Reset
========

Reset returns the mode to ``MODE_IDLE``, forgets the last rise taken (so no
split sector is pending), drops any sector in capture without an event, ends a
drain after a gate fall, clears the delay line and the descriptor queue, and
gives no request or event in the cycle after reset is released.

7. Latency
==========

The latencies below are in cycles and matter only to cycle-accurate benches.
They count from the cycle in which a stream word arrives on ``i_word``. A data
word is complete when the stream word after the one holding its first bit
arrives, so the last data word of a row is completed by the following stream
word.

=============================== ===========================================
From                            To
=============================== ===========================================
gate first seen high (``g``)    ``o_announce`` and ``MODE_GAIN_ACQ`` at ``g + 1``
word completing a row           ``o_sample_req`` two cycles later
mark found in a word            ``DATA_START`` two cycles later
word completing a postamble     ``DATA_END`` two cycles later, and
                                ``MODE_IDLE`` three cycles later with the
                                gate high
word completing a fragment      ``MODE_HOLD`` three cycles later, gate high
word closing the search window  ``NO_DATA`` two cycles later, and
                                ``MODE_HOLD`` three cycles later with the
                                gate high
third word after a delayed      ``NO_DATA`` with ``truncated`` three cycles
fall in a data field            later, when the data field is not complete
word completing the data after  ``DATA_END`` with ``cycle_slip`` three
a delayed fall                  cycles later
=============================== ===========================================

The postamble is taken as the two data words after word 4,607, so the word
that completes it is the stream word after the one holding postamble bit 8.

8. Registers
============

The ``SYNC_CFG`` fields are listed below. Fields 23:16 and 31:24 are additions
to the register map with a reset value of zero.

=========== =========== ======= =====================================================
Bits        Field       Reset   Description
=========== =========== ======= =====================================================
3:0         SYNC_THR    2       SM1, SM2 and postamble Hamming threshold
11:8        RESYNC_THR  3       resync mark Hamming threshold
23:16       TA_BACK     0       span widened backward, in units of 8 data bits
31:24       TA_FWD      0       span widened forward, in units of 8 data bits
=========== =========== ======= =====================================================

A threshold of 7 or more can match the preamble pattern and must not be used.
