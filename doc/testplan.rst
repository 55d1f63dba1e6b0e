..
   ===========================================================================
   testplan.rst : top-level test plan
   ===========================================================================

#############################
Fleawort-RDC top-level tests
#############################

.. sectnum::

Design
======

The top-level testbench ``flw_tb_top`` drives ``flw_top`` through the plant
models of the plant section and checks it against the bit-exact C reference
model, which is called over DPI-C. The model computes the CRC-64 with the LBA
seed, the scrambler and the staircase encoder, and loads H from
``CODE_COLUMN_CIRCS`` of ``flw_code_pkg`` at the start of every run. Every
codeword it produces is checked for zero syndrome against H, and a model self
test checks the CRC-64/ECMA-182 check value and the scrambler's first 16 key
bits before any test starts.

One bench serves every test, and the plusarg ``+test=NAME`` selects the
sequence. Every test ends with ``PASS NAME`` or stops with ``$fatal``, and a
cycle watchdog ends a hung run.

Checks
======

The checks below run in every test.

.. list-table:: Checks of every test
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Fragment bits
     - Every write-gate window carries exactly the fields of its fragment,
       with the data bits equal to the model's codeword.
   * - Precompensation
     - The code of every bit equals the zone table entry of the bit and its
       two predecessors, counting bits before the fragment as zero.
   * - Syndrome
     - The data field taken from the write bus has zero syndrome against H.
   * - Write bus flow
     - ``o_wb_valid`` never falls between the first and the last transfer of
       a fragment, and no transfer happens with the write gate low.
   * - Write status
     - Every strobe matches exactly one expected strobe by tag and code, and
       no expected strobe is missing at the end. An ``OK`` strobe follows the
       last transfer of its sector.
   * - Reset
     - From the cycle after the first edge of a reset the stream, APB and
       interrupt outputs hold the values of the Reset section, and no port
       completes a transfer at an edge that samples ``i_rst_n`` low.
   * - Read stream
     - ``TVALID`` is not taken back, ``TDATA`` and ``TUSER`` hold while a beat
       waits, the tag is the same on every beat and the status is zero before
       the last beat.

Tests
=====

The tests are registered in ``dv/top/tests.mk``. The table gives their
stimulus. Status codes are those of the write status table. The host sends
the first 24 beats of every packet without idle cycles, because the write
path declares an underrun at information block b when fewer than 8b + 16
beats have been taken (write path section, Underrun). Idle cycles apply to the
later beats.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_wr_random``
     - Ten sectors with random payloads, LBAs and tags in random zones with
       random precompensation tables set over APB, and a host with 0 to 40%
       idle cycles. Every sector is ``OK``. ``WR_LAST`` and ``CNT_WRITTEN``
       are read at the end. CI runs seeds 1 and 2, and
       ``make seeds-top_wr_random SEEDS="1 2 3"`` adds seed 3 outside CI.
   * - ``top_wr_framing``
     - An underrun at beat 700 (``UNDERRUN``, 2,800 payload bytes kept), a
       packet of 600 beats (``SHORT``), a packet of 1,074 beats (``LONG``), a
       packet of 4 beats whose tag no sector announced (``DISCARDED``), a gate
       that falls after 1,500 transfers (``GATE_DROP``, prefix of the fields)
       and a continuation with no sector in progress (``GATE_DROP``, nothing
       written). The next packet is queued right behind each faulty one, and
       the next write gate rises once the faulty packet has been taken to its
       ``TLAST``. That sector must be ``OK``. ``IRQ.WRITE`` and ``o_irq`` are
       checked and cleared at the end. The sequence is fixed, so CI runs
       seed 1, and ``make seeds-top_wr_framing SEEDS="1 2"`` runs a second
       draw of payloads outside CI.
   * - ``top_wr_reset``
     - A reset 4 beats before the end of a sector's packet, while the
       sector is on the write bus, with the write gate held high through the
       release. The rest of the packet must be discarded against the next
       sector (``DISCARDED``), which is ``OK``. A second reset is followed in
       its first cycle by a waiting AXI beat, an APB read of ``ID`` and a
       write-gate rise, and that sector must be ``OK``.
   * - ``top_wr_backpressure``
     - Five sectors with a writer that is always ready, random or regular at
       the rates of zones 7 and 0, and a host with 50% idle cycles.
   * - ``top_wr_early``
     - Two packets are queued 3,000 cycles before the first write gate. No
       beat may be taken before it, and both sectors are ``OK``.
   * - ``top_wr_split``
     - Sectors split into two and three fragments around servo wedges, and a
       continuation with another tag between two fragments, which is ignored
       with ``GATE_DROP`` while the sector goes on to ``OK``.
   * - ``top_wr_causes``
     - Causes that meet on one sector. An underrun at beat 700 of a packet
       of 800 beats and of one of 1,074 beats must give ``UNDERRUN``, and a
       gate that falls after 3,000 transfers must give ``GATE_DROP`` both
       after a packet of 600 beats has been taken whole and after an
       underrun at beat 700, with the fields written up to the fall. Two
       sectors then run dry before any beat of their packets arrives
       (``UNDERRUN``, zeros written). The packet of the later one, sent next,
       must be taken to its ``TLAST`` with no gate and no status, and a
       packet of 4 beats with the older one's tag must wait for the next
       sector and be discarded against it (``DISCARDED``), which is then
       ``OK``. CI runs seed 1, and ``make seeds-top_wr_causes SEEDS="1 2"``
       adds seed 2 outside CI.
   * - ``top_readback``
     - Five sectors written in a random zone and read back through the media
       at 17.8 dB SNR, PW50/T of 1.0, random phase, a frequency offset within
       +-0.2% and a sink with 30% stall cycles. Every sector must be delivered
       once and in order, each good sector with the written payload. The last
       sector is read with a wrong LBA and must be failed with
       ``syndrome_zero`` set and ``crc_ok`` clear. For every other failed
       sector the test prints, for each eighth of the payload, the shift of
       up to 12 bits at which the decisions (the payload with the scrambler
       key put back) best match the written codeword, which shows a slip.
       CI runs seeds 1 and 3 (zones 5 and 7). The seven seeds of the
       read-back figure, seed 2 (zone 1) among them, run outside CI with
       ``make seeds-top_readback SEEDS="1 2 3 4 5 6 7"``.
   * - ``top_readback_operating``
     - As ``top_readback`` at the operating SNR of the plant section. CI runs
       seed 1, and ``make seeds-top_readback_operating SEEDS="1 2 3"`` runs
       the three seeds of the operating-SNR figure outside CI.
   * - ``top_frontend_rows``
     - Two sectors written and read back in zone 0 and two in zone 7, at
       random phase and a frequency offset of 0.2% (opposite signs in the two
       zones). The C model of flw_fe, flw_itr, flw_eq and flw_sync runs on the
       ADC words and gate inputs the block sampled and on the register writes
       seen on APB. At every edge the VGA and CTLE codes and the outputs of
       the four units (``o_sample`` while ``o_valid`` is high, ``o_mode``,
       ``o_hold``, ``o_cont`` and ``o_ta`` of flw_fe, ``o_word``,
       ``o_acq_done`` and ``o_error`` of flw_itr, with its clears by
       ``STAT_CLEAR``, ``o_word`` of flw_eq, ``o_mode``, ``o_hold`` and
       ``o_cont`` of flw_sync) must equal the model's,
       every sample row written by flw_sync must equal the model's row at the
       same edge, and the sync flags and erasure of each delivered status must
       equal the model's outcome. The sectors are not split, so the 32-bit
       acquisition span of a continuation is not compared here.
   * - ``top_frontend_ta``, ``top_frontend_split``, ``top_frontend_reset``,
       ``top_frontend_range``
     - ``top_case_ta``, ``top_case_split``, ``top_case_reset`` and
       ``top_case_range`` with the edge-by-edge comparison of
       ``top_frontend_rows`` (``+rfe_compare``), which covers a thermal
       asperity with its hold and the next gain acquisition, continuations
       with their short acquisition windows, a reset in mid-read with the read
       from the first cycle after it, and range errors cleared by
       ``STAT_CLEAR`` before each sector. The
       outcome and the rows the model would still write are not compared, and
       the tests' own checks must pass as well. CI runs each of the four on
       seed 1. The longer seed lists run outside CI with
       ``make seeds-top_frontend_ta SEEDS="1 2 3"``,
       ``make seeds-top_frontend_split SEEDS="1 2"`` and
       ``make seeds-top_frontend_reset SEEDS="1 2"``.
   * - ``top_frontend_left_split``
     - New sectors that rise while the read path holds for a split sector
       that the controller has left, at 30 dB and an offset of 0.2% of
       random sign, with the edge-by-edge comparison of ``top_frontend_rows``.
       The first fragment (1,600 to 8,000 bits) of a split sector is read in
       zone 0 and the servo gate reads the wedge after it. No continuation
       gate follows. With the read gate low, ``CTRL.ZONE`` is written to zone
       7, and 2,000 to 4,000 cycles later the head is placed 500 to 2,500 bits
       ahead of two new sectors, which are read in zone 7.
       Then the read gate is held over 1,600 to 8,000 bits of erased track
       for a split sector that was never written, and a new sector follows
       1,000 to 6,000 bits after it in the same zone. The left split sector
       must be a status-only packet with ``truncated`` alone, the unwritten
       one with ``no_sync`` alone, and the three new sectors must decode with
       no flag. Once every packet is in, the rows the model would still write
       and the sync flags and erasure of each delivered status are compared
       with the model. CI runs seed 1. With ``+blank_only`` the test reads
       the unwritten split sector and the new sector after it alone, in
       zone 7 from the first read.
   * - ``top_frontend_ta_gap``
     - Pops with the read gate low, at 30 dB, an offset within +-0.1% and
       ``CTRL.TA_EN`` set, in zones 0 to 3, with the edge-by-edge comparison of
       ``top_frontend_rows``. A sector is followed by 3,500 to 4,500 bits of
       erased track and the next sector. A split sector follows, whose first
       fragment (1,600 to 8,000 bits) is read, the servo gate reads the wedge
       after it, and 3,500 to 4,500 bits of erased track lie between the wedge
       and the continuation. In each stretch of erased track a pop of amplitude
       -1.5 to -4 decaying over 100 to 400 bits starts 2,400 to 3,000 bits
       ahead of the next preamble or resync field. From 64 bits ahead of the
       next gate to its fall the TA flag must stay low. All three sectors must
       decode with their payloads, the split one with ``split`` alone and the
       others with no flag, so ``ta`` is clear and there is no erasure span.
       Once every packet is in, the rows the model would still write and the
       sync flags and erasure of each delivered status are compared with the
       model. CI runs seed 1.

Load and servo tests
====================

The tests below are registered in ``dv/top/tests_load.mk``. They put the
sectors and servo wedges straight onto the track, from the reference model's
codewords with the zone's precompensation table, so that long runs spend no
time on the write path, which the tests above cover. Each sector is read
under its own read gate and at its own SNR, and the head restarts at a random
sample phase in the gap before every sector. Back-to-back sectors leave 64
bits between a postamble and the next preamble, so a sector arrives every
5,305 cycles at 2.8 Gb/s.

The read gate rises so that the first sample of the cycle after the gate is
first seen high lies within 4 bits of the first preamble or resync bit.
Every load test checks that each queued sector is delivered exactly once and
in order, that each clean or corrected sector has ``crc_ok`` and
``syndrome_zero`` and the payload as written, and that status-only packets
are one beat. After the read it checks the counters and interrupts against
the delivered packets as listed below.

.. list-table:: Checks after a load test
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Sector counters
     - ``CNT_CLEAN``, ``CNT_CORRECTED``, ``CNT_FAILED`` and ``CNT_NO_DATA``
       equal the packets of each result, ``CNT_FORCED`` the packets with
       ``forced``, ``CNT_LOST`` the sectors lost and ``ITER_TOTAL`` the sum of
       ``iterations``.
   * - Interrupts
     - ``DONE``, ``FAILED``, ``NO_SYNC``, ``OVERRUN``, ``LOST`` and ``FORCED``
       of ``IRQ_STATUS`` are set exactly when a packet or lost sector of
       their kind was seen.
   * - Occupancy
     - The statistics window is opened before the read and closed after the
       last packet. ``DET_BUSY`` is 2,420 cycles per pass, less only for
       passes stopped by force. ``LDPC_BUSY`` lies between the least and the
       most that the rounds can take, a round of k begun iterations taking
       more than 421 (k - 1) + 161 and at most 421 k + 161 cycles.
       ``LDPC_BUSY / CYCLES`` is reported as the decoder occupancy.

The table gives the stimulus and the expected outcome of each test.
``top_load``, ``top_sweep`` and their long runs measure error rate and run at
the operating SNR, 0.5 dB above the C model's 1e-2 point, which the plant
section gives. The scheduling tests (``top_forced``, ``top_forced_finish``
and ``top_stall``) run at 24 dB apart from their hard sectors. ``+snr=`` sets
another SNR. Before every read the testbench writes each zone's CTLE code of
the drive settings (plant description, Drive settings) into ``ZONE_CTRL``. ``top_load`` may fail one sector in a hundred, rounded up, so
one of 20 and two of 200, and ``top_sweep`` one in a hundred, rounded down.

