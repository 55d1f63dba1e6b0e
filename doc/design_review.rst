..
   ===========================================================================
   design_review.rst : review findings against the plan
   ===========================================================================

#############
Design review
#############

.. sectnum::

Findings
========

Before design work the plan was read against the requirements alone, and
concrete cases were worked through it step by step. Each finding below came
with such a failing case, and each was fixed in the plan before the RTL was
written.
The fifth column names the test or run that covers the case, and the last
gives its result at release 1.0, from the release's run of ``make test`` and
from the runs it names.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 30 8 26 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result at release 1.0
   * - 1
     - Back-to-back sectors at 2.8 Gb/s need 16,448 cycles from arrival to
       the end of delivery, but a slot must be free after 15,888, so every
       average sector was finished by force.
     - High
     - Sample and LLR arrays are owned separately, so delivery does not hold
       the samples. Processing gets a 10,622-cycle window.
     - ``sched_random`` (300 sectors with stand-in engines, separate
       ownership); ``top_load`` (20 back-to-back sectors at 2.8 Gb/s) and
       ``make load-long`` (200 sectors), which report passes, iterations,
       forced finishes and decoder occupancy
     - All pass in ``make test``. ``make load-long`` at 5.06 dB: 200 sectors
       corrected, none forced, 1.00 passes and 4.55 iterations a sector,
       decoder occupancy 35.9%
   * - 2
     - The output pass needs three layers' check state per column while only
       two read copies existed, so it took 211 to 290 cycles, or a third copy
       broke the SRAM budget.
     - High
     - Layers in three groups (A B C A B C B A C A B C) with at most one
       circulant of a column per group, and three 1R1W banks.
     - ``code-check`` (group rule); ``ldpc_decode`` and ``model_ldpc``
       (output pass at one column per cycle, bit-exact)
     - All pass in ``make test``; H has rank 3,072 and the group rule holds
   * - 3
     - On a later pass engine 1 overwrites the first window of its segment long
       before engine 0's last warm-up reads it as a-priori.
     - Medium
     - Each engine copies the next segment's first-window a-priori at pass
       start.
     - ``det_unit`` and ``model_det``, later passes at all seven segment
       boundaries, bit-exact against the C model
     - Both pass, bit-exact at every segment boundary
   * - 4
     - A host stall mid-sector, resumed after the next write gate, made the
       next sector from two packets' halves with a valid CRC, so wrong data
       would read back clean.
     - Critical
     - One packet per sector, tag and ``TLAST`` checked, late beats discarded
       to ``TLAST``, a gate high at reset release ignored until it falls.
     - ``wr_unit`` (underrun, short, long, wrong tag, reset mid-packet, each
       followed by good sectors); ``top_case_reset_ports`` (a write gate held
       across the end of a reset writes nothing, and the beat offered in
       reset starts the next announced sector's packet); ``top_case_restart``
       (a sector restarted with ``i_frag_cont`` low ends the split sector in
       progress with ``GATE_DROP``)
     - All three pass
   * - 5
     - Convergence seen at the end of layer 11 while layer 0 of the next
       iteration had already written new edge signs, so the output pass mixed
       new signs with old state.
     - High
     - The decoder stops only at a layer boundary.
     - ``ldpc_decode`` and ``ldpc_control``, convergence on layer 11
     - Both pass
   * - 6
     - A thermal-asperity pop trained gain, timing and adaptation on saturated
       samples and the erasure started late.
     - Medium-high
     - Loops hold during the flag and a guard while the low-passed input is
       subtracted feed-forward, equalizer adaptation stays frozen until 64
       cycles after the hold and over the erasure span, the span is widened
       both ways, and the postamble check flags a slip.
     - ``sync_ta`` (span widening), ``sync_slip`` (postamble one bit late),
       ``eq_lms`` (hold and erased marks against the model); ``top_case_ta``
       through the plant (pop mid-sector: flag, span over the pop, VGA and
       timing held, sector decoded; one inserted bit gives ``cycle_slip``),
       ``fe_directed`` (pops of either sign: one flag, lane mean removed,
       loops and VGA code held, flag down only below the release level);
       ``top_adapt_ta`` (no coefficient written from a decision under the
       hold or its 64-edge tail, through the plant with adaptation on);
       ``top_case_ta_negative`` (the pop of ``top_case_ta`` with negative
       sign); ``top_case_ta_preamble`` (a pop ahead of a preamble, with no
       gain loaded and the VGA code unchanged until the flag ends, and a pop
       inside a preamble, each with one flag and a span from data bit 0);
       ``top_case_slip`` (postamble one bit early after a deleted bit,
       inverted, one bit late with the data intact, and cut by the gate,
       each flagged ``cycle_slip``)
     - All pass; the popped sectors of ``top_case_ta_preamble`` usually fail,
       as the known issues say
   * - 7
     - Feedback acquisition cannot lock within an 18-cycle preamble at the top
       zone.
     - High
     - Feed-forward gain and timing acquisition from the preamble.
     - ``itr_acquisition`` at both zone extremes, both offset signs and on a
       continuation's resync field (load at preamble bits 101 to 106 and at
       resync field bits 54 to 61, data field RMS error 0.4% to 1.1% of a
       bit); ``top_readback`` seeds 1 to 7
       through the plant at 17.8 dB, every sector held lock;
       ``top_readback_operating`` seeds 1 to 3 at the operating SNR, every
       sector with the right LBA corrected
     - All pass; loads at preamble bits 101 to 106 and resync bits 54 and 61,
       data field RMS 0.4% to 0.8% of a bit (``make seeds-itr_acquisition
       SEEDS="1 2 3 4"``); 12 of 12 sectors with the right LBA corrected at
       5.06 dB
   * - 8
     - A forced release stopping a second pass halfway delivers raw detector
       decisions.
     - Low
     - A last-pass row stops new passes on the release candidate. A pass
       that is still stopped, because the release row lies less than one pass
       beyond the last-pass row, ends in a failed status-only packet, so a
       forced sector delivered with data carries its last decoder decisions.
     - ``sched_forced`` and ``sched_release_wait`` (every release checked
       against the engines' starts and acknowledgements, one iteration for a
       sector waiting for the decoder); ``top_forced`` (a burst of hard
       sectors among back-to-back sectors, forced sectors flagged and
       counted, the others undisturbed); ``top_forced_finish`` (sectors
       forced after decoder rounds show as many passes as rounds, so no pass
       ran at their release). The payload of a forced sector is not compared
       with the C model at the top level
     - All pass
   * - 9
     - A two-level four-way compare tree in the radix-4 ACS misses 2.5 ns.
     - Medium
     - Six parallel comparisons and a one-hot select.
     - ``make synth-flw_det``: met with 131 ps to spare by the synthesis
       estimate, the four worst paths in the branch metrics
     - ``make synth-flw_det``: met with 131 ps to spare; ``make
       synth-flw_top``: 129 ps, the latest path in the timing acquisition
   * - 10
     - Output stream stalled across many sectors overflows the sequence
       queue.
     - Medium
     - Eight-entry queue, lost-sector counter and interrupt.
     - ``sched_stall`` (output stalled across more than eight sectors);
       ``top_stall`` (output stalled over 11 announced sectors: three lost
       with ``CNT_LOST`` and ``IRQ.LOST``, the queued ones delivered once and
       in order after the stall); ``top_case_stats`` (nine sectors
       announced with the output stalled)
     - All three pass
   * - 11
     - A forced detector stop hands its array over while window writes are
       still queued.
     - Medium
     - Arrays are returned only after the last access, and owners change only
       after that acknowledgement.
     - ownership assertions in ``flw_buf`` and ``flw_sched`` under every
       ``sched_*`` test; ``make formal``: the buffer routes every access to
       the slot its unit owned, and the scheduler changes an owner only at an
       acknowledgement (both unbounded)
     - No ownership assertion fired in any run; all eight proofs of ``make
       formal`` pass, the scheduler's at 4 and at 8 entries

