Registers
=========

Access
------

The registers sit on a 32-bit APB4 slave with a 12-bit byte address. Every
access completes with no wait state, so ``o_pready`` is high in the access
phase of every transfer outside reset. A read returns the registers as they
stand in the cycle of its setup phase. Byte strobes apply to every write, the
one bits of RW1C and RW1S registers included. A read of an address that the
map does not list returns zero with ``o_pslverr`` high, and a write to it is
ignored with ``o_pslverr`` high. A write to a read-only register is ignored
without an error. ``i_pprot`` is ignored.

Bits outside the listed fields read as written and have no effect in
``SYNC_CFG``, ``TA_CFG``, ``EQ_CFG``, ``DET_CFG``, ``LDPC_CFG`` and
``SERVO_CFG``, and read as zero in every other register.

Where a hardware event and an APB write meet on one register in the same
cycle, the rules below decide.

* A status bit set by hardware in the cycle in which software clears it stays
  set.
* A counter cleared in the cycle of an event restarts at zero. Statistics gives
  the cycle of each event and whether an event that meets the clear is counted
  after it.
* A shadow register written in the cycle in which its bank is copied to the
  active set is copied with its old value, and the new value waits for the next
  switch.

Parameter banks
---------------

The equalizer, target, predictor and limit groups each have a shadow set,
written over APB, and an active set. Setting bit ``g`` of ``BANK_SWITCH``
requests that shadow group ``g`` be copied to the active group at the next
sector boundary, and the bit reads as one while the request is pending. A
sector boundary is the cycle in which a sector is announced by the read gate,
or any cycle in which the read gate is low and no sector is between its
announcement and the end of its data field.

A request written in cycle ``t`` (the access phase of the write) is applied at
the first boundary after cycle ``t``. A read whose setup phase is in the
cycle after that boundary, or later, finds the ``BANK_SWITCH`` bit zero,
``IRQ_STATUS.BANK`` set and the new predictor and limit sets, and a read
whose setup phase is in the boundary cycle finds the values before the
switch. A sector announced in the boundary
cycle already takes the new sets, and a sector keeps the predictor and limit
sets of its announcement cycle for all of its processing.

The active equalizer and target sets are the coefficients of the equalizer,
which adapt while ``CTRL.LMS_EN`` is set. A switch of either group loads the
shadow set, as it was in the boundary cycle, over the adapted values, and
adaptation continues from the loaded values. The load travels with the samples: the samples that reach the ADC port
before the boundary cycle are equalized with the old coefficients and those
from the boundary cycle on with the loaded ones. ``EQ_ACTIVE`` and
``TARGET_ACTIVE`` show the loaded values once the load has reached the
equalizer, a fixed number of cycles after the boundary that equals the
latency of the samples from the ADC port to the equalizer (``EQ_LOAD_DELAY``
of ``flw_top``, 26 cycles). The detector takes the target that the equalizer
held at the end of the sector's data field, as the equalizer section states.

A request written while a sector is between its announcement and the end of
its data field is therefore applied at the announcement of the next sector,
or earlier, when the gate is low after the data field has ended. The sector
in progress keeps its sets, and its samples meet the old coefficients up to
the end of its data field. The next sector takes the new sets. A test can see
the switch in ``BANK_SWITCH``, in the active registers and in
``IRQ_STATUS.BANK``, and it can see the limits at work in the ``passes`` and
``iterations`` status fields of each sector and in ``LAST_ITERS`` and
``ITER_TOTAL``. No counter counts switches.

Predictor training
------------------

``TRAIN_CTRL`` controls the training of the noise predictors on corrected
sectors. ``EN`` enables the training passes and the write-back of the trained
set. ``TAP_STEP`` and ``VAR_STEP`` are the step sizes of the tap update and of
the variance average, as the detector section defines them. ``ROWS`` is the
number of rows read by a training pass, where 0 acts as 1 and values above
144 act as 144. The scheduler reads ``EN`` and ``ROWS`` when it chooses a
sector, so a write of ``ROWS`` acts from the next training pass.