.. list-table:: Load and servo tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_servo``
     - At zone 0 and at zone 7, with the frequency offset at +0.2% or
       -0.2% drawn from the seed and 30 dB: a wedge ahead of the first
       sector, a wedge between
       sectors, a sector split into two fragments and one split into three,
       each fragment gap holding a wedge, and a last sector back to back with
       the one before. The servo gate rises 1 to 12 servo bits before the
       servo preamble and falls after burst D. Each wedge must give
       ``IRQ.SERVO``, ``SERVO_STATUS`` valid with the mark found and the
       wedge count, the track and wedge numbers as written and
       ``SERVO_PES`` within 0.06 of 2x for the head offset x. Bursts C and D
       must give 2y within 0.06, and A + B must match C + D within 0.06.
       Every sector must be clean or corrected, with ``split`` set exactly
       for the split ones. CI runs seed 1, and
       ``make seeds-top_servo SEEDS="1 2"`` adds seed 2 outside CI.
   * - ``top_servo_plus``, ``top_servo_minus``
     - The layout of ``top_servo`` at zones 0 and 7, with the frequency offset
       at +0.2% in the first run and -0.2% in the second. The wedges are
       placed with head offsets of -0.5 (track ``0000``, wedge ``00``), 0.5
       (``FFFF``, ``FF``) and 0 (``8000``, ``80``), within 0.01 of 0.5 and
       of -0.5 (``7FFF``, ``7F`` and ``5555``, ``AA``), and one between
       sectors has its address mark overwritten by the preamble tone. Each
       wedge is checked as in ``top_servo``, and the one without a mark must
       give ``IRQ.SERVO``, ``SERVO_STATUS`` with ``am_missed`` and the wedge
       count, and zero track, wedge, bursts and position error.
   * - ``top_servo_late``
     - Registered in ``dv/top/tests_servo_late.mk``. Wedges only, at 30 dB,
       in six rounds at zones 0 and 7 with frequency offsets of 0, +0.2% and
       -0.2% and ``AM_TOL`` 2. The head is started again ahead of every
       wedge at the position that puts the preamble's bit centres, as the
       tone DFT sees them behind the zone's CTLE code, on samples, and every
       wedge has the other sample parity than the one before it. Counted on
       those centres, nine wedges of a round have the servo gate rise 8 to 15
       samples after the preamble start, so that the mark ends in word 18
       (stream bits 72 to 75), two have it rise 4 to 7 samples after it
       (word 19), two have it rise 2 to 31 samples ahead of it, as the servo
       format allows, and one has it rise 16 or 17 samples after it, so that
       the mark ends at stream bit 71, ahead of the search, on a track number
       that keeps every searched window at least 5 bits from the mark. The
       order is random, and the first round starts with one more wedge in
       the format. Two more rounds at ``AM_TOL`` 4, zone 0 at +0.2% and
       zone 7 at -0.2%, read eight wedges each with the gate placed as the
       servo format allows. A gate that rises after the preamble start lies
       outside the gate placement of the servo format, and the search of the
       servo unit section (Address mark) still defines the result there.
       Each wedge is checked as in ``top_servo``, and the one ahead of the
       search as the missed mark of ``top_servo_plus``. The testbench applies
       the parity rule and the mark search of the servo unit section to the
       port words, with word 0 sampled at the edge that first sees the gate
       high, and fails when they do not give the planned parity and mark
       end, or when fewer than 8 marks in word 18 follow a wedge of the other
       parity. CI runs seed 1, which took 3 s in
       ``make test-top_servo_late``.
   * - ``top_load``
     - 20 back-to-back sectors at zone 7 and the operating SNR, a random
       offset within +-0.2% and a sink with 20% stall cycles. Every sector
       must be delivered once and in order with its status, and none may be
       lost, overrun or truncated. A sector reported clean or corrected
       must carry the written payload, ``crc_ok`` and ``syndrome_zero`` and
       no ``cycle_slip``. Failed sectors and status-only packets without
       sync count as failed, and the run fails when more sectors fail than
       the 1e-2 point allows, or when any sector shows ``itr_error``. A
       failed sector with ``cycle_slip`` is a failure, not a drop. The test
       reports the failed, slipped and forced
       sectors, passes and iterations per sector and the occupancy of the
       decoder and the detector. ``make load-long`` runs 200 sectors.
   * - ``top_forced_finish``
     - As ``top_forced``, with sectors 3 to 7 read at 3.2 dB, so that the hard
       sectors are released by force after decoder rounds. With the reset
       rows no pass may be running at a release, which the Forced release
       section lets the status word show. A forced status-only packet must
       have ``iterations`` zero and at most one pass. A forced sector with a
       payload must show as many passes as rounds, where the rounds follow
       from ``iterations`` because every round before the last runs to its
       limit (a round that reaches zero syndrome finishes the sector). At
       least one sector must be forced after a round. The payload of a forced
       sector is not compared with the C model, because the bench has no
       model of the detector and decoder. CI runs seed 1, and
       ``make seeds-top_forced_finish SEEDS="1 2"`` adds seed 2 outside CI.
   * - ``top_forced``
     - 14 back-to-back sectors at zone 7, of which sectors 3 to 6 are read
       at 3.2 dB, where at the zone's CTLE code the decoder does not converge
       within its limits, so
       that newer sectors need their sample arrays. At least one sector
       must be released by force. Sectors ahead of the burst must be neither
       forced nor failed, and every other sector that is not forced must be
       clean or corrected. A forced one-beat packet must have result failed
       and ``syndrome_zero`` clear.
   * - ``top_llr_release``
     - 8 back-to-back sectors at zone 7 with the limits ``passes`` 1,
       ``round_iters`` 60 and ``total_iters`` 60 and a sink with 20% stall
       cycles. Sector 0 is read at 3.2 dB, where it does not converge, and the
       others at the operating SNR. Sectors 1 and 2 wait for the decoder with
       their LLR arrays, and sector 3 waits for an LLR array when sector 5 is
       captured into the last free sample array. As the Forced release
       section describes it, sector 0 must be released in its round and
       delivered failed with its payload, ``forced``, one pass and fewer than
       60 iterations, and sectors 1 to 7 must be clean or corrected and not
       forced. No sector may be overrun, lost or without sync.
   * - ``top_stall``
     - The sink holds ``TREADY`` low while 11 back-to-back sectors are
       announced at zone 7, then takes beats 60% of the time. Two more
       sectors follow after a gap long enough for one packet to leave the
       queue. As the interface section describes it, ``STATUS`` must show a
       queue depth of eight, sectors 8 to 10 must be lost (``CNT_LOST`` 3,
       ``IRQ.LOST``), sectors 3 to 5 must be released by force as one-beat
       packets, and sectors 0 to 2, 6, 7, 11 and 12 must be clean or
       corrected and delivered in that order, with ``lost_before`` on sector
       11 only. Sector 11 follows an erased gap of 30,000 bits and must have
       no other flag. A write packet queued before the read must wait with
       ``o_wr_tready`` low throughout, and is then written with code ``OK``.
   * - ``top_sweep``
     - Two sectors each at zone 0 and zone 7, each at +0.2% and -0.2%
       offset, at the operating SNR with 64 to 2,964 bits between sectors and
       a sink with 30% stall cycles. No sector may lose sync, show
       ``cycle_slip`` or ``itr_error``, or be overrun, lost or forced, and
       the failed ones must stay within the 1e-2 point. ``make sweep-long``
       runs 50 sectors at each of the four points outside CI, and only that
       run measures the failure rate at the zone and offset extremes.

The long runs gave the results below on seed 1 at the operating SNR of
4.87 dB.

.. list-table:: Results of the long runs
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make load-long``, 200 sectors at zone 7, -0.138% offset
     - 200 delivered exactly once and in order, all corrected with the
       payload as written, none flagged ``cycle_slip`` and none released by
       force. 1.00 passes and 5.11 iterations a sector on average (4 to 7).
       Decoder occupancy 39.8% (``LDPC_BUSY`` 424,777 of 1,068,459 cycles),
       detector 45.3% (``DET_BUSY`` 484,000). The run took 1,550 s on a
       loaded machine.
   * - ``make sweep-long``, 50 sectors at each point
     - Fails, and is listed as a known failure. All 200 delivered once and
       in order. Zone 0 corrected all 50 at each sign, none flagged, 3.02 and
       3.04 iterations on average. Zone 7 at +0.2% failed sector 32 with
       ``cycle_slip``, released by force after 2 passes and 18 iterations,
       and at -0.2% corrected sector 40 with ``cycle_slip``. The run took
       1,584 s. Its short version, ``top_sweep``, runs 2 sectors at each
       point in CI.

Error-rate point at a fixed offset
==================================

The test below is registered in ``dv/top/tests_errpoint_offset.mk``. It runs
``top_errpoint``, which places its sectors straight onto the track as the load
tests do and reads them back to back in zone 7 at the reset settings (CTLE
code, precompensation table and ``ITER_LIMITS``, ``CTRL.LMS_EN`` low) with the
read stream always ready, as the 1e-2 point at the block's ports is measured.
The read-clock offset is fixed instead of drawn, with the sign that the plant
description gives in its Timing section. A sector fails to decode when its
result is failed or it is delivered as a status-only packet without data.

.. list-table:: Error-rate point test
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_errpoint_minus``
     - 40 back-to-back sectors at 4.55 dB, the block's 1e-2 point at its ports
       as the results document gives it (that of its worst fixed offset,
       +0.2%), with the read clock at -0.2%. Every
       sector must be delivered once and in order, none lost, overrun or
       truncated, and a clean or corrected sector must carry the written
       payload with ``crc_ok`` and ``syndrome_zero``. At most 2 sectors may
       fail to decode (``+max_failed=2``). At a sector failure rate of 1e-2
       more than 2 of 40 fail with a probability of 0.75%, and more than 1
       with 6.1%, so 2 is the smallest limit that a block at the point passes
       in 99 runs of 100. CI runs seed 1. ``make errpoint-offset`` runs the
       same limit at -0.2%, 0 and +0.2% on seeds 1 to 8 outside CI and prints
       the failed sectors of each offset, and ``make errpoint`` with
       ``ERRPOINT_OFFSETS`` measures the point at each fixed offset.

Read-side case tests
====================

The tests below are registered in ``dv/top/tests_cases.mk``. They read
sectors back through the plant at 24 dB SNR and PW50/T of 1.0 and take their
expected outcomes from the table of errors and special cases of the interface
specification and the sections it points to. Their read gates, and those of
the read-back tests, are placed as in the load tests, and each servo gate
rises 1 to 12 servo bits before the servo preamble. Probes bound to the ports of
``flw_fe`` and ``flw_itr`` count the TA flag, the timing-recovery hold and
every VGA step taken under the flag or in ``MODE_HOLD``. Every test checks
that each announced sector is delivered once and in order, and that a sector
delivered clean or corrected carries the written payload.