Second review
=============

A second reading of the plan found the cases below.

.. list-table:: Second-review cases
   :header-rows: 1
   :widths: 4 30 8 26 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result at release 1.0
   * - 12
     - Back-to-back writes: the host sends the next packet at once after the
       previous one, before its write gate rises, and the plan discarded it as
       unannounced, so the sector was written as zeros.
     - High
     - The first beat of a packet waits under backpressure until a sector is
       announced, and only then is its tag compared.
     - ``wr_unit`` back-to-back case with packets ahead of their gates
     - Passes
   * - 13
     - A sector forced out while waiting for its first detector pass owns no
       LLR array, yet it would be delivered as a data packet.
     - High
     - It is delivered as a failed status-only packet, and any LLR array it
       holds is freed.
     - ``sched_forced`` and ``sched_release_wait``; ``top_case_pressure``
       through the plant (passes, seed 1)
     - All pass
   * - 14
     - Each decoder round starts cold, and a later detector pass writes zeros
       over an erasure span, so the progress of earlier rounds is lost.
     - Medium
     - Later passes write the detector extrinsic plus a scaled copy of the
       stored decoder extrinsic, inside erasure spans too.
     - ``det_unit`` later pass; the scale (reset 1/8) gave the fewest
       failures of the float model at its 1e-2 point in ``make errate-kdec``
     - ``det_unit`` passes; ``make errate-kdec`` was not run again at this
       release
   * - 15
     - A four-tap cubic interpolator has a gain of 0.29 at half the bit rate
       at the top zone, varying from bit to bit, and a floating-point
       reference with the same interpolator hides the loss.
     - Medium
     - A Farrow interpolator of more taps, optimized up to 0.44 of the sample
       rate.
     - ``itr_interp_band`` (0.270 at 0.4375 of the sample rate against 0.71
       for the four-tap cubic); ``make errate`` compares the fixed-point model
       through the front end with a float model on ideal bit-centre samples,
       and the gap there is set by timing slips, not yet by the interpolator
     - ``itr_interp_band`` passes at 0.044 to 0.048 at 0.4375 of the sample
       rate (seeds 1 to 4); the previous interpolator cost 0.05 dB in zone 7 in
       ``make errate-budget``, and the fixed point is 1.85 dB from the float
       model in zone 7 (``make errate``), set by the analog front end and slips