The trained set is written into ``PRED_ACTIVE`` at the first sector boundary
after a training pass, as Predictor training in the read path gives. A
write-back is not a bank switch, so it leaves ``BANK_SWITCH``,
``IRQ_STATUS.BANK`` and ``PRED_SHADOW`` unchanged and gives no interrupt.
Software can read the trained set from ``PRED_ACTIVE``, store it per zone and
load it back through ``PRED_SHADOW`` and a predictor bank switch.

Multi-read averaging
--------------------

``AVG_CTRL`` opens and closes an averaging session and ``AVG_LBA_LO`` and
``AVG_LBA_HI`` give the 48-bit LBA of the sector that it averages. A sector is
an averaged read when it is announced while ``EN`` is set and its descriptor
LBA equals ``AVG_LBA``. It takes ``EN``, ``SIGN_LIMIT``, ``AVG_LBA`` and a
pending ``CLEAR`` as they are in its announcement cycle, so a write acts
from the next averaged read announced after its access phase.

Writing one to ``CLEAR`` requests that the sum be emptied before the next
averaged read is merged. The bit reads one in every read set up from the
cycle after the access phase of the write until the clear has been applied
(scheduler, section 7.4), which is at least two cycles, and writing zero has
no effect. ``SIGN_LIMIT``
is the threshold of the sign check of the merge engine: a row of a read is
rejected when more of its 256 new samples than ``SIGN_LIMIT`` disagree in
sign with the stored sum.

``AVG_STATUS`` is read only. ``HELD`` is set while the session holds the
accumulator, and ``BUSY`` while a merge pass runs. ``READS`` counts the reads
merged since the accumulator was taken or the last clear. ``REJECTED`` gives
the rows rejected by the sign check in the last merged read, and ``OUTCOME``
the outcome of the last averaged read, with the codes below.

.. list-table:: Averaging outcomes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Outcome
   * - 0
     - ``NONE``
     - no averaged read since reset
   * - 1
     - ``MERGED``
     - merged into the sum and decoded from the average
   * - 2
     - ``NO_SYNC``
     - not merged, neither sync mark found
   * - 3
     - ``SLIP``
     - not merged, cycle slip at the postamble or a resync mark
   * - 4
     - ``ITR_ERROR``
     - not merged, interpolator error
   * - 5
     - ``TRUNCATED``
     - not merged, data field truncated or overrun
   * - 6
     - ``EQ_SET``
     - not merged, equalizer or target set differs from the session's first
       merged read
   * - 7
     - ``LAST_PASS``
     - not merged, merge could not start before the last-pass row, or the
       read was released by force before its merge
   * - 8
     - ``NO_ACC``
     - not merged, accumulator not held when the read was announced
   * - 9
     - ``READS_FULL``
     - not merged, ``READS`` at 31

An outcome is posted once for every averaged read, at one edge, the posting
edge. At that edge ``OUTCOME`` takes the new code, and for a merged read
``READS`` and ``REJECTED`` take their new values and ``BUSY`` falls. A read of
``AVG_STATUS`` whose setup phase is in the cycle that ends at the posting
edge returns every field as before it, and a read set up in any later cycle
returns every field as after it, so one read never mixes two cycles.
``HELD``, ``BUSY`` and ``READS`` follow the same rule at the edges at which
the accumulator is taken or freed, a merge starts and a clear is applied.
``IRQ_STATUS.AVG`` is set and the counter of the outcome advances at the edge
after the posting edge, so a read set up in the second cycle after the
posting edge or later finds them updated.

Statistics
----------