.. list-table:: Read-side case tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_case_sync``
     - Five sectors in a random zone: one unchanged, one with five bits of SM1
       flipped, one with SM1 overwritten by the preamble tone, one with both
       marks overwritten, and one unchanged. A search over the noiseless
       fields confirms that SM2 is the first mark within two bits of the
       threshold, and the data of the sector without marks are drawn so that
       no window in the first 400 data bits lies within four bits of a mark.
       The second and third sectors carry ``sm1_missed`` and their payload,
       the fourth is a status-only packet with ``no_sync``, ``CNT_NO_DATA``
       is one, and ``IRQ.NO_SYNC`` is raised, masked and cleared.
   * - ``top_case_ta``
     - ``CTRL.TA_EN`` set, four sectors in zones 0 to 5. A pop of amplitude
       4 to 5 decaying over 300 to 600 bits at data bit 16,000 to 20,000
       of the second sector, and one inserted bit at data bit 6,000 to 30,000
       of the third. The popped sector decodes with its payload, has ``ta``
       set and an erasure span from at most the pop to at least one decay
       length after it. Over its read gate the flag rises once, the VGA code
       does not move under it, and timing recovery holds for as many cycles
       as the flag lasts. The slipped sector has ``cycle_slip`` and is not
       good. ``IRQ.TA`` is raised, masked and cleared.
   * - ``top_case_split``
     - Zone 7 at +0.2% or -0.2%, drawn from the seed: a whole sector, a sector in
       two fragments, one in three and a whole one, with the servo gate over
       each wedge. Every sector decodes with its payload, ``split`` is set
       exactly on the split ones, and the VGA code does not move in
       ``MODE_HOLD``.
   * - ``top_case_gate``
     - Three sectors read with ``i_rd_tready`` low, so that all are queued
       (``STATUS`` depth 3, no beat) when the gate falls for the last time,
       then delivered. Then a gate that falls at data bit 1,000 to 34,000
       (status-only, ``truncated``, no decoding fields), a gate over preamble
       bits 0 to 100 only (status-only, ``no_sync``) and a whole sector.
   * - ``top_case_bank``
     - Equalizer taps halved and limits of one pass and one iteration written
       at data bit 12,000 of the first sector and switched. ``BANK_SWITCH``
       reads pending and the active sets keep their values until the
       boundary. The first sector decodes under the old sets. The second uses
       at most one pass and one iteration and its ``LAST_MSE`` is above the
       first one's. The old sets are switched back during the second sector,
       and the third sector's ``LAST_MSE`` is below the second one's. Every
       ``LAST_MSE`` equals the sum that the equalizer probe forms. ``IRQ.BANK`` is checked.
   * - ``top_case_reset``
     - Zone 0. A reset at data bit 2,000 to 30,000 of the third sector, with
       two sectors queued and a sector on the write bus, lasts until one
       cycle before the next sector's preamble. At edge E an APB read of
       ``ID`` starts and ``i_rd_tready`` and a write beat are offered, and in
       the next cycle the read and write gates rise together with one
       descriptor. Only packets completed before the reset are seen, then the
       new sector with its payload. The sector written after the reset is
       ``OK``, its bits match the model, and it reads back with its payload.
   * - ``top_case_offset``
     - Zone 0, three sectors at +1% or -1%, drawn from the seed, beyond the
       clamp of the timing loop. No sector may be delivered clean or corrected
       with a payload other than the written one.
   * - ``top_case_range``
     - Zone 0, whose loop range is 0.78%: three sectors read alone at +2% and
       three at -2%, so the needed frequency word lies about 2.5 times as far
       off as the tracking clamp allows, with ``STAT_CLEAR`` and ``IRQ.ITR``
       cleared before each. No sector may be delivered clean or corrected
       with a payload other than the written one. After each sector
       ``STATUS.ITR_ERROR`` and ``IRQ.ITR`` must agree, and a sector with
       ``itr_error`` must have set both. When the error has fired,
       ``IRQ.ITR`` is raised, masked and cleared, and ``STAT_CLEAR`` must
       clear ``STATUS.ITR_ERROR`` without raising ``IRQ.ITR`` again. The
       timing-recovery section raises the error at step 1 of a preamble
       acquisition when the drifts of the span's two halves add up beyond
       the loop's range, and on a tracking update that crosses the clamp,
       so the error must fire at least once in the run. On seeds 1 and 2
       (``make seeds-top_case_range SEEDS="1 2"``) it fired in 3 of 3
       sectors at each sign, and ``top_frontend_range`` found the front end
       equal to the C model at every edge of the same reads. CI runs seed 1
       only, and seed 2 runs outside CI with that command.
   * - ``top_case_stats``
     - ``CTRL.TA_EN`` set; a sector, a split sector, a sector with a TA pop,
       one read with a wrong LBA, a short write packet, a bank switch with the
       gate low and a gate with no marks, raised after the front end has
       drained so that no noise reaches its search window. The sector counters,
       ``ITER_TOTAL``, ``LAST_ITERS`` and ``SERVO_STATUS`` match the delivered
       status words, ``LAST_MSE`` matches the squared error that a probe on
       ``flw_eq`` sums from the filter outputs and the data marks, and the
       causes ``DONE``, ``FAILED``, ``NO_SYNC``, ``WRITE``, ``SERVO``, ``TA``
       and ``BANK`` are each raised, masked and cleared. With the output
       stalled, nine short gates lose the ninth sector (``CNT_LOST``,
       ``IRQ.LOST``, ``lost_before`` on the next sector). ``STAT_CLEAR``
       clears the counters.
   * - ``top_case_pressure``
     - Zones 4 to 7 with the output stalled. With the release row set past
       the last row, the seventh sector finds no sample array (status-only,
       ``overrun``, ``IRQ.OVERRUN``). With the reset release row, the fourth
       of six sectors is released by force while the sixth is captured
       (failed status-only, ``forced``, ``CNT_FORCED``, ``IRQ.FORCED``). Both
       status words must carry no other flag and meet the rules of the whole
       status word given below the table.
   * - ``top_case_lms``
     - Six sectors in a random zone on a plant at PW50/T of 0.9 or 1.15,
       read once with fixed taps and once with ``CTRL.LMS_EN`` set after the
       reset taps are reloaded by a bank switch. From the fourth sector on,
       ``LAST_MSE`` with adaptation must lie below the mean of the fixed
       taps, the taps must have moved, a bank switch must load the reset
       taps over the adapted ones, and every sector must decode. CI runs
       seed 1, and ``make seeds-top_case_lms SEEDS="1 2"`` runs both seeds
       outside CI. Both seeds draw PW50/T 1.15, so the plant at 0.9 is
       reached by neither.
   * - ``top_case_ta_negative``
     - As ``top_case_ta`` with a pop of amplitude -4 to -5.
   * - ``top_case_ta_preamble``
     - ``CTRL.TA_EN`` set, five sectors in a random zone. A pop of amplitude
       4 to 5 starts 80 to 112 bits ahead of the second sector's preamble, and
       one of the opposite sign at preamble bit 80 to 110 of the fourth, both
       decaying over 300 to 600 bits. Over each popped sector's gate the flag
       rises once, the VGA code does not move under it and timing recovery
       holds as long as it lasts. The first
       flag must be up by the eighth edge after the gate rise, so that gain
       acquisition loads no gain, and the VGA code must keep its value from
       the gate rise until the flag and its guard end. A popped sector
       delivered with data has ``ta`` and an erasure span from data bit 0,
       and no flag other than ``sm1_missed``, ``cycle_slip``, ``itr_error``
       and ``forced``, which a failed acquisition can give. A popped sector
       delivered as a status-only packet has ``no_sync`` or ``truncated``
       (a false mark found late), but not both. The other sectors are
       clean or corrected with no flag, and ``IRQ.TA`` is raised, masked and
       cleared.
   * - ``top_case_restart``
     - A random zone. A split sector's first fragment of 34,400 to 36,480
       data bits, which takes its whole write packet, is written and read,
       and at the place of its continuation the write and read gates rise
       with ``i_frag_cont`` low for a new sector. On the write bus the split
       sector ends with ``GATE_DROP`` at that rise and not before, and the new
       sector is ``OK`` with its bits. On the read side the split sector is a
       status-only packet with ``truncated`` as its only flag and result no
       data, and the new sector and the one after it decode with no flag.
       ``CNT_NO_DATA`` is one, ``CNT_FAILED`` zero, and ``IRQ_STATUS`` has
       ``DONE`` and ``WRITE`` but none of ``FAILED``, ``NO_SYNC``,
       ``OVERRUN``, ``LOST`` and ``FORCED``.
   * - ``top_case_slip``
     - Six sectors in a random zone: one bit deleted at data bit 6,000 to
       30,000 of the second, so that the postamble comes one bit early, the
       postamble of the third inverted, one bit inserted between the data
       field and the postamble of the fourth, and the gate of the fifth
       dropped 8 to 10 bits into its postamble. Each of the four has
       ``cycle_slip`` as its only flag (``forced`` may join it on the
       second). The second is failed, and the other three keep their data
       intact and must decode with their payload. The first and the last are
       clean or corrected with no flag. CI runs seed 1, and
       ``make seeds-top_case_slip SEEDS="1 2"`` adds seed 2 outside CI.
   * - ``top_gate_held``
     - Three sectors at 24 dB in a random zone, each followed by 9,000 bits
       of erased track and read with its gate held 5,000 to 8,000 bits past
       the postamble. Every sector must decode with its payload and no flag.
   * - ``top_gate_window``
     - Four sectors at 24 dB in a random zone, 1,000 bits apart. Before each
       sector the head is put back at a phase that places the first sample
       after the edge that first sees the gate high within one sample step
       of the early end of the 4-bit window for the preamble start, then of
       the late end, in turn. Every sector must decode with its payload and
       no flag.
   * - ``top_gate_resync_slip``
     - A split sector between two plain sectors, with its first fragment of
       1,000 to 3,000 bytes and one bit deleted in the second half of that
       fragment's data, so that the rest of the fragment comes one bit early.
       The split sector must have ``split`` and ``cycle_slip``, and the other
       two decode with no flag. The test fails and is listed as a known
       failure, because the sync unit has no reference for the resync mark's
       position finer than the continuation's gate (Sync and sequencing,
       Postamble). On seed 1 the split sector was failed by the decoder with
       ``split`` as its only flag.
   * - ``top_case_status``
     - ``CTRL.TA_EN`` set, a random zone: a plain sector, SM1 overwritten by
       the tone, both marks overwritten, a pop mid-sector, a split sector, a
       split sector with a pop in its first fragment whose gate falls in its
       second, a read with a wrong LBA and a plain sector. Every status word
       must carry exactly the flags of its case (``sm1_missed``, ``no_sync``,
       ``ta``, ``split``, and ``truncated`` with ``split`` and ``ta`` for the
       cut sector), each span must cover its pop, the wrong LBA must be
       failed with ``syndrome_zero`` and without ``crc_ok``, ``CNT_NO_DATA``
       is two and ``CNT_FAILED`` one, and ``IRQ_STATUS`` has ``DONE``,
       ``FAILED``, ``NO_SYNC`` and ``TA`` but none of ``OVERRUN``, ``LOST``,
       ``FORCED`` and ``ITR``.
   * - ``top_case_reset_ports``
     - A random zone other than 0, its CTLE code set to 7. A reset at data
       bit 2,000 to 20,000 of the third sector, with two sectors read before
       it and a sector on the write bus, lasts 20 to 120 edges. Through it
       an APB access to ``ID`` stays in its access phase, the host offers
       the first beat of the next packet, the sink is ready, and the read,
       write and servo gates are high. The access must complete one cycle
       after edge E with ``ID``. The gates stay high 50 to 300 edges after
       edge E, the servo gate over a wedge,
       and none of them may give a packet, a write transfer, a write status
       or a servo result (``SERVO_STATUS`` and ``IRQ_STATUS`` zero, queue
       depth zero). The next sector announced on the write side must take
       the beat offered in reset as its first and be ``OK``. A second reset
       in the fourth sector's data field ends so that the APB setup phase and
       a waiting write beat are sampled at edge E, and the servo gate, 1 to
       12 servo bits before a wedge's preamble, and the write gate rise at
       the next edge. The access must complete one cycle later, the wedge
       must give its track and wedge numbers and position error, and the
       sector must be ``OK``. In both resets the VGA code must be
       ``VGA_INIT`` and the CTLE code zone 0's reset value from the cycle
       after the first reset edge. Only packets completed before each reset
       are delivered, and the fifth sector and both sectors written after the
       resets read back with no flag.
   * - ``top_case_resync``
     - A random zone: a sector, a sector split after 800 to 32,000 data bits
       whose resync mark is overwritten by the tone, and a sector. The data
       are drawn so that no window of the continuation's first 480 bits is
       within the resync threshold of the mark. The split sector must be a
       status-only packet with result no data and ``truncated`` and
       ``split`` as its only flags, and the others must decode with no flag.
       ``CNT_NO_DATA`` is one, ``CNT_FAILED`` zero, and ``IRQ_STATUS`` has
       ``DONE`` but none of ``FAILED``, ``NO_SYNC``, ``OVERRUN``, ``LOST``
       and ``FORCED``.
   * - ``top_case_meet``
     - A read of an unlisted address must return zero with ``PSLVERR``, a
       write to it must give ``PSLVERR``, and a write to ``ID`` none and no
       effect. Read gates over no marks then give status-only packets with
       ``no_sync``, each held at the port and accepted at a chosen edge A,
       with an APB access phase ending at a chosen edge around it. A read of
       ``CNT_NO_DATA`` set up in the second cycle after A (ending at A + 3)
       must not include the packet and one set up in the third (ending at
       A + 4) must. After a ``STAT_CLEAR`` ending at A - 1 or A
       the packet must be counted, and after one ending at A + 1, A + 2 or
       A + 3 it must not. A clear of ``IRQ.DONE`` ending at A + 1, or at A + 2
       where the packet sets it, must leave it set, and one ending at A + 3
       or A + 4 must clear it.
   * - ``top_case_zone``
     - Four sectors, the first read in a random zone A with no error. Then
       ``CTRL.ZONE`` is written to another zone B 2 to 12 cycles before the
       read gate of the second sector rises, which is read at zone B's rate.
       ``STATUS.ITR_ERROR`` and ``IRQ.ITR`` must be set, the sector must not
       be good with a wrong payload, ``IRQ.ITR`` is raised, masked and
       cleared, and ``STAT_CLEAR`` must clear ``STATUS``. Zone A is written
       back 200 cycles before the third sector's gate, and the third and
       fourth sectors must decode with no flag and no error. Then
       ``FE_CFG`` is written with the gate low, ``VGA_INIT`` 0x5A and then
       0x80, and ``o_vga_code`` must hold each value two cycles after its
       write. CI runs seed 1, and ``make seeds-top_case_zone SEEDS="1 2"``
       adds seed 2 outside CI.
   * - ``top_case_lost_clear``
     - With the output stalled and eight sectors queued by gates over no
       marks, a sector is lost at each edge from two before to two after
       the edge that ends the access phase of a ``STAT_CLEAR`` write.
       ``CNT_LOST`` must read zero after the losses before that edge and one
       after the others. Two more sectors are lost with a read of
       ``CNT_LOST`` set up in the second and then in the third cycle after
       the edge that first samples the gate high, and only the later read
       must include the loss. ``STATUS`` keeps a depth of eight,
       ``IRQ.LOST`` is set, and once the stream runs the queued sectors
       leave in order and the next sector carries ``lost_before``.
   * - ``top_case_shadow_copy``
     - Three sectors at 24 dB, each with a switch of the limits requested at
       data bit 12,000 and the gate held 600 bits past the postamble, so
       that the edge that samples the gate low is the boundary. The shadow
       set holds other limits when the switch is requested, and a write of
       ``LIMIT_SHADOW`` ends its access phase one edge before that edge, at
       it, and one edge after it. ``o_irq``, with only ``BANK`` enabled,
       must show the copy at that edge. ``LIMIT_ACTIVE`` must then read the
       written value after the write before the edge and the earlier value
       after the other two, ``BANK_SWITCH`` must read zero, and the next
       switch must load the written value.
   * - ``top_case_bank_announce``
     - Three sectors at zone 7 and 5 dB, below the 1e-2 point, where no
       sector decodes in one iteration. With the reset limits active and
       limits of one pass and one iteration in the shadow set,
       ``BANK_SWITCH`` is written with its access phase two edges and one
       edge before the edge that first samples a sector's read gate high,
       and at that edge. ``o_irq``, with only ``BANK`` enabled, must show
       the copy one edge before the announcement, at the announcement, and
       at the gate fall after the third sector, which is held 600 bits past
       the postamble. The first two sectors must use at most one pass and
       one iteration, and the third more.