Detector window store
=====================

The detector's window store was later rebuilt as stacks read at fixed places.
Its section of the specification was read against the requirements alone,
without the RTL, and the pass was worked through cycle by cycle at its
start, at the seams between windows, at its end, under a stop and after a
reset. The pass length of 2,420 cycles, the request slots of each period, the
store sizes and the metric widths were recomputed and hold. The two cases
below are faults of the section's timing at the seam between windows.

.. list-table:: Window-store cases
   :header-rows: 1
   :widths: 4 30 8 26 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result at release 1.0
   * - 16
     - The backward recursion over window w takes pair 31 in the cycle that
       the backward-stack entry of pair 0 of window w + 1 is pushed. The
       forward recursion reads that pair in cycle 28 of period w and pushes
       it two cycles later, in cycle 30. With reads four cycles ahead of the
       steps, the backward steps fall in cycles 2 to 33 of period w + 1
       rather than in the periods of the pass timing, and the last step over
       window 71 falls in cycle 1 of period 73. With the steps in cycles 0 to
       31, pair 31 would be read in cycle 28 of period w, before either of
       the two entries it needs is pushed.
     - Low (specification)
     - The section now gives the two-cycle lag of the backward recursion,
       with its steps over window w from cycle 2 of period w + 1 to cycle 1
       of period w + 2, and the output of window 71 in cycle 6 of period 73,
       held in cycle 7 and written in cycle 9 + e (detector, sections 1.2
       and 3.3). The RTL already ran so and is unchanged.
     - ``det_unit`` pass length of 2,420 cycles and field comparison of
       every window (seeds 1 to 3)
     - Passes
   * - 17
     - The backward recursion over window 71 takes the samples of its pair 31
       (bits 4,608e + 4,606 and 4,607) from the backward-stack entry of pair
       0 of window 72, which is pushed only when the forward recursion reads
       that pair. The forward recursion ends with window 71 (periods -1 to
       71), so as written that entry is never pushed, and the last two bits
       of every segment are detected from samples left in the stack.
     - Low (specification)
     - The premise does not hold for the RTL, and the section now says why.
       The backward stack is pushed in every cycle from the register of the
       samples of the pair read before, which only a forward read changes.
       After the last forward read (pair 31 of window 71) the push in cycle
       30 of period 71 therefore carries the samples of that pair, and no
       read of window 72 is needed (detector, section 1.2). The RTL is
       unchanged.
     - ``det_unit``, which compares every field, the last two bits of every
       segment included, with a model written from the arithmetic section
       (seeds 1 to 3)
     - Passes

Release for an LLR array
========================