The counters (``CNT_*``, ``DET_BUSY``, ``LDPC_BUSY``, ``ITER_TOTAL``,
``CYCLES``, ``TRAIN_PASSES``, ``TRAIN_SKIPPED``, ``CNT_AVG_MERGED`` and
``CNT_AVG_UNMERGED``) are 32 bits wide and wrap. Writing one to bit 0 of ``STAT_CLEAR`` clears them, ``LAST_MSE``,
``LAST_ITERS`` and ``STATUS.ITR_ERROR`` at once, so that a read set up in the
cycle after the access phase of the write already returns zero. The sector counters, ``LAST_ITERS`` and ``ITER_TOTAL`` include a
delivered packet in a read set up in the third cycle after the edge at which its
last beat is accepted, or later. ``CNT_LOST`` includes a lost sector in a read
set up in the third cycle after the edge that first samples its read gate high,
or later.

The event of a delivered packet is the edge at which its last beat is
accepted, and that of a lost sector is its announcement cycle. A clear and an
event meet as follows:

* a packet whose last beat is accepted at an edge before the one that ends the
  access phase of the ``STAT_CLEAR`` write is cleared, even when it is not yet
  included at that time;
* a packet accepted at that edge or later is counted after the clear;
* a sector lost in a cycle before the access phase is cleared, and one lost in
  the access phase or later is counted.

The event of a training pass or of a skipped sector is the cycle in which the
decoder acknowledges the sector's last round (scheduler, section 6.1). An
event in the access phase of the ``STAT_CLEAR`` write or before it is
cleared, and one in a later cycle is counted. ``TRAIN_PASSES`` and
``TRAIN_SKIPPED`` include an event in a read set up in the second cycle after
it, or later. ``DET_BUSY`` counts the cycles of training passes as well as
those of detector passes.

The event of an averaged read is the edge after its posting edge.
``CNT_AVG_MERGED`` counts the reads posted as merged and ``CNT_AVG_UNMERGED``
those posted with any other outcome. An event at the edge that ends the access
phase of the ``STAT_CLEAR`` write or before it is cleared, one at a later edge
is counted, and a read set up in the cycle after the event returns it.

``CYCLES``, ``DET_BUSY`` and ``LDPC_BUSY`` measure the occupancy of the
detector and the decoder. They advance only while ``STAT_CTRL.COUNT`` is set,
which it is after reset. ``CYCLES`` counts every clock cycle, and
``DET_BUSY`` and ``LDPC_BUSY`` count the cycles in which the unit is busy,
from the cycle after the start of a pass or round through the cycle of its
completion. The occupancy of the decoder over a window is
``LDPC_BUSY / CYCLES``. To measure it, software writes ``STAT_CLEAR`` to open
the window and clears ``STAT_CTRL.COUNT`` to close it. The window then covers
the cycles from the one after the access phase of the ``STAT_CLEAR`` write
through the access phase of the ``STAT_CTRL`` write, and the three counters
hold their values, so that they can be read one after the other as one
consistent set. Setting ``COUNT`` again continues them from those values.
While the window is open, a read of ``CYCLES`` set up in the s-th cycle after
the access phase of the ``STAT_CLEAR`` write returns s - 2 (zero for s = 1),
the window's cycles up to two cycles before its setup phase.

Interrupts
----------

Each bit of ``IRQ_STATUS`` is set by the event in the table below, whether
its ``IRQ_ENABLE`` bit is set or not, and stays set until software writes one
to it. A bit of a delivered packet or of a lost
sector is set in the same cycle as the counters of the same event. ``o_irq``
is high while any bit that is set in ``IRQ_STATUS`` is also set in
``IRQ_ENABLE``. It follows ``IRQ_STATUS`` in the same cycle and a write of
``IRQ_ENABLE`` one cycle later.

.. list-table:: Interrupt events
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Name
     - Event
   * - 0
     - ``DONE``
     - any packet delivered, status-only packets included
   * - 1
     - ``FAILED``
     - a packet delivered with result failed
   * - 2
     - ``NO_SYNC``
     - a packet delivered with ``no_sync``
   * - 3
     - ``OVERRUN``
     - a packet delivered with ``overrun``
   * - 4
     - ``LOST``
     - a sector lost on a full queue
   * - 5
     - ``WRITE``
     - a write status other than ``OK``
   * - 6
     - ``ITR``
     - ``STATUS.ITR_ERROR`` rises
   * - 7
     - ``SERVO``
     - a servo result
   * - 8
     - ``TA``
     - rising edge of the thermal-asperity flag of the front end, whether a
       sector is being read or not
   * - 9
     - ``FORCED``
     - a packet delivered with ``forced``
   * - 10
     - ``BANK``
     - a bank copied to its active set
   * - 11
     - ``AVG``
     - the outcome of an averaged read posted