The tests from ``top_case_ta_preamble`` to ``top_case_zone`` check the whole
status word of every packet they expect (``top_case_zone`` only that of its
sectors read without a zone change): the flags of their case and no other,
clean or corrected exactly when a data packet has ``crc_ok`` and
``syndrome_zero``,
``changed`` zero when clean, and no erasure span without ``ta``. A
status-only packet must be one beat with ``TDATA`` zero and result no data,
or failed when forced, and a packet with result no data must have
``crc_ok``, ``syndrome_zero``, ``iterations``, ``passes`` and ``changed``
zero.

Carry-over tests
================

The tests below are registered in ``dv/top/tests_drift.mk``. They place their
sectors on an erased track without the write path, read them at 30 dB with
the gates placed as the interface specification asks, and check what one read
leaves to the next through the loops that carry over (front-end section,
Sector start). Each runs one seed in CI.

.. list-table:: Carry-over tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_drift_blank``
     - A random zone. The read gate is held over 8,000 to 37,072 bits of
       DC-erased track, as for a sector that was never written, and falls at
       its end. Three written sectors follow, the first 64 to 400 bits after
       the fall and the others 1,000 bits apart. The unwritten sector must be
       a status-only packet with ``no_sync`` as its only flag, and every
       later sector must decode with its payload and no flag.
   * - ``top_drift_reread``
     - One sector in zone 7 at +0.112%, read 40 times (``+reads=``) under a
       new tag each time, with the head put back 500 to 3,000 bits before the
       preamble at a new phase. Every read must decode with its payload and
       no flag, so none may slip.
   * - ``top_drift_weak``
     - A random zone and three sectors. The first is read with the head's
       amplitude at x0.26 to x0.37 (a lower gain ahead of the VGA) after
       ``VGA_INIT`` 0x00 to 0x1F has been written, and it must be a failed
       read with its data field. The amplitude is then set back to x1.0 and
       ``FE_CFG`` is written with its reset value, which loads ``VGA_INIT``
       0x80. The other two sectors must decode with their payload and no
       flag.
   * - ``top_drift_gain_window``
     - The first read after reset, of one sector in zone 0 over erased track,
       with no noise, jitter or transition shift and the reset ``FE_CFG``.
       From the ADC words that the bench drove in the eight cycles after the
       gate was first seen high, the test forms the amplitude sum and the gain
       exponent of the front-end section's rule (Gain acquisition and
       hand-back), once with no correction and once each with a correction
       of one half LSB either way, which the offset loop can reach over the
       window. The VGA code 40 edges after the gate must have moved from 0x80
       by that exponent within one code and must not move in the four edges
       before, and the sector must decode. The log also gives the exponent
       of the window two words earlier.
   * - ``top_frontend_blank``, ``top_frontend_weak``
     - ``top_drift_blank`` and ``top_drift_weak`` with the edge-by-edge
       comparison of ``top_frontend_rows`` (``+rfe_compare``), which covers a
       mark search that ends without a mark under the gate and the offset
       carried past it, and the loops after a failed read. Once every packet
       is in, the rows the model would still write and the sync flags and
       erasure of each delivered status are compared with the model as in
       ``top_frontend_rows``.

Adaptation tests
================

The tests below are registered in ``dv/top/tests_adapt.mk``. They read
sectors through the plant at 24 dB with ``CTRL.LMS_EN`` set, as the
read-side case tests do. A probe bound to the ports of ``flw_eq`` records
every edge at which ``o_taps`` or ``o_target`` takes a new value, the number
of coefficients that changed, and every interval in which ``i_hold`` is
high. An update is decided at the data mark of the next word and written
with the word 12 words later, so it is written 4 to 31 edges after its
decision at the word rates of the zones. Outside a load, every write must
change exactly one coefficient.

.. list-table:: Adaptation tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_adapt_ta``
     - ``CTRL.TA_EN`` set, three sectors in zones 0 to 5 and a pop of
       amplitude 4 to 5 decaying over 300 to 600 bits at data bit 16,000 to
       20,000 of the second. The equalizer's hold must last as many cycles
       as the TA flag with its guard, within two. Coefficients must have
       moved in the data field before the pop, and no coefficient may be
       written from 32 edges after the first edge of a hold to 68 edges after
       its last, which covers the 64-edge tail of the equalizer section.
   * - ``top_adapt_bank``
     - Taps at seven eighths of their reset values and a target of 0.375
       and 0.0625 written to the shadow sets at data bit 12,000 of the first
       sector, with bits 0 and 1 of ``BANK_SWITCH``. The gate stays high 400
       bits past the postamble, so the boundary is the edge that samples it
       low. ``BANK_SWITCH`` reads pending until the boundary. The
       coefficients must keep adapting between the request and the
       boundary, the loaded set must appear at the equalizer 26 to 29
       edges after the boundary (the load delay is 27), no coefficient may
       move between the load and the next sector, and adaptation must go on
       in the next sector one coefficient at a time. ``EQ_ACTIVE`` and
       ``TARGET_ACTIVE`` read the loaded set after the boundary, the first
       sector decodes, and ``IRQ.BANK`` is raised, masked and cleared.

Predictor training tests
========================

The tests below are registered in ``dv/top/tests_train.mk``. Apart from the
load test they put their sectors straight onto the track, as the load tests
do, and read them at 24 dB with ``TRAIN_CTRL.ROWS`` at 8, ``TAP_STEP`` at
15, ``VAR_STEP`` at 10 and random predictor sets loaded through the bank.
The bench logs every training pass at the detector's ports with the rows
that the trainer monitor captures, and checks each pass against its sector:
rows and steps against ``TRAIN_CTRL``, the erasure span against the status
word and the decoded bits against the written bits. An expected set is the
set of the C model's trainer, loaded from the set that the test last loaded
and run over the logged passes since that load. A write-back must equal it,
and it must differ from the loaded set, so that a lost write-back fails.
Where no write-back may be made, ``PRED_ACTIVE`` must equal the loaded or
copied set exactly, and the model's set over the passes must differ from it.
At a tap step of 15 no register tap moves at 24 dB, so the taps of a trained
set show which set it was loaded from, and a variance step of 10 moves the
scale and bias of a pattern by several table entries a pass. A held sector
is one whose read gate stays high past its postamble until the sector ahead
of it has been delivered, so that the first boundary after that sector's
training pass is the gate fall, which the test places against a register
access.

.. list-table:: Predictor training tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_train_enable``
     - ``EN`` clear: no pass and no write-back. ``EN`` set at data bit
       12,000: the write-back is the model's set over the sector's pass from
       the active set. ``EN`` cleared at data bit 12,000: neither trained nor
       skipped, and the trained set stays. ``EN`` cleared in a 40-row pass:
       the sector is delivered after the pass, ``TRAIN_PASSES`` counts it and
       the loaded set stays. ``EN`` set in the boundary cycle after a pass
       that ended while it was clear, or one cycle before it, so that the
       boundary is the load cycle: the loaded set stays, and the held
       sector's write-back is the model's set over its own pass, which must
       differ from the set over both passes. ``EN`` cleared in the boundary
       cycle of a write-back: made, and one cycle earlier: dropped, and the
       held sector is neither trained nor skipped. No write-back sets
       ``IRQ.BANK``. CI runs seed 1, and
       ``make seeds-top_train_enable SEEDS="1 2"`` adds seed 2 outside CI.
   * - ``top_train_bank``
     - A predictor switch pending at the boundary of a write-back: the
       shadow set is copied at the gate fall with ``IRQ.BANK``, and the held
       sector's write-back is the model's set over its pass from the copied
       set, which must differ from the set over both passes from the set
       before the switch. A switch written in the boundary cycle of a
       write-back: the write-back is made, the copy follows one edge later,
       and a read of ``PRED_ACTIVE`` set up in that cycle returns the model's
       trained word, for a pattern whose trained word differs from both the
       loaded and the shadow word. ``PRED_SHADOW`` keeps its value and
       ``BANK_SWITCH`` reads zero after the copy.
   * - ``top_train_read``
     - A read of one ``PRED_ACTIVE`` register set up from one cycle before
       the boundary of a write-back to two cycles after it, for a pattern
       whose word in the model's trained set differs from the loaded word.
       Reads set up in the boundary cycle or before return the loaded value,
       later ones the trained value. The held sector's write-back is the
       model's set over both passes.
   * - ``top_train_skip``
     - A failed sector: neither counter moves, no pass and no write-back. A
       sector read with a wrong LBA: trained, because its round ends with
       zero syndrome, and written back as the model's set over its pass. A
       pass limit of one: skipped, and the loaded set stays. Four sectors
       back to back at zone 7, the first spoiled with random bits and given
       one pass and a round of 26 iterations: the second sector's round ends
       while the fourth is captured into the last free sample array, so it is
       skipped, and the third and fourth are trained (counter events skip,
       pass, pass), and the write-back is the model's set over the two passes
       with the rows each read. With 34 iterations the second sector is released
       by force at the release row and skipped when its round of one
       iteration converges, the third is skipped and the fourth is trained,
       with the model's set over its pass written back.
   * - ``top_train_erasure``
     - With ``CTRL.TA_EN`` and ``TAP_STEP`` 0 over 16 trained rows: two
       sectors with the same pop at data bit 900 to 1,400, a sector split by
       a wedge after 480 to 1,600 data bits and a plain sector, each trained
       from the same set. Before the second pop sector is read, 128 random
       bits are written around the end of the first one's erasure span, and
       the decoder corrects them. Each sector is delivered good, and its
       write-back is the model's set over its pass with the erasure span of
       its status word. For both pop sectors the model's set without the
       span must differ from the written set, and for the second one also
       the set with the span four bits shorter, which trains the four bits
       after the span. That check depends on the data after the second span.
       The two span ends differed by 48 and 72 bits on seeds 1 and 2, so on
       seed 2 the second span ended outside the overwritten bits, and the two
       sets differed in 3 and 1 patterns. The first four bits of a sector are
       checked only through the match with the model.
   * - ``top_train_reset``
     - A reset in a 144-row pass, 300 to 30,000 cycles in, with a read of
       ``TRAIN_CTRL`` set up at the edge that ends it, and a reset with a
       write-back due, ended with a write of ``EN`` set up at that edge. The
       sector in the pass is not delivered, the registers hold their reset
       values, no write-back follows, and the next sectors are delivered and
       trained from the reset predictors. Each later write-back is the
       model's set over the passes since the reset from the reset predictors,
       and must differ from the set that the same passes give from the set
       loaded before the reset. CI runs seed 1, and
       ``make seeds-top_train_reset SEEDS="1 2"`` adds seed 2 outside CI.
   * - ``top_train_load``
     - The sectors of ``top_load`` read twice at the operating SNR, with
       ``EN`` clear and then set at the register's steps, 10 sectors in CI
       and 200 with ``make train-load-long``, which is outside CI. Every
       sector must be delivered once and in order, with the failures the
       1e-2 point allows, the
       counters must add up to the sectors with ``syndrome_zero``, and
       ``DET_BUSY`` must cover the training passes. The test reports the
       share of sectors trained on and the delay added to delivery, from the
       end of the data field to the last beat, and fails when the mean delay
       exceeds one pass and one decoder iteration.