The scheduler later gained a second forced release, which takes the oldest
sector in its last decoder round when the release candidate waits for an LLR
array for its first pass. Its sections (scheduler, sections 3 to 5, and the
sequencing, forced release and error table of the interface) were read
against the requirements alone, without the RTL or the tests, and the rule
was worked through the section's own case and the variants below. The return
time of the LLR array was recomputed from the decoder and formatter timing.
No fault was found where the oldest sector's round is acknowledged in the
cycle of its release, where a stopped pass frees an LLR array, or with a full
queue, a reset, a servo wedge, two hard sectors in a row with equal limits,
or limits of 0. A read gate that falls, or an output stream that stalls,
after such a release can leave the release without use, because the array
then comes back too late or is not needed. The rule cannot foresee either,
so these are not listed as faults. The cases below are faults.

.. list-table:: Release cases
   :header-rows: 1
   :widths: 4 30 8 26 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result at release 1.0
   * - 18
     - The budget for the return of the LLR array left out the decoder's
       output pass (about 160 cycles after the last layer) and the
       formatter's start (an unstalled packet is acknowledged 1,062 cycles
       after its start). The array is free 1,230 to 1,650 cycles after the
       release, 34 to 45 rows at 2.8 Gb/s, not 1,100 to 1,600 cycles (30 to
       44 rows). In the section's own case sector 3 starts its pass at about
       27,790 (row 34), not 27,640 (row 30).
     - Low (specification)
     - The figures are corrected (scheduler, section 5.2). They stay below
       the reset last-pass row of 58.
     - ``sched_llr_release_timed`` (stand-ins at the timing of the section's
       case, seeds 1 to 3) measures 24 such releases, all in a round, at row
       1. The array is free 1,240 to 1,274 cycles (33 to 34 rows) after
       the release, and the candidate starts its pass 2 cycles later, at row
       34 or 35, below the last-pass row of 58
       (``make test-sched_llr_release_timed``). A release in ``WAIT_LDPC``,
       the upper end of 1,650 cycles, is not reached at this timing. Every
       ``sched_llr_release*`` test fails when a candidate whose output stream
       was not held does not start its pass before the last-pass row. In
       ``sched_llr_release``, with a row every 3 cycles, the passes start at
       rows 16 to 43 against 80 (``make test-sched_llr_release``)
     - ``sched_llr_release_timed`` passes: array free 1,240 to 1,274 cycles
       after the release, the candidate's pass at row 34 or 35
   * - 19
     - The rule stays due until the last-pass row, whatever time is left for
       the array to come back. In the section's own case (2.8 Gb/s back to
       back, ``passes`` 1, ``round_iters`` 60, ``total_iters`` 60), take a
       last-pass row of 30 and a release row of 140, and let sector 0
       converge in iteration 50. Sector 0 is stopped at 26,554 and its array
       is free at about row 34, past row 30, so sector 3 starts no pass, the
       array goes to sector 4, and sector 3 is released at row 140 as a
       failed status-only packet. Without the rule sector 0 is corrected at
       about 29,000 and sector 3 fails in the same way. The reset last-pass
       row with a release row of 20 gives the same result, with sector 3
       released at row 20. The rule turns a correctable sector into a failed
       one and saves none.
     - Medium
     - Fixed. The rule is due only while the rows are at least 47 below
       both the last-pass row and the release row, the return time at
       2.8 Gb/s with one row for a release taken late in its row (scheduler,
       section 5.2). In slower zones the rule ends up to about 20 rows earlier
       than needed. With a last-pass row of 30, or a release row of 20, it is
       never due.
     - ``sched_llr_release_late`` (last-pass row 30, no such release allowed)
       and the row check of every such release in the unit bench, which fails
       on the rule before the fix. A release row of 20 is not run
     - Passes
   * - 20
     - The rule takes an oldest sector in ``WAIT_LDPC`` whose single round
       cannot start, because the decoder runs a younger sector's last round.
       Sector 0 takes limits of 2 passes, 10 round and 20 total iterations,
       a bank switch gives the later sectors 1 pass and 60 iterations,
       sector 1 never converges, and the others converge in 3 iterations
       (2.8 Gb/s back to back, reset rows, cycles as in the section's case).
       Sector 0 has its first round from 7,714 to 12,034, sector 1's only
       pass ends at 13,019 and its round of up to 60 iterations starts, and
       sector 0's second pass ends at 15,439, freeing its sample array.
       Sector 2's pass takes the third LLR array, and sector 3 waits for one
       from 21,209. At 26,554 (capture of sector 5) sector 0 is released in
       ``WAIT_LDPC``, but its one iteration waits until sector 1's round ends
       at 38,939, so sector 3 is still released at row 140 (31,673). Sector 0,
       which would have converged in its second round, fails with
       ``forced``, and sector 1 keeps the decoder. If the decoder goes idle
       in the release cycle, the pick that skips sector 0 can start a younger
       waiting sector's full round ahead of its single iteration.
     - Medium
     - Fixed. The rule takes the oldest sector in ``LDPC``, or in
       ``WAIT_LDPC`` only while the decoder is idle, and starts no decoder
       round in the cycle of the release, so its single iteration is the next
       round (scheduler, section 5.2). Worked through, the case above no
       longer releases sector 0, and sector 3 is still released at row 140, as without the
       rule. The assertion ``a_llr_release_decoder_idle`` of flw_sched holds
       the rule.
     - ``sched_llr_release_bank`` (every sixth sector 2 passes, 10 and 20
       iterations, the next one never converging), which requires the round
       of an oldest sector released in ``WAIT_LDPC`` to start within four
       cycles. It fails on all three seeds before the fix
     - Passes
   * - 21
     - With a release row of 0 both releases fall due in the first cycle of
       the capture. The interface said that the oldest sector is released
       instead of the candidate, and the scheduler section that the
       candidate's release is taken first, so sectors 0 and 3 of the
       section's case had two different outcomes.
     - Low (specification)
     - Both sections now say that only the candidate is released then, and
       that a release of the oldest sector does not hold back the release at
       the release row (interface, Forced release, and scheduler,
       section 5.2). flw_sched does so: the rule is not due while the
       candidate's release is, and the oldest sector it takes holds no sample
       array, so it is never the candidate whose release at the release row
       it could mark as taken. Since the release of the oldest sector
       needs the rows written to lie at least the return time below the
       release row, the two releases can no longer meet at all, and the
       interface says so.
     - ``sched_llr_release_row0`` (release row 0, no release for an LLR array
       allowed) and ``sched_llr_release_stall``, which holds the output
       stream for 600 cycles after every release for an LLR array. On seeds
       1 to 3 it makes 51 such releases at row 1, and 46 of the
       candidates are released at row 140 and delivered forced without data.
       The other 5 captures end before the release row
       (``make test-sched_llr_release_stall``). The bench fails when a
       candidate reaches the release row after such a release and is not
       released there
     - ``sched_llr_release_row0`` and ``sched_llr_release_stall`` pass

Changes after release 1.0
=========================

The short timing-error path, the training of the noise predictors on decoded
sectors and the floating-point reference of the error-rate target were read
against the requirements and the plan alone before they were built. Each case
below came with a failing case and was fixed in the plan. The reading also
counted the new timing path at about 10 register stages, or 12 if the
pre-filter sum, the slicer and the loop filter each need a stage, so the
12-cycle limit leaves no margin, and a noise-free loop model moved the start
of slips only from about 0.10% to 0.15 to 0.22% of frequency error with the
shorter delay alone.

.. list-table:: Cases of the changes after release 1.0
   :header-rows: 1
   :widths: 4 30 8 26 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - 22
     - Predictors trained on the equalizer slicer's tentative decisions. At
       the 1e-2 point the slicer errs on 2 to 5% of bits, and each error
       shifts the ideal value of the next three samples. With equal noise on
       every pattern the trained variances came out 4 to 43% high and the
       taps up to about ten register steps off.
     - High
     - The detector trains only on sectors whose decoder round ended with
       zero syndrome, in a training pass that reads their samples and decoded
       bits before the sample array is freed. flw_sched gives the pass only
       while the detector is idle, nothing waits for it and no pressure holds
       (detector, Predictor training, and scheduler, Training pass).
     - ``top_train_converge`` (training from reset predictors on jittered
       media against the bench's least-squares fit of the same samples);
       ``top_train_skip`` (failed, forced and pressured sectors);
       ``make errate-train``
     - ``top_train_converge`` passes on seeds 1 and 2 with the taps kept in
       2^-18 and the variance in 2^-19 units. ``top_train_skip`` and
       ``top_train_stop`` pass. ``make errate-train`` gives 0.07 dB in
       zone 7 on AWGN and 0.23 dB on the jitter plant (interval open),
       and nothing in zone 0, where slips set both crossings.
   * - 23
     - The floating-point reference shares acquisition and the loop with the
       fixed-point build, so the tails of the refined frequency error make
       both slip on the same sectors, and a slip floor of 2% to 5e-4 of
       sectors would still pass within 0.3 dB.
     - High
     - Slips are checked on their own and bindingly, with no slip allowed
       in 1,000 sectors at each zone extreme and offset sign at the operating
       SNR. The bit-centre floating-point model and the fixed point with
       known timing stay reported, and the fixed point is also run with
       adaptation live.
     - ``make model-rfe-slip RFE_SLIP_TRACKS=200`` at the operating SNR and at
       5.9 dB; ``make errate-known``; ``make errate-live``
     - Missed: at 4.87 dB zone 7 slipped 1 of 1,000 sectors at each offset
       sign, zone 0 none, and at 5.9 dB none of 4,000 slipped. 0.5 and
       1.0 dB above each zone's point every failure is a slip (12 and 5
       of 3,000 in zone 0, 2 and 1 in zone 7). Known timing crosses at
       4.28 dB (zone 7) and 2.93 dB (zone 0), the loop at 4.37 dB and
       3.05 dB. With adaptation live the fixed point does not reach 1e-2
       from 4.0 to 4.3 dB (release 1.0's loop).
   * - 24
     - A floating-point build that replays the fixed build's ADC codes steps
       a VGA code that its own samples never got, where the two gain
       measurements fall on either side of a code boundary, and stays one
       step off for the sector.
     - Medium
     - The floating-point build runs closed loop on its own instance of the
       plant, with the same data, noise, phase and offset draws.
     - ``make errate``, which runs both builds from the same seeds, each on
       its own plant (plant description, Error-rate target)
     - Both builds run from the same seeds, each on its own plant. On the short
       timing-error path the zone 7 gap is 0.20 dB at the calibrated
       settings and 0.16 dB at the reset settings, and in zone 0 the
       floating-point chain crosses 0.36 dB above the fixed point, both
       on slips (256-tap sinc). With the 448-tap sinc the chain crosses at
       3.67 dB in zone 7 and 3.52 dB in zone 0 (1,000 sectors a point,
       intervals open), a gap of 0.20 dB in zone 7 and -0.32 dB in zone 0
       to the fixed point's 3,000-sector line, and 0.21 and -0.10 dB to the
       fixed point of the same run (``make errate-budget`` stages 10 and
       11, plant description, Error-rate target).
   * - 25
     - A tap step along the prediction error times the noise sample. Under
       F = 64 y(t) + P1 y(t-1) + P2 y(t-2) the gradient is +e n, so that
       direction diverges, and P1 reaches its rail in about 290 updates of a
       pattern.
     - Medium
     - P <- P - mu e n, stated in the detector's convention (detector,
       Predictor training).
     - ``det_train`` (taps driven to both rails, every pass against the C
       model's trainer); ``top_train_converge``
     - ``det_train`` passes on seeds 1 to 3, and ``top_train_converge`` on
       seeds 1 and 2, with every pattern inside the fit's tolerance.
   * - 26
     - The trainer needs five products for one update, not one shared
       multiplier, its working set is about 740 flops before the pipeline, a
       pipelined update reads a pattern before the previous write of it has
       landed and loses updates, and a load from the active set needs the
       variance back from the scale.
     - Medium
     - Five small multipliers with the prediction on the rounded taps, about
       1,000 flops, forwarding between updates of one pattern, and a reverse
       table from scale to variance.
     - ``det_train`` (back-to-back updates of one pattern against the C
       model); ``make synth-flw_det_train``
     - ``det_train`` passes on seeds 1 to 3. The trainer is 1,075 um2 with
       1,486 registers, over the plan's about 1,000, and keeps 132 ps;
       its layout is routed clean and equivalent to its RTL.
   * - 27
     - The timing-recovery paragraph of the plan still said that the
       equalizer's slicer feeds the timing detector, while the new timing
       path has its own slicer.
     - Low (specification)
     - The equalizer's slicer feeds sync detection and adaptation only
       (equalizer, sections 1 and 9).
     - None needed; ``top_frontend_rows`` compares the short path with the C
       model at every edge
     - ``top_frontend_rows`` passes on seeds 1 and 2

The multi-read averaging addition was reviewed in the same way before its
design, by one reviewer who had only the requirements and the plan. Its
findings are below and continue the numbering above. The reviewer found the
approach sound and put the gain at about 1 to 2 dB after three or four reads
where media noise is a large share of the noise, with 3 dB the limit for two
reads on electronic noise alone.

.. list-table:: Cases of multi-read averaging
   :header-rows: 1
   :widths: 4 30 8 26 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - 28
     - A session opened while sectors stream, with no accumulator yet. The
       previous sector is hard in slot C, the averaged read fills slot A and
       slot B is free, so forced release never acts. The read passes its
       postamble check about 28 cycles before the next sector's data field
       and takes slot B as its accumulator, and that sector finds no sample
       array and is an overrun.
     - High
     - The session takes the accumulator in the first cycle after ``EN`` with
       no sector in process and holds it until the session ends. Forced
       release then counts only the two other slots, and an averaged read
       announced before the accumulator is held is read as a single read
       with outcome ``NO_ACC`` (scheduler, Multi-read averaging).
     - ``top_avg_reasons`` (a session opened while sectors stream); ``sched_avg_random``; ``make formal-sched formal-sched8``
     - ``top_avg_reasons`` passes on seed 1 with the early read posted ``NO_ACC`` and every sector delivered once and in order; the scheduler tests and both proofs pass with the accumulator. A session opened behind a hard sector was not made at the top level.
   * - 29
     - With the accumulator held, a sector read right behind an averaged
       read leaves it 5,326 cycles to the next data field, and the merge, one
       pass, one iteration and the output pass leave about 21. The read
       reaches the release row with no decoder round.
     - High
     - The merge is scheduled like a detector pass, never started past the
       last-pass row and never stopped, and is no longer than one pass, so
       the release rows hold. A read released before its first round is
       delivered as a failed status-only packet with its samples kept in the
       sum.
     - ``top_avg_next`` (an averaged read followed by a normal read in the same gate); assertion that no merge runs at the release row
     - ``top_avg_next`` passes on seed 1: the averaged read was delivered as a failed status-only packet with ``forced``, outcome ``MERGED``. A merge ending in the cycle before the release row was not made, and the assertion runs in simulation only.
   * - 30
     - With single-port arrays and no write mask, one row buffer costs a read,
       the latency, 16 lane cycles, the pipeline and a write, about 22 cycles
       a row or 3,100 a merge, longer than a detector pass, and two row
       buffers of 8,704 flops break the area aim.
     - High
     - The merge turns a row round in 16 cycles on average (buffer, Merge
       engine), and the area aim is 5,000 um2.
     - ``buf_merge`` (cycles per row and per pass against the C model);
       ``make synth-flw_buf_merge``
     - ``buf_merge`` passes on seeds 1 to 3 with 2,311 cycles a pass and a row written every 16 cycles. The engine is 3,422 um2 with 127 ps to spare.
   * - 31
     - A split sector slips one bit in its first fragment and the resync
       mark realigns the count, so the postamble is on time and the read is
       merged with rows one bit off, which every later average carries.
     - Medium-high
     - flw_sync flags a cycle slip when a resync mark is found off its
       expected bit, and the merge adds a row with a nonzero count only if
       no more of its signs than ``SIGN_LIMIT`` disagree with the sum.
     - ``top_avg_split_slip`` (a bit deleted in a first fragment); ``top_gate_resync_slip``; ``buf_merge`` (rows shifted by one position rejected)
     - The resync-mark flag was not built: the resync mark restarts the data count, and its expected bit is known only from the continuation's gate, which the interface places within 4 bits, so ``top_gate_resync_slip`` is a known failure. The sign check rejected 59 rows of the slipped read in ``top_avg_split_slip`` and shifted rows in ``buf_merge``, so no shifted row entered the sum.
   * - 32
     - Firmware steps through banks between revolutions, so reads under two
       targets are summed while the detector uses the second. Live LMS
       adaptation does the same on a smaller scale.
     - Medium
     - Adaptation is held while an averaged read is captured, and a read
       under another equalizer or target set than the session's first merged
       read is not merged (outcome ``EQ_SET``).
     - ``top_avg_reasons`` (a target bank switch between averaged reads); ``eq_lms`` (held sector against the C model)
     - ``top_avg_reasons`` passes on seed 1 with two reads posted ``EQ_SET`` after the switch and a new record after ``CLEAR``; ``eq_lms`` passes with a held sector equal to the C model.