Register map
------------

The map is given below. Reset values are hexadecimal.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000
     - ``ID``
     - RO
     - 464C5752
     - block identifier
   * - 004
     - ``VERSION``
     - RO
     - 00010000
     - major 31:16, minor 15:0
   * - 008
     - ``CTRL``
     - RW
     - 00000000
     - 2:0 ``ZONE``, 8 ``LMS_EN`` (equalizer and target adaptation),
       9 ``TA_EN``
   * - 00C
     - ``BANK_SWITCH``
     - RW1S
     - 00000000
     - 0 equalizer, 1 target, 2 predictors, 3 limits; reads one while pending
   * - 010
     - ``IRQ_STATUS``
     - RW1C
     - 00000000
     - interrupt status, bits as ``IRQ_ENABLE``
   * - 014
     - ``IRQ_ENABLE``
     - RW
     - 00000000
     - 0 ``DONE``, 1 ``FAILED``, 2 ``NO_SYNC``, 3 ``OVERRUN``, 4 ``LOST``,
       5 ``WRITE``, 6 ``ITR``, 7 ``SERVO``, 8 ``TA``, 9 ``FORCED``,
       10 ``BANK``, 11 ``AVG``
   * - 018
     - ``STATUS``
     - RO
     - 00000000
     - 0 ``ITR_ERROR`` (sticky, cleared by writing ``STAT_CLEAR``),
       1 read busy (gate high, a sector in capture or waiting for its
       continuation, or a sector queued), 2 write busy, 7:4 queue depth.
       The capture side runs ``TRACK_DELAY`` cycles behind the ADC port, so
       after a gate fall with no continuation pending and no sector queued
       bit 1 clears within 35 cycles. A read set up in the 36th cycle after
       the edge that first samples the gate low, or later, finds it clear.
   * - 020
     - ``SYNC_CFG``
     - RW
     - 00000302
     - 3:0 sync-mark Hamming threshold, 11:8 resync-mark threshold,
       23:16 erasure widening backward, 31:24 forward, in units of 8 data bits
   * - 024
     - ``FE_CFG``
     - RW
     - 12791580
     - front-end loop fields; a write of byte 0 loads ``VGA_INIT`` into the
       VGA code
   * - 028
     - ``ITR_CFG``
     - RW
     - B8001163
     - timing-loop fields
   * - 02C
     - ``EQ_CFG``
     - RW
     - 00000042
     - 3:0 ``TAP_STEP``, 7:4 ``TARGET_STEP``, right shifts of the LMS steps
   * - 030
     - ``DET_CFG``
     - RW
     - 00010808
     - 7:0 extrinsic output scale, 13:8 a-priori scale, 19:16 share of the
       decoder extrinsic in eighths
   * - 034
     - ``LDPC_CFG``
     - RW
     - 00000006
     - 2:0 normalization factor in eighths
   * - 038
     - ``TA_CFG``
     - RW
     - 00321030
     - thermal-asperity threshold and guards
   * - 03C
     - ``TRAIN_CTRL``
     - RW
     - 00080A40
     - 0 ``EN``, 7:4 ``TAP_STEP``, 11:8 ``VAR_STEP``, 23:16 ``ROWS``
       (predictor training)
   * - 040 + 8z
     - ``ZONE_FREQ[z]``
     - RW
     - see below
     - 23:0 ADC samples per bit, unsigned Q2.22
   * - 044 + 8z
     - ``ZONE_CTRL[z]``
     - RW
     - 008C3A06
     - 3:0 CTLE code, 15:8 last-pass row, 23:16 release row
   * - 080 + 4z
     - ``ZONE_PRECOMP[z]``
     - RW
     - 00000220
     - 2-bit code of entry e in bits 2e+1:2e
   * - 0A0 + 4z
     - ``ITR_TAPS[z]``
     - RW
     - 06084004
     - timing pre-filter taps 0 to 2 in bytes 0 to 2 (signed Q1.6) and the
       load offset in byte 3
   * - 100 + 4i
     - ``EQ_SHADOW[i]``
     - RW
     - see below
     - taps 4i to 4i+3, tap 4i+t in bits 8t+7:8t, signed Q1.6
   * - 110 + 4i
     - ``EQ_ACTIVE[i]``
     - RO
     - as shadow
     - active taps as the equalizer uses them, adapted while ``LMS_EN``
       is set, same layout
   * - 120
     - ``TARGET_SHADOW``
     - RW
     - 0000010A
     - 7:0 ``g1``, 15:8 ``g2``, signed Q2.5
   * - 124
     - ``TARGET_ACTIVE``
     - RO
     - as shadow
     - active target as the equalizer uses it, adapted while ``LMS_EN`` is
       set
   * - 140 + 4p
     - ``PRED_SHADOW[p]``
     - RW
     - 00400000
     - pattern p: 7:0 ``p1``, 15:8 ``p2`` (signed Q1.6), 23:16 whitening
       gain (Q2.6, the square root of the inverse noise variance), 31:24 bias
   * - 180 + 4p
     - ``PRED_ACTIVE[p]``
     - RO
     - as shadow
     - active predictors, written by a predictor bank switch and by the
       write-back of the trained set
   * - 1C0
     - ``LIMIT_SHADOW``
     - RW
     - 001E0A03
     - 3:0 passes, 13:8 round iterations, 22:16 total iterations
   * - 1C4
     - ``LIMIT_ACTIVE``
     - RO
     - 001E0A03
     - active limits
   * - 1D0
     - ``AVG_CTRL``
     - RW
     - 00004000
     - 0 ``EN`` (session open), 1 ``CLEAR`` (write one to request, reads one
       while pending), 15:8 ``SIGN_LIMIT``
   * - 1D4
     - ``AVG_LBA_LO``
     - RW
     - 00000000
     - LBA bits 31:0 of the averaged sector
   * - 1D8
     - ``AVG_LBA_HI``
     - RW
     - 00000000
     - 15:0 LBA bits 47:32
   * - 1DC
     - ``AVG_STATUS``
     - RO
     - 00000000
     - 0 ``HELD``, 1 ``BUSY``, 8:4 ``READS``, 23:16 ``REJECTED``,
       27:24 ``OUTCOME``
   * - 200
     - ``CNT_CLEAN``
     - RO
     - 00000000
     - sectors delivered clean
   * - 204
     - ``CNT_CORRECTED``
     - RO
     - 00000000
     - sectors delivered corrected
   * - 208
     - ``CNT_FAILED``
     - RO
     - 00000000
     - sectors delivered failed
   * - 20C
     - ``CNT_NO_DATA``
     - RO
     - 00000000
     - status-only packets
   * - 210
     - ``CNT_LOST``
     - RO
     - 00000000
     - sectors lost on a full queue
   * - 214
     - ``CNT_FORCED``
     - RO
     - 00000000
     - sectors finished by force
   * - 218
     - ``DET_BUSY``
     - RO
     - 00000000
     - detector busy cycles counted while ``STAT_CTRL.COUNT`` is set
   * - 21C
     - ``LDPC_BUSY``
     - RO
     - 00000000
     - decoder busy cycles counted while ``STAT_CTRL.COUNT`` is set
   * - 220
     - ``LAST_MSE``
     - RO
     - 00000000
     - squared-error sum of the last complete data field (see below)
   * - 224
     - ``LAST_ITERS``
     - RO
     - 00000000
     - last delivered sector whose result is not no data: 6:0 iterations,
       10:8 passes
   * - 228
     - ``ITER_TOTAL``
     - RO
     - 00000000
     - decoder iterations of all delivered sectors
   * - 22C
     - ``STAT_CLEAR``
     - WO
     - 00000000
     - writing one to bit 0 clears the counters at 200 to 228, ``CYCLES``,
       ``TRAIN_PASSES``, ``TRAIN_SKIPPED``, ``CNT_AVG_MERGED``,
       ``CNT_AVG_UNMERGED`` and ``STATUS.ITR_ERROR``
   * - 230
     - ``STAT_CTRL``
     - RW
     - 00000001
     - 0 ``COUNT``: ``CYCLES``, ``DET_BUSY`` and ``LDPC_BUSY`` advance
   * - 234
     - ``CYCLES``
     - RO
     - 00000000
     - clock cycles counted while ``STAT_CTRL.COUNT`` is set
   * - 238
     - ``TRAIN_PASSES``
     - RO
     - 00000000
     - training passes started
   * - 23C
     - ``TRAIN_SKIPPED``
     - RO
     - 00000000
     - sectors finished with zero syndrome while ``TRAIN_CTRL.EN`` was set
       and not trained on
   * - 240
     - ``WR_LAST``
     - RO
     - 00000000
     - last write status: 7:0 tag, 10:8 code
   * - 244
     - ``CNT_WRITTEN``
     - RO
     - 00000000
     - sectors written with code ``OK``
   * - 248
     - ``CNT_AVG_MERGED``
     - RO
     - 00000000
     - averaged reads merged
   * - 24C
     - ``CNT_AVG_UNMERGED``
     - RO
     - 00000000
     - averaged reads not merged, any reason
   * - 300
     - ``SERVO_CFG``
     - RW
     - 00000002
     - servo detection fields
   * - 304
     - ``SERVO_TRACK``
     - RO
     - 00000000
     - decoded track number
   * - 308
     - ``SERVO_WEDGE``
     - RO
     - 00000000
     - decoded wedge number
   * - 30C + 4b
     - ``SERVO_BURST[b]``
     - RO
     - 00000000
     - amplitude of burst A, B, C, D
   * - 31C
     - ``SERVO_PES``
     - RO
     - 00000000
     - 15:0 normalized position error, signed Q0.15, 31:16 zero
   * - 320
     - ``SERVO_STATUS``
     - RO
     - 00000000
     - 0 valid, set by every result, missed marks included,
       1 address mark missed in the last result (``SERVO_TRACK`` to
       ``SERVO_PES`` then read zero), 31:16 results since reset, missed
       marks included, wrapping at 16 bits