The training load test gave the results below on seed 1 at zone 7, -0.138%
offset and the operating SNR of 4.87 dB, with the register's steps and 8 rows
a pass of 2,056 cycles.

.. list-table:: Results of the training load test
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make test-top_train_load top_train_load_ARGS="+test=top_train_load
       +sectors=20"``, 20 sectors
     - All 20 delivered once and in order and corrected in both reads, none
       flagged ``cycle_slip``. With training, 20 trained on and none skipped.
       Delay from the end of the data field to the last beat 5,880 cycles on
       average without training and 7,039 with it, so 1,159 cycles added on
       average and 3,272 at most for one sector. Detector occupancy 43.0%
       without and 57.8% with training.
   * - ``make train-load-long``, 200 sectors
     - Fails, and is listed as a known failure. Both reads delivered all 200
       once and in order. The read without training corrected all 200, but
       sectors 31 and 107 with ``cycle_slip``. The read with training
       corrected 199 and failed sector 58 with ``cycle_slip``, released by
       force after 2 passes and 19 iterations, and it corrected sectors 97,
       163 and 169 with ``cycle_slip``. Each sector reported good with
       ``cycle_slip`` fails the test. 196 sectors trained on and 3 skipped of
       the 199 with ``syndrome_zero``, 4.67 iterations a sector on average
       against 5.09 without. 1,053 cycles added to the delay on average and
       11,274 at most for one sector. Detector occupancy 45.3% without and
       63.6% with training. The run took 2,795 s on a loaded machine. At
       5.06 dB the read without training had failed 3 sectors with
       ``cycle_slip``.

Training against the reference model
====================================

In every test whose name begins with ``top_train``, and in any read test run
with ``+train_compare``, a monitor at the ports of ``flw_det`` runs the C
model's trainer on each training pass and compares its set with the block's
at every write-back. The monitor takes the rows that the pass reads, from the
sample and LLR requests and the data ``BUF_READ_LATENCY`` cycles later, with
the target and erasure span of the command, the step sizes of
``i_train_cfg`` and the rows R' that a stop leaves, and gives them to the
model trainer of ``model/flw_train.c``. Its checks are listed in the table
below.

.. list-table:: Checks of the training monitor
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Write-back
     - At every ``i_train_taken`` with updates pending in the model,
       ``o_train_set`` equals the model's set in register form, pattern by
       pattern.
   * - Loads
     - At every ``i_train_load``, ``i_pred_active`` equals the active set
       that the monitor keeps: the reset predictors, the trained set after a
       write-back with ``EN`` set in the boundary cycle, and the shadow set
       written over APB after a predictor bank switch. A load comes in the
       cycle after a write that sets ``EN`` from 0 to 1, and no load comes
       without a bank switch or such a write. The model is loaded from the
       monitor's set.
   * - Pending
     - ``o_train_pending`` follows the model at every edge, low during a
       training pass.
   * - Pass timing
     - Row j is read in cycle 1 + 256 j of the pass on both ports, the LLR
       read with all four quarters, nothing is written, and ``o_done`` comes
       in cycle 256 R' + 8.

The tests below are registered in ``dv/top/tests_train_model.mk``.

.. list-table:: Training tests against the reference model
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_train_converge``
     - Zone 4, 14 dB and transition jitter of 0.12 T, so that the jitter
       carries about 57% of the noise at the bit centres (plant section,
       Jitter plant), a frequency offset within +-0.1%, and ``TRAIN_CTRL``
       with ``EN``, ``TAP_STEP`` 2, ``VAR_STEP`` 8 and 144 rows. Eight
       sectors are written and read one at a time from the reset
       predictors. Each of the first six is delivered good and trained on,
       its training pass reads exactly the rows that flw_sync wrote and the
       written bits, and ``PRED_ACTIVE`` then reads the monitor's active
       set. ``EN`` is cleared before the last two, which must decode with
       the trained set in their pass commands. ``TRAIN_PASSES`` is 6 and
       ``TRAIN_SKIPPED`` 0. The trained set is then compared, pattern by
       pattern, with the least-squares predictors that the test computes
       in floating point from the written bits and the sample rows of the
       six sectors. A tap must lie within 4 x 64 sqrt(mu J / 2) register
       steps of the fit, the LMS spread at mu = 2^-(TAP_STEP + 5) and the
       fit's error power J, plus 64 abs(P) exp(-mu lambda N) for the slowest
       mode after N updates of the pattern (lambda the smaller eigenvalue of
       its noise correlation) and one step for the floor of T >> 12. The
       variance, 2,048 J + 8/3 in the units of the tables (8/3 from the
       floor of e to 1/16), gets 4 sqrt(w / (2 - w)) sd(8 a^2) + 3 with w =
       2^-VAR_STEP and the spread sd of the squared error taken from the
       fit's residuals, and the scale and bias must lie between the table
       entries of the two ends of that interval. Seeds 1 and 2 pass
       (``make seeds-top_train_converge SEEDS="1 2"``), with all 16 patterns
       inside these limits and every write-back equal to the C model's. CI
       runs seed 1, and seed 2 runs outside CI with that command.
   * - ``top_train_stop``
     - Three sectors back to back from a random set, with ``TAP_STEP`` 4,
       ``VAR_STEP`` 8 and 144 rows. The first is trained, the second waits
       for the detector behind its pass, and the capture of the third into
       the last free sample array must stop the pass, which then reads
       fewer than 144 rows and ends at its next row. A pass limit of one
       from the second sector on makes both later sectors skipped, so the
       counters must read one pass and two skips. The first sector is
       delivered good and not forced, and the write-back at the gate fall
       after the third must equal the model's set of the rows read, differ
       from the loaded set and differ from the model's set of one row fewer.
   * - ``top_train_boundary``
     - A sector trained while the gate stays high over the sector behind it,
       three times, with the rows chosen by zone so that the pass ends about
       1,200 cycles after the field of that sector. The gate falls in the
       cycle of ``o_done`` of the pass, where no write-back may be made, so a
       read of a changed ``PRED_ACTIVE`` register set up in the next cycle
       returns the earlier value and one set up a cycle later the trained
       value. With the gate falling two cycles after ``o_done`` a read set up
       in the fall cycle returns the earlier value. Every write-back equals
       the model's, and every sector must decode.
   * - ``top_train_reset_load``
     - Two resets, each after a write-back that left the working set away
       from the reset predictors. ``i_train_load`` must be high with the
       reset predictors in every reset cycle after the first. The first reset
       is ended with a read of a trained ``PRED_ACTIVE`` register set up at
       the edge that ends it, which returns the reset value, and ``EN`` stays
       clear, so ``o_train_set`` must show the reset predictors and
       ``o_train_pending`` stay low for 200 cycles without a load of an
       ``EN`` write. The second is ended with the write that sets ``EN``,
       and ``o_train_set`` must show the reset predictors before that write's
       load. The sector after each reset is trained from the reset
       predictors and written back as the model gives.

Averaging tests
===============

The tests below are registered in ``dv/top/tests_avg.mk``. They write each
sector once, through the write path or straight onto the track, and read it
several times through the plant, which keeps the written data, jitter and
transition shift of the track and draws new electronic noise, phase and
frequency offset for every read, and pops where a test places them. A probe at
the ports of flw_buf logs the rows that the front end writes into each slot
and, at every merge start, feeds the rows of the slot owned as ``SAMPLE_MERGE``
with the command's span and sign limit to the C model's row merge
(``flw_dpi_avg_merge_row``). The new span and the rows rejected at
``o_merge_done`` must equal the model's, and every row that the detector reads
afterwards must equal the model's average. Rows of a read that is not merged
must reach the detector as captured. Each test also gives the merges that it
expects, with the clears of the counts between them, and a merge that is not
expected, a clear that is not expected and an expected one that is missing are
errors. After every averaged read the bench checks ``AVG_STATUS``,
``IRQ_STATUS.AVG`` and the averaging counters against the outcome that the
specification gives, the erasure span of a merged read against the model's, and
the payload of every good packet against the written data. Unless a test says
otherwise, ``SIGN_LIMIT`` is at its reset value of 64, ``CTRL.LMS_EN`` is
clear, and firmware opens the session with the stream idle. A second probe at
the same ports counts the edges and records the edge of each row that the front
end writes into the newest capture and of each merge start, merge end and
detector read, so that a test can place an APB access in a chosen cycle and
judge it afterwards.