``LAST_MSE`` is the sum over the 36,864 samples of the data field of the
last sector whose data field ended of ``min(|y - ideal|, 127)^2``. Here ``y``
is the 10-bit equalizer output before quantization and ``ideal`` the target
applied to the tentative decisions of the slicer, both in units of 1/32 of an
NRZ unit, with the taps and the target that equalized each sample. The
samples are exactly those of data bits 0 to 36,863, in both fragments of a
split sector. The register is written when data word 4,607 has been
equalized, before the sector is delivered, and keeps its value across a
sector whose data field is cut short.

The equalizer taps reset to an MMSE design for PW50/T of 1.0 sampled at the
bit centres, so that ``EQ_SHADOW[0..3]`` reset to ``00000000``, ``F3020000``,
``00000E52`` and ``00000000``. The fields of ``FE_CFG``, ``ITR_CFG``,
``ITR_TAPS``, ``TA_CFG``, ``DET_CFG`` and ``SERVO_CFG`` are laid out in the
sections of the units that use them.

The zone frequency words reset to the values of the table below, so that zone
0 is the slowest zone and zone 7 the fastest.

.. list-table:: Zone frequency reset values
   :header-rows: 1
   :widths: 20 30 50

   * - Zone
     - Bits per cycle
     - ``ZONE_FREQ`` reset
   * - 0 to 7
     - 4.0 + 3z / 7
     - round(8 / (4 + 3z / 7) x 2^22)