.. list-table:: Averaging tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_avg_session``
     - Two sectors (``+avg_sectors``), each read four times (``+avg_reads``)
       in a session of its own at 3.5 dB (``+snr``), in a zone drawn from the
       seed (``+zone``). A read must be merged and match the model unless its
       own status has ``no_sync``, ``truncated``, ``overrun``, ``cycle_slip``
       or ``itr_error``, which noise alone can set at this SNR. Such a read
       must post the outcome of its first failed check, keep ``READS`` and
       be decoded alone. A run with more sectors than the track holds fails,
       because a later sector would overwrite an earlier one. The bench
       reports, sector by sector, which reads merged and decoded, and the
       count decoded at the last merged read must be at least the count
       after the first read. With seed 1 (zone 5) the first reads decoded 1
       of 2 sectors, and with seed 3 (zone 7) the fourth read of a sector was
       flagged ``cycle_slip`` and posted ``SLIP``
       (``make seeds-top_avg_session SEEDS="1 3"``).
   * - ``top_avg_pop``
     - Five reads with ``CTRL.TA_EN`` set: a short pop near the start of row
       60 in the first read, a longer one near the start of row 61 in the
       second, none in the third, a pop in row 20 in the fourth, and the
       fifth read at 8 dB with ``SIGN_LIMIT`` zero. The first read reports
       its own span whole. The second reports the part of its span in rows that both
       spans touch, which must be shorter than its own span, and the model's
       count of each row of the first span must be one where only the first
       read touched it and zero where both did. The third reports no span,
       the fourth has ``ta`` but no span, because every row it touches has a
       sum, and the fifth must reject at least one row.
   * - ``top_avg_reasons``
     - One session on one sector: a merged read, a gate dropped in the
       preamble (``NO_SYNC``), a gate dropped in the data field
       (``TRUNCATED``), a one-bit slip inserted into the track for one read
       (``SLIP``), a predictor bank switch followed by a merged read, an
       equalizer bank switch followed by two reads (``EQ_SET`` both), a
       ``CLEAR`` and a merged read with ``READS`` 1. Then an equalizer switch
       with the session closed, and a new session whose first read merges.
       Last, ``EN`` is set while the sector before the averaged one is read,
       so that the averaged read right behind it posts ``NO_ACC``, and the
       next read merges with a normal sector right behind it on the track,
       which must be decoded. Reads not merged must keep ``READS`` and be
       delivered as single reads.
   * - ``top_avg_ctrl``
     - ``CLEAR`` written while an averaged read is captured and while it
       merges, and ``EN`` cleared while one is captured and while one merges.
       Each read must merge under the old sum, a clear must reset ``READS``
       after the read posts and empty the counts before the next merge, and
       clearing ``EN`` must free the accumulator after the read posts. A read
       of the sector with the session closed posts nothing.
   * - ``top_avg_reset``
     - Reset during a merge, then an APB read of ``AVG_STATUS`` set up at the
       edge that ends the reset, which must return zero, the reset values of
       ``AVG_CTRL`` and the averaging counters, and a new session whose
       first read merges into an empty sum.
   * - ``top_avg_split_slip``
     - A sector split after 20,000 data bits, read twice and then once more
       with one cell inserted into the track in row 19 of its first fragment.
       The third read must either post ``SLIP`` with ``cycle_slip``, or merge
       with every row from row 20 to the end of the first fragment kept out
       of the sum.
   * - ``top_avg_next``
     - Zone 0 with last-pass row 0 and release row 38, a detector pass apart.
       A read of the averaged sector alone, then the averaged sector with a
       normal sector right behind it on the track. The normal sector must be
       decoded, and the averaged read must post ``MERGED`` with ``READS`` 2
       and be delivered as a failed status-only packet with ``forced``,
       because its merge and first detector pass outlast the capture of the
       normal sector to its release row.
   * - ``top_avg_behind``
     - Two sectors on the track at 3 dB, where neither decodes in its first
       round, and the session opened in the data field of the first. The bench
       reads ``STATUS`` and ``AVG_STATUS`` in turn from the write on. No read
       may find ``HELD`` set with the queue depth of a later read above zero,
       ``HELD`` must be read set within three cycles of the first read that
       finds the queue empty, and the queue must be empty when ``HELD`` is
       first seen. The first sector must have taken at least two passes,
       neither sector may be overrun, lost or forced, nothing may be posted for
       them, and the next two reads of the averaged sector must merge with
       ``READS`` 1 and 2.
   * - ``top_avg_release_edge``
     - Zone 3 with last-pass row 0 and release row 50, the least distance that
       the session rule allows, and a normal sector 64 bits behind the averaged
       one on the track. After a read of the averaged sector alone, the
       averaged read must post ``MERGED`` with ``READS`` 2 and be delivered as
       a failed status-only packet with ``forced``, the normal sector must be
       decoded, the merge must start before row 0 of the normal sector is
       written, and ``o_merge_done`` must come before the edge at which that
       capture writes row 49. A merge ends 2,311 cycles after its start (the
       probe's count), and a detector pass takes 2,420 cycles, so the merge can
       end no closer to the release row than the header of the next sector and
       about 110 cycles. Seeds 1 and 2 ended it 156 and 160 cycles before.
   * - ``top_avg_bank_merge``
     - An equalizer bank switch written with its access phase in the cycle of
       ``i_merge_start``, aimed from the cycles between the last row of the
       capture and the merge start of the read before it, in up to three
       attempts. The read must merge with ``READS`` 2, ``BANK_SWITCH`` must
       read one when set up in the cycle after the access phase and zero two
       cycles later, and the next read must post ``EQ_SET``. Then a target bank
       switch between two reads after a merged one, which must post ``EQ_SET``
       twice, and a target switch after a ``CLEAR``, after which two reads
       merge with ``READS`` 1 and 2.
   * - ``top_avg_status_edge``
     - Five merged reads after a first one, whose merge length predicts the
       posting edge, the edge that ends the cycle of ``o_merge_done``.
       ``AVG_STATUS``, ``IRQ_STATUS`` and ``CNT_AVG_MERGED`` are read with
       their setup phases from two cycles before to four cycles after it.
       ``AVG_STATUS`` must equal the whole word before the edge for a read set
       up in the cycle that ends at it or earlier and the whole word after it
       from the next cycle on, and ``IRQ_STATUS.AVG`` and the counter must
       change for a read set up two cycles after the edge and not one cycle
       after it. Each of these cycles must have been read.
   * - ``top_avg_itr``
     - Five reads. A merged read, then a read with ``ZONE_FREQ`` of the zone
       written 2 to 12 cycles before its gate rises, which must set
       ``STATUS.ITR_ERROR`` and ``itr_error`` and post ``ITR_ERROR``. Then a
       read in which the head speeds up from data bit 4,000 over 3,000 cycles
       to about 0.02% past the loop's range, whose outcome must follow from the
       flags of its own status word in the order of the checks and be
       ``ITR_ERROR``. Then a read with ``ZONE_FREQ`` moved by 2^16 + 1,024 in
       its data field, which the fragment's loop does not see: it must merge
       with no ``itr_error`` or ``cycle_slip`` and leave ``STATUS.ITR_ERROR``
       clear. The next read must merge.
   * - ``top_avg_phases``
     - ``CLEAR`` written while an averaged read is announced and while one is
       decoded, and ``EN`` cleared while one is announced and while one is
       decoded. An announced write has its access phase within three cycles of
       the announcement, more than a row's time before row 0 of the capture,
       and a write while decoding comes after the merge, after 40 detector row
       reads and before the packet. Each read must merge and be delivered as
       the sum gives. ``CLEAR`` while announced must leave ``READS`` zero after
       the posting and empty the counts before the next merge. ``CLEAR`` while
       decoding finds no averaged read in process, so ``AVG_CTRL.CLEAR`` must
       read one when set up in the cycle after the access phase, ``READS`` zero
       three cycles after it, and ``CLEAR`` low five cycles after it. ``EN``
       cleared in either phase must leave ``HELD`` clear after the read, or
       five cycles after the write while decoding.
   * - ``top_avg_full``
     - Outside CI (``make avg-long``). Thirty-one merged reads of one sector
       and a thirty-second, which must post ``READS_FULL`` and be decoded as
       a single read.
   * - ``top_avg_session_long``
     - Outside CI (``make avg-long``). ``top_avg_session`` with fifteen
       sectors, as many as the bench's track holds, in zone 7 at 3.45 dB,
       where a single read decoded about half of the sectors in a short
       sweep of the test.

Port edge tests
===============

The tests below drive cases at the ports whose outcome turns on one cycle or
one bit: a late write packet that carries the tag of the sector now waiting,
read gates that fall within a word of a fragment's end, a continuation gate
of another sector, the range error of a sector's own acquisition, gates
and registers around resets of one to four edges, a new sector read after
a split sector whose continuation the controller leaves unread, and a
thermal-asperity pop over erased track while every gate is low. They are registered in
``dv/top/tests_ports.mk`` and run on seed 1 in CI, except
``top_port_left_split``, which runs on seed 2.

.. list-table:: Port edge tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_port_late_tag``
     - Zone 7. A sector runs dry at its first SM1 transfer with no beat
       taken (``UNDERRUN``, zeros written), and the next sector reuses its
       tag with another LBA. The first sector's packet of 1,054 beats, with
       no idle cycle, is then sent 2 to 10 cycles after the second gate's
       rise, and in a second case 1 to 6 cycles before it, with the second
       sector's own packet behind it. The late packet must be taken from its
       first beat to its ``TLAST`` with ``o_wr_tready`` high in every cycle
       and without a strobe. The second sector must run dry before any beat
       (``UNDERRUN``), its written bits must equal the model's codeword of
       zeros seeded with its own LBA, and its own packet must then drain in
       the same way without a strobe. In a third case the late packet drains
       with no gate, and the next sector of the same tag takes its own packet
       and is ``OK``. A packet that is not drained is left at the port, so
       that no beat is taken back, and the later cases are skipped.
   * - ``top_port_fall_margin``
     - Six sectors at 30 dB, each split once after 800 to 32,000 data bits,
       two read in each of zones 0 to 2. Before each fragment the head is
       moved forward by less than one ADC word over erased track, so that
       the word sampled at the edge that first sees the gate low starts a
       chosen distance after the fragment's last data bit: 0.3 to 3.3 bits
       for the first fragment, spread over the six sectors, and for the last
       0 to 7 bits (inside the postamble) in three sectors and 24 to 40 bits
       (8 to 24 bits past the postamble) in the other three. Each read sets
       the next sector's zone right after its gate falls. Every sector must
       decode with its payload and ``split``. A last fragment that falls
       inside the postamble may add ``cycle_slip``, and one past the 8-bit
       margin no other flag.
   * - ``top_port_wrong_cont``
     - 30 dB, a random zone: two split sectors and a plain one. Between the
       wedge and each continuation a read gate with ``i_frag_cont`` high,
       ``len`` 0 and another tag (the sector's tag XOR 5A for the first) is
       held over 600 bits of erased track. The gates must have no effect:
       both split sectors decode with their payload and ``split`` as their
       only flag, the plain one with no flag, and no other packet is seen.
   * - ``top_port_itr_flag``
     - 30 dB, a random zone, three sectors read alone at 0.9% to 1.5%, the
       third with the opposite sign, beyond the 0.78% that step 1 of a
       preamble acquisition checks. ``STAT_CLEAR`` and ``IRQ.ITR`` are
       cleared before the first and the third, and the second is read with
       ``STATUS.ITR_ERROR`` still set by the first. After each,
       ``STATUS.ITR_ERROR`` must be set, ``IRQ.ITR`` too for the first and
       third, and every sector's status must carry ``itr_error``. No sector
       may be good with a payload other than the written one.
   * - ``top_port_servo_reset``
     - Resets of one, two, three and four edges in random order, with the
       servo gate high at every reset edge but the last, low at the last and
       high from edge E for 150 to 400 cycles over no wedge. In the first two
       the read and write gates do the same. No servo result may be given
       (``SERVO_STATUS`` zero, ``IRQ.SERVO`` clear) while the gate is high or
       after it falls, no sector may be announced and nothing written. The
       servo gate then rises again over no wedge and must give a result with
       ``am_missed`` (``SERVO_STATUS`` 00010003). A sector written at the end
       must be ``OK``.
   * - ``top_port_short_reset``
     - 30 dB. Seven sectors are written in zone 0. With ``CTRL.ZONE`` set to a
       zone of 1 to 7, that zone's ``ZONE_FREQ`` moved off its reset value
       and zone 0's set near zone 7's value, reset is sampled low at exactly
       one edge, and the read gate rises at the edge after edge E over the
       next sector's preamble. The same is repeated with the active zone's
       ``ZONE_FREQ`` written to 0.5 samples a bit (``200000``), below the
       supported range, in the
       access phase that ends at the edge before the reset edge, so that
       the reset edge alone sees that word. A third reset of one edge falls at
       data bit 2,000 to 30,000 of a read in the other zone at the same
       registers, and the next sector is read at the reset values with its
       gate placed as usual. A fourth follows from the same registers, with
       the gate at the edge after edge E, and a fifth falls in a data field
       again, with 0.5 samples a bit written so that the reset edge alone sees
       it. No assertion may fire, the five sectors read at the reset values
       must decode with their payload and no flag, ``STATUS`` must be zero
       after each, and the sectors cut by the resets give no packet.
   * - ``top_port_left_split``
     - 30 dB, five rounds, each on a fresh track at a random offset within
       0.2%. A sector S is split once after 1,600 to 36,000 data bits. Its
       first fragment's gate rises with ``i_frag_cont`` low and falls 0.3 to
       3.3 bits after the last data bit, the servo gate reads the wedge, and
       no continuation gate follows. A new sector N (``len`` 0) and a second
       one N2 are then read with their gates placed as for any sector. In the
       first round S is read in zone 0, ``CTRL.ZONE`` is written to 7 in the
       access phase that ends at the edge that first sees the gate low, and
       the head restarts at zone 7's rate so that N's gate rises 2,000 to
       5,000 cycles after the wedge. The second round reads S in zone 7 and N
       in zone 0, with ``CTRL.ZONE`` written between the wedge and N. The
       fifth changes between two of zones 1 to 6, with the write at either
       time. In the third and fourth rounds, in zones 7 and 0, S's first
       fragment is erased, and N follows on the same track after S's unread
       continuation. S must be a status-only packet with ``truncated`` as its
       only flag after a zone change, and with ``no_sync`` (``itr_error``
       allowed) over the erased fragment. N and N2 must decode with their
       payload and no flag, every packet must come in order, the round's
       counters must show one status-only and two good sectors, and
       ``STATUS.ITR_ERROR`` must stay clear in the zone rounds. ``make
       left-split-long`` adds twelve rounds of random case and zones on seeds
       1, 3 and 4, outside CI.
   * - ``top_port_ta_gap``
     - 30 dB, ``CTRL.TA_EN`` set and ``TA_CFG`` at its reset value
       (``00321030``), six rounds, each on a fresh track at a random offset
       within 0.2%. In a new-sector round a sector is read and a second one
       follows after 3,500 to 4,500 bits of erased track. In a continuation
       round a sector is split once after 1,600 to 36,000 data bits, its
       first fragment and wedge are read, its continuation follows 3,500 to
       4,500 bits of erased track after the wedge, and a plain sector comes
       1,000 bits after it. While every gate is low, a pop with a decay of
       100 to 400 bit periods starts over the erased track 2,400 to 3,000
       bits before the preamble or resync field. Every gate rises as the
       interface asks and is first seen low in a cycle whose ADC word starts
       8 to 23 bits after the fragment's last bit. The first two rounds are
       new-sector rounds in zones 0 and 7, the next two continuation rounds
       in zones 7 and 0, and the fifth is either case in one of zones 1 to 6,
       all with a pop of amplitude -1.5 to -4, the erased level's sign. The
       sixth is either case in any zone with a pop of +1.5 to +4. Every
       packet must come once and in order. The sector read across the gap
       must decode with its payload and no flag but ``split`` for the split
       sector, so ``ta`` and ``cycle_slip`` clear and no erasure span, and
       the other sectors with their payload and no flag. ``IRQ.TA`` over the
       pop is logged and not checked. ``make ta-gap-long`` adds twelve rounds
       of random case and zone on seeds 2, 3 and 4, one in four of them with
       a pop of the other sign, outside CI.

Thermal-asperity pops with the read gate low
============================================

The test below places a thermal-asperity pop on the track while the read gate
is low and reads the field that follows. It is registered in
``dv/top/tests_ta_gate_low.mk`` and runs on seed 1 in CI. Its expected
outcomes come from the front-end section (Thermal asperity, Sector start),
the sync unit's erasure span, the interface's status word and the register
section's interrupts. The interrupt is predicted by the detector equations of
the front-end section applied to the words at the ADC port, with the loop
correction left out, because it is constant while the gate is low and only
moves the level that the background settles to.

.. list-table:: Gate-low TA test
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and expected outcome
   * - ``top_ta_gate_low``
     - 30 dB, ``CTRL.TA_EN`` set, eight rounds, each on a fresh track in a
       random zone at a random offset within 0.1%. A round reads a field,
       then passes with the read gate low over one of four backgrounds in
       turn: erased track behind a sector, another sector's written track
       that is not read, the erased gap of a split sector that ends at its
       wedge, or erased track between the wedge and the continuation. The
       first fragment of a split sector holds 1,600 to 12,000 data bits.
       Before the pop the head passes 500 cycles of that background. In
       about half of the rounds ``FE_CFG`` is written 100 cycles into it with
       ``VGA_INIT`` 21 to 64 codes (2 to 6 dB) above the VGA code at the
       port. The pop has either sign, an amplitude of 1.5 to 4 and a decay
       of 100 to 400 bits, and starts 1,500 to 3,000 bits before the next
       field, which is a new sector or the continuation. In one round in four
       (rounds 3 and 6 of the first eight) it starts 50 to 150 bits before
       it instead (the control). ``IRQ.TA``
       is cleared 20 cycles before the pop and read 40 cycles before the
       next field, or after the control's field. Every announced sector must
       be delivered once and in order, and a good one with its payload. The
       field read before the gap must decode with no flag. Where under 1% of
       the pop is left at the next field, that field must decode with its
       payload, with ``split`` as its only flag for a continuation and no
       flag otherwise, so with ``ta``, ``cycle_slip`` and the erasure span
       clear. In the control, where the model's peak of ``|L|`` reaches
       1.15 times the threshold, the TA state carries over the gate
       (front-end section, Sector start), so the field must carry ``ta``
       and an erasure span, and decoding is not required. Where 1% or more
       of the pop is left, only the delivery and the status word's own rules
       are checked. ``IRQ.TA`` must be set where the model's peak reaches
       1.15 times the threshold and clear where it stays under 0.85 times
       it, with the model's flag down and its ``|L|`` under 0.85 times the
       release level when ``IRQ.TA`` is cleared, and is not checked
       otherwise. ``make ta-gate-low-long`` runs 24 rounds on seeds 2 to 5,
       outside CI.

Code coverage
=============

Every bench, unit and top-level, is built with the line coverage and the
user coverage of Verilator, so the seeds of ``make test`` leave one count
file each. ``make coverage`` merges them with ``verilator_coverage`` and
folds every point onto its source line in ``rtl/``, so a point is hit when
any instance in any bench hit it. Two figures are formed from the points:

- Lines are the source lines that the block and if/else points span. A line
  is hit when every point that spans it was hit.
- Branches are the arms of every ``if`` (an ``if`` without ``else`` has an
  else arm too), every case item and every conditional operator. Verilator
  reports them as points of type line (``if``, ``elsif``, ``else``,
  ``case``) or branch (``if``, ``else``, ``cond_then``, ``cond_else``).

The requirement is 90% of each over ``rtl/``. Expression and toggle coverage
are not collected, and the testbench files in ``dv/`` are built without line
coverage (``dv/coverage.vlt``) but keep their cover properties. Verilator
gives no points to functions declared in packages, so those are measured
only through the modules that call them, and a function that runs only
during elaboration (the CRC matrix functions of ``flw_crc64``) stays at zero
and is counted as missed. A seed that stops on ``$fatal`` writes no counts. The
seeds of a test in the known failures that wrote none are listed and left
out, and any other seed without counts fails the target, as do an
unreadable record and a missed cover point. Exclusions are listed in
``dv/coverage_exclusions.txt``, each with its reason, and an entry whose
text is no longer on its line, or that matches no point, fails the target.
The report is ``build/coverage/report.txt``, with the points never hit in
``missed.txt`` and the annotated source beside it. The exclusions are the
behavioural models of the RAM macros. A known failure that stops on an error
writes no counts, so a cover point that only such a test reaches has to be
excluded while it fails, and its entry fails the target once the point is
hit again.

The coverage counters about double the run time of the RTL (``det_unit``
seed 1 took 1.9 to 2.1 times as long as with a plain build, both run side by
side), which costs less than building and running every bench twice.

Over the 180 seed runs of ``make test`` of release 1.0, ``make coverage``
gave 98.4% of the lines (4,055 of 4,121) and 98.6% of the branches (1,452 of
1,472) over ``rtl/``, and all 76 cover properties were hit.

Cover points
============

Each point below is reached by the directed sequence of the named test and
is written as one or more cover properties of the top-level bench
(``dv/top/flw_tb_cover.svh``). They watch the ports, the APB accesses and
the status words delivered, and read the writer's ready mode, the read
clock offset and the pops passed by the head from the plant models, the TA
flag and read mode from the probe on ``flw_fe``, and the postamble case of
each sector from ``top_case_slip``. ``make coverage`` reports every property
hit or missed, and a missed property fails it, as does a missed cover
property of the RTL. The cover properties of the proof harnesses that are
bound into unit benches are listed without a verdict, because they serve the
cover task of the proofs.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 38 20 42

   * - Point
     - Test
     - Cover properties
   * - Every write status code
     - ``top_wr_framing``
     - ``write_status_ok``, ``write_status_underrun``,
       ``write_status_short``, ``write_status_long``,
       ``write_status_discarded``, ``write_status_gate_drop``
   * - Packet queued behind a short, long, underrun and discarded packet
     - ``top_wr_framing``
     - ``written_after_short``, ``written_after_long``,
       ``written_after_underrun``, ``written_after_discarded``
   * - Random zone and precompensation table, changed three times per run
     - ``top_wr_random``
     - ``precomp_table_set_three_times``
   * - Writer always ready, random and regular
     - ``top_wr_backpressure``
     - ``writer_always_ready``, ``writer_random_ready``,
       ``writer_regular_ready``
   * - Two and three fragments, ignored continuation
     - ``top_wr_split``
     - ``second_fragment_written``, ``third_fragment_written``,
       ``continuation_ignored``
   * - Reset mid-packet with the gate high at release
     - ``top_wr_reset``
     - ``reset_mid_packet_gate_high``
   * - AXI beat, APB access and write gate in the first cycle after reset
     - ``top_wr_reset``
     - ``beat_after_reset``, ``apb_after_reset``, ``write_gate_after_reset``
   * - Write data waiting before the write gate
     - ``top_wr_early``
     - ``data_waiting_before_gate``
   * - Read-back with a wrong LBA
     - ``top_readback``
     - ``read_wrong_lba``
   * - Servo wedge between sectors and inside two- and three-fragment sectors,
       at zones 0 and 7 and the largest offset
     - ``top_servo``
     - ``servo_between_sectors``, ``servo_in_two_fragments_zone_0``,
       ``servo_in_two_fragments_zone_7``,
       ``servo_in_three_fragments_zone_0``,
       ``servo_in_three_fragments_zone_7``
   * - Back-to-back sectors at 2.8 Gb/s with the occupancy window
     - ``top_load``
     - ``load_window_top_zone``
   * - Forced release of sectors waiting for an LLR array
     - ``top_stall``
     - ``forced_before_first_pass``
   * - Forced release under a burst of hard sectors
     - ``top_forced``
     - ``forced_after_passes``
   * - Forced release after decoder rounds, with passes equal to rounds
     - ``top_forced_finish``
     - ``forced_after_rounds``
   * - Oldest sector released in its last round for a sector waiting for an
       LLR array
     - ``top_llr_release``
     - ``llr_release_in_last_round``
   * - Adaptation frozen over a TA flag, its guard and the hold tail
     - ``top_adapt_ta``
     - ``ta_with_adaptation``
   * - Bank switch of the equalizer and target with adaptation on
     - ``top_adapt_bank``
     - ``bank_switch_with_adaptation``
   * - Range error of the timing loop, ``IRQ.ITR`` raised, masked and cleared,
       ``STATUS.ITR_ERROR`` cleared by ``STAT_CLEAR``
     - ``top_case_range``
     - ``itr_error_in_status``, ``irq_itr_raised``, ``irq_itr_masked``,
       ``irq_itr_cleared``, ``itr_error_cleared``
   * - Sequence queue full, lost sectors and ``lost_before``
     - ``top_stall``
     - ``sequence_queue_full``, ``lost_sectors_counted``, ``lost_before_flag``
   * - Write packet waiting under backpressure during reads
     - ``top_stall``
     - ``write_waiting_during_read``
   * - Zones 0 and 7 at +0.2% and -0.2% offset
     - ``top_sweep``
     - ``good_zone_0_plus``, ``good_zone_0_minus``, ``good_zone_7_plus``,
       ``good_zone_7_minus``
   * - Zone change less than 20 edges ahead of a read gate, raising
       ``IRQ.ITR``
     - ``top_case_zone``
     - ``zone_change_before_gate_itr``
   * - Servo wedges at head offsets of -0.5, 0 and 0.5, the largest and
       smallest numbers and a missed address mark, at zones 0 and 7 and at
       each offset sign
     - ``top_servo_plus``, ``top_servo_minus``
     - ``servo_cases_zone_0_plus``, ``servo_cases_zone_0_minus``,
       ``servo_cases_zone_7_plus``, ``servo_cases_zone_7_minus``
   * - Thermal-asperity pop of negative sign mid-sector
     - ``top_case_ta_negative``
     - ``ta_negative_mid_sector``
   * - Pop ahead of a preamble with the flag up at gain acquisition, and a
       pop inside a preamble during timing acquisition
     - ``top_case_ta_preamble``
     - ``ta_flag_at_gain_acquisition``, ``ta_pop_in_timing_acquisition``
   * - Pop passed with the read gate low and ``CTRL.TA_EN`` set, between
       sectors and in the hold of a split sector
     - ``top_frontend_ta_gap``
     - ``ta_pop_gate_low_idle``, ``ta_pop_gate_low_hold``
   * - New sector announced while a split sector waits for its
       continuation, on the write and the read side
     - ``top_case_restart``
     - ``write_restart_before_continuation``,
       ``read_restart_before_continuation``
   * - Postamble one bit early, one bit late with the data intact,
       missing, and cut by the gate
     - ``top_case_slip``
     - ``postamble_early``, ``postamble_missing``, ``postamble_late``,
       ``postamble_cut``
   * - Whole status word of SM1 missed, both marks missed, a pop, a split
       sector, a truncated split sector with a pop, and a wrong LBA
     - ``top_case_status``
     - ``status_sm1_missed``, ``status_no_sync``, ``status_ta``,
       ``status_split``, ``status_truncated_split_ta``, ``read_wrong_lba``
   * - Every port offered a transfer through a reset, the three gates and an
       APB access phase held across its end
     - ``top_case_reset_ports``
     - ``reset_with_every_port_offered``
   * - APB setup phase and write beat at the edge that ends a reset, servo
       and write gates rising at the next edge, during a read
     - ``top_case_reset_ports``
     - ``reset_end_setup_then_gates``
   * - Averaging outcomes 1, 2, 3, 5, 6 and 8 read from ``AVG_STATUS``, and
       outcome 9 outside CI
     - ``top_avg_reasons``, ``top_avg_session``, ``top_avg_full``
     - ``avg_outcome_merged``, ``avg_outcome_no_sync``, ``avg_outcome_slip``,
       ``avg_outcome_truncated``, ``avg_outcome_eq_set``,
       ``avg_outcome_no_acc``, ``avg_outcome_reads_full``
   * - A row rejected by the sign check, and a span that shrinks and one that
       becomes empty
     - ``top_avg_pop``, ``top_avg_split_slip``
     - ``avg_row_rejected``, ``avg_span_shrunk``, ``avg_span_emptied``

Formal proofs
=============

The properties of the FIFO, the sector buffer, the read formatter and the
scheduler are written in property modules (``dv/<unit>/fv_*_props.sv``) that
are bound into the units. Each property is there twice: as a concurrent
assertion, which the unit benches check under Verilator in ``make test`` and
in four-state simulation in ``make xsim-props``, and as a clocked assertion of
one expression, which SymbiYosys proves through Yosys's read_slang. A formal
environment (``dv/<unit>/fv_flw_*.sv``) instantiates the unit with free
inputs, starts from reset and assumes only the rules of the unit's interface.
Where a property follows one item through a queue, the proof chooses the item
freely, so every position is covered, and the benches follow the next item
after each delivery.

``make formal`` runs the proofs below, as many at a time as make's job slots
allow. Each process of a proof gets 900 s of CPU time (``FORMAL_TIMEOUT``),
so that a busy machine does not cut a proof short, and a whole proof gets
3,600 s of wall-clock time (``FORMAL_WALL``). A proof that fails, ends
undecided, runs out of either limit or does not run fails the target.
``make formal-NAME`` runs one of them. The times below were measured by
``make -j1 formal``, one proof at a time, on the shared machine under a load
of 10 to 17, where the whole target took 9 min 53 s, so an idle machine
takes less. The time of ``buf`` was measured by ``make formal-buf`` alone,
after the merge engine was added to the buffer.

.. list-table:: Proofs of make formal
   :header-rows: 1
   :widths: 12 40 18 16 14

   * - Proof
     - Properties
     - Size
     - Result
     - Time (s)
   * - ``fifo``
     - No word is lost, repeated or reordered. ``o_valid`` and ``o_ready``
       follow the number of words held.
     - Depth 4, width 8
     - Proved, unbounded (ABC pdr)
     - 3
   * - ``buf``
     - Every access at a sample or LLR array is the request of the unit that
       owned the slot in the request cycle, with its row, quarters, kind and
       write data, and every request of an owner reaches its array. The
       merge engine counts as the owner of ``SAMPLE_MERGE`` in slot 0 or 1
       and of ``SAMPLE_ACC_MERGE`` and ``LLR_ACC_MERGE`` in slot 2. The
       formatter never writes. This is the buffer's half of design review
       case 11.
     - Three slots, RAM read data free, the merge engine whole
     - Proved, unbounded (k-induction, depth 3)
     - 29
   * - ``fmt``
     - Beats come only inside a sector and carry its tag. Only the last beat
       has ``TLAST`` and a status, the 1,054th beat of a data sector and the
       only beat of a status-only sector, whose result is ``NO_DATA``, or
       ``FAILED`` when forced. One done and one status follow the last beat.
       LLR rows are read once each, in order, below row 132. The first beat
       comes within 8 cycles while the sink is ready.
     - Full sector (the formatter has no length parameter)
     - Proved, unbounded (k-induction, depth 10)
     - 9
   * - ``fmt_cover``
     - A status-only sector done (step 5) and the second beat of a data
       sector (step 11).
     - Full sector
     - All reached
     - 2
   * - ``sched``
     - The ownership, count, delivery-at-head and handshake rules of the
       scheduler's own assertions. Every accepted sector is delivered once,
       in announcement order, after its end event, with that event's status
       flags and its ``lost_before`` flag, and ``o_lost`` follows each
       refused announcement. An array leaves the front end only at an end
       event, an engine only at its acknowledgement, and reaches an engine
       only with its start. With the release row reached and no free sample
       array, an array is free again within 8 cycles when a stopped engine
       answers within 4.
     - Queue of four entries, three slots
     - Proved, unbounded (k-induction, depth 10)
     - 271
   * - ``sched_cover``
     - The cover points of the scheduler environment: the posting of outcome
       4 (step 7), a release wait of two cycles (step 8), the posting of a
       merged read (step 9), a delivery finished by force (step 10), a
       tracked delivery with data (step 12) and one after a lost sector
       (step 17), a training pass stopped by pressure (step 12) and a
       delivery after a training pass (step 13).
     - Queue of four entries, three slots
     - All reached
     - 511
   * - ``sched8``
     - The properties of ``sched``.
     - Queue of eight entries as in the block, three slots
     - Proved, unbounded (k-induction, depth 10)
     - 843
   * - ``sched8_cover``
     - The cover points of ``sched_cover``, reached in the same steps except
       the delivery after a lost sector (step 33), for which the queue must
       first be filled with eight sectors, and the posting of outcome 7 with
       the accumulator held (step 15), which takes six entries.
     - Queue of eight entries as in the block, three slots
     - All reached
     - 269

The four scheduler rows were timed under a load average of about 22.

The buffer's induction closes at depth 3 as it stands. The induction proofs
of the formatter and the scheduler are closed by invariants that their
environments assert with the properties, and so prove with them. In the formatter they tie the beat, row and word
counts of the unit to those of the properties, so that a data sector of
1,054 beats is covered without being run to its end. In the scheduler they
state that every queue entry between the head and the tail is live and
every other entry is empty, that the entries ahead of the capture pointer
are captured and the others are not, that each entry state has its own
owners, flags and counts, that each busy engine has exactly one entry in
its state, that tags and sequence numbers run in announcement order, and
that the tracked sector sits where its counts place it. Without them,
induction fails at once on unreachable states. The scheduler's invariants
are written for any queue depth, and they read each entry at its own
position and compute its offset from the head. Written with each entry read
at the head plus its offset, the same invariants left the induction at eight
entries undecided at its full depth of 10 cycles when the solver reached the
900 s CPU limit (``make formal-sched8``, 967 s under a load of about 30). In
the scheduler's environment a stopped engine is made to answer within four
cycles rather than assumed to. A planted fault in each of the formatter (the last beat
one word early) and the scheduler (a forced release that keeps its sample
array) made its proof fail. The scheduler's fault, put into a copy of the
unit, also made the eight-entry induction fail on the ownership rule.

The proofs leave out the following. The buffer proof follows requests to
the arrays but not read data back to the ports. It runs the merge engine with
free starts and clears and assumes that the engine's requests keep the
ownership rules, so the engine's own assertions are checked only in
simulation. The formatter proof checks
framing and status fields, not the descrambled data or the CRC value. The
FIFO is proved at depth 4 and width 8 only. The scheduler's release for an
LLR array was not reached by the cover task within 19 cycles and 9 minutes,
so it has no cover point there; the scheduler bench exercises it.

Netlist runs
============

The block netlist of ``make synth-flw_top`` runs in the four-state simulator
with the ASAP7 cell models and the RAM macros' models, without timing, as
listed below. A shell of the block's name stands in for the netlist under the
testbench and gives the unit ports and registers that the testbench reads by
hierarchical name as unknown values, so only tests that read none of them can
pass on the netlist. The figures are from the 1,256,970-cell netlist of the
RTL at commit 392246b. The times include the build of the simulation. Neither
run is part of CI, and the unit netlists were not simulated.

.. list-table:: Netlist runs
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - Run
     - Result
   * - ``make gls``
     - ``top_readback``, seed 1, on the block netlist
     - Passed, 551 s
   * - ``make xsim-netlist``
     - From unknown state with every input low, reset held four cycles, then
       200 idle cycles. The outputs of the interface's table of outputs in
       reset are checked against their values from the cycle after the first
       reset edge, and the control outputs must stay known and the VGA and
       CTLE codes at their reset values after reset.
     - Passed, 11 s on the netlist of commit fd8fbf5 and 3 s in a repeat on
       this one. The write bus data, the write status tag and code and
       the read stream's data, ``TLAST`` and ``TUSER`` stay unknown after
       reset while their valids are low.

Special cases and their tests
=============================

The table below lists each row of the interface specification's table of
errors and special cases, and each rule there or in the register section
that settles requests meeting on one resource, with the top-level tests that
check its outcome. It was drawn up by reading the tests, and a rule with no
test is listed under Not yet covered.

.. list-table:: Special cases and the tests that check them
   :header-rows: 1
   :widths: 45 55

   * - Case or rule
     - Tests
   * - SM1 corrupted or missed
     - ``top_case_sync``, ``top_case_status``
   * - Both marks missed
     - ``top_case_sync``, ``top_case_status``, ``top_case_gate``
   * - TA pop mid-sector
     - ``top_case_ta``, ``top_case_ta_negative``, ``top_case_status``,
       ``top_adapt_ta``, ``top_frontend_ta``
   * - Servo wedge inside a sector
     - ``top_case_split``, ``top_servo``, ``top_servo_plus``,
       ``top_servo_minus``, ``top_case_status``
   * - Read gate dropped with sectors in process
     - ``top_case_gate``
   * - Read gate dropped inside a data field, a new sector announced before
       a continuation, and a continuation without its resync mark
     - ``top_case_gate``, ``top_case_status``, ``top_case_restart``,
       ``top_case_resync``, ``top_frontend_left_split``
   * - No sample array free at data start
     - ``top_case_pressure``
   * - Sample array needed while all three are busy
     - ``top_forced``, ``top_forced_finish``, ``top_case_pressure``,
       ``top_stall``
   * - Sample array needed while the sector to release waits for an LLR
       array
     - ``top_llr_release``
   * - Bank switch requested mid-sector
     - ``top_case_bank``, ``top_adapt_bank``
   * - Write input runs dry inside a sector
     - ``top_wr_framing``, ``top_wr_causes``
   * - Write packet short, long or with a wrong tag
     - ``top_wr_framing``
   * - Sequence queue full when a sector is announced
     - ``top_stall``, ``top_case_stats``
   * - Reset in mid-operation
     - ``top_wr_reset``, ``top_case_reset``, ``top_case_reset_ports``,
       ``top_frontend_reset``
   * - Postamble one bit early or late, or missing
     - ``top_case_slip``
   * - Interpolator count differs from the phase advance (range error, zone
       change ahead of the gate)
     - ``top_case_range``, ``top_case_zone``, ``top_frontend_range``
   * - Several write status causes on one sector
     - ``top_wr_causes``
   * - Packet of a sector that ran dry before its first beat, and only the
       latest such tag kept
     - ``top_wr_causes``
   * - Write continuation with another tag or with no sector in progress
     - ``top_wr_split``, ``top_wr_framing``
   * - Gate high when reset ends, and ports used at edge E
     - ``top_wr_reset``, ``top_case_reset``, ``top_case_reset_ports``
   * - Status bit set by hardware in the cycle that software clears it
     - ``top_case_meet``
   * - Counters cleared around the event of a delivered packet, and the
       first read that includes it
     - ``top_case_meet``
   * - Unlisted address and write to a read-only register
     - ``top_case_meet``
   * - Lost sector around the access phase of a ``STAT_CLEAR`` write, and
       the first read that includes it
     - ``top_case_lost_clear``
   * - Shadow register written in the cycle in which its bank is copied
     - ``top_case_shadow_copy``
   * - Sector announced in the cycle of a bank boundary
     - ``top_case_bank_announce``
   * - Predictor training events in one cycle: a bank switch, a write of
       ``EN`` or of ``BANK_SWITCH`` and an APB read of ``PRED_ACTIVE`` at the
       boundary of a write-back
     - ``top_train_enable``, ``top_train_bank``, ``top_train_read``
   * - A sector finished with zero syndrome under the pressure condition, by
       force or after its last pass
     - ``top_train_skip``
   * - Reset during a training pass or with a write-back due
     - ``top_train_reset``
   * - Averaged read that fails a check of the merge
     - ``top_avg_reasons``
   * - Averaging events: ``EN`` and ``CLEAR`` in each phase of an averaged
       read, a bank switch between reads and at a merge start, a gate
       dropped, a wedge, a forced release after a merge, a reset during a
       merge and an ``AVG_STATUS`` read at a change
     - ``top_avg_ctrl``, ``top_avg_phases``, ``top_avg_reasons``,
       ``top_avg_bank_merge``, ``top_avg_reset``, ``top_avg_next``,
       ``top_avg_release_edge``, ``top_avg_split_slip``,
       ``top_avg_status_edge``
   * - Session opened while sectors are in process, and outcome
       ``ITR_ERROR``
     - ``top_avg_behind``, ``top_avg_itr``

Not yet covered
===============

The following part of the end-to-end plan has no test yet: the report of
SRAM bits. ``IRQ.ITR`` is raised by the range error of ``top_case_range`` at
-2%, where it fires in every sector of seeds 1 and 2, at +2%, where it fires
in some sectors only, and by the zone change of ``top_case_zone``. No
stimulus at the ports makes the interpolator count differ from the phase
advance in a correct design. ``top_forced_finish``
checks from the status words that no detector pass is running when a sector
is finished by force.

A reset of exactly one edge from the power-up state is not reached at the top
level, because the bench's first reset lasts three to eight edges.
``top_port_short_reset`` starts its resets of one edge from states that the
bench has set, also with a frequency word below the supported range at the
reset edge, and none of them takes the phase of timing recovery out of its
range, so that test does not show the phase table formed from the state
before reset. ``top_port_fall_margin`` neither asks for nor rules out
``cycle_slip`` on its three sectors whose last gate falls inside the
postamble, because the postamble can then be checked or not (interface
section, Read gate and descriptor).
A new sector acquired as a continuation after a search without a mark often
still locks, so the two rounds of ``top_port_left_split`` with an erased first
fragment catch that fault on some seeds only (one of the two on seed 2). Its
rounds with a zone change catch it every time.

A discarded packet long enough that the announced sector runs dry before its
own packet arrives is not tested, because the interface section leaves open
whether that sector's packet is then discarded or written into it.
``top_stall`` checks its forced and ``lost_before`` packets for the flag of
their case only, while ``top_case_pressure`` checks the whole status word of
its overrun and forced packets. The values of
``o_vga_code`` and ``o_ctle_code`` in reset are checked only by
``top_case_reset_ports``, not among the checks of every test. The pops of
``top_case_ta_preamble`` clip the ADC, so the popped sectors mostly fail, and
no test shows whether a flagged pop over a preamble that leaves the marks
readable still lets its sector decode. The plant reads an erased stretch of
track as a constant level, which the offset loop ignores while the gate is
low (front-end section, Freeze). ``top_case_reset_ports`` still starts the
head again ahead of the sectors written after its resets.

The training tests do not place a newer sector's capture into the last free
sample array inside a training pass, so the stop of a pass by pressure is not
checked at the top level, nor a training pass that ends in a boundary cycle,
whose end no port shows. The load of the working set at reset cannot be told
at the ports from the load that the first write of ``EN`` makes after it.

Outcome ``LAST_PASS`` has no averaging test, because the scheduler section
shows that it cannot arise while the accumulator is held, and none of the
averaging tests accepts it, since each requires the outcome it expects. A merge
cannot end in the cycle before the release row while the session rule holds,
because the release row lies at least a detector pass (2,420 cycles) past the
last-pass row, a merge takes 2,311 cycles, and it starts before the next
sector's data field. ``top_avg_release_edge`` brings the end to 156 cycles
before the release row with seed 1 and 160 with seed 2. ``top_avg_itr`` reaches
``ITR_ERROR`` by speeding the head up past the loop's range, which the
interface section neither allows nor forbids in the data field. The packet of a merged read that fails is
checked for its status fields and span only, because the bench has no decode of
the model's average. The session test reads two sectors rather than eight to
keep its time in CI short.