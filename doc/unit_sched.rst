==============================
Scheduler (flw_sched)
==============================

1. Design
=========

flw_sched keeps the sector sequence, an in-order queue of eight entries with
one entry for every sector that the read gate announces. It owns the owner
table of flw_buf and is the only unit that changes it. It starts detector
passes, decoder rounds and deliveries, and it assembles the status of every
sector except ``crc_ok`` and ``result``, which flw_fmt sets.

A sector with a data field alternates detector passes and decoder rounds
(global iterations). It is finished when a round ends with zero syndrome or
when it reaches a limit of its snapshot. The detector and the decoder each
serve the oldest sector that is ready for them, so two sectors can be in
process at once. Delivery follows the queue order exactly.

While a multi-read averaging session is open, flw_sched also holds the
accumulator (slot 2) for the session, decides for each averaged read whether
it is merged into the sum, and starts the merge pass of the merge engine in
flw_buf before the read's first detector pass (section 7).

While predictor training is enabled, a sector that the decoder finishes with
zero syndrome can be given one training pass on the detector before its
sample array is freed (section 6). The training pass reads the sector's
arrays and changes neither them nor the sector's status.

2. Ports
========

The ports are listed below.

====================== ===== ============================ ===========================================
Port                   Dir   Type                         Description
====================== ===== ============================ ===========================================
``i_clk``              in    logic                        clock
``i_rst_n``            in    logic                        synchronous reset, active low
``i_announce``         in    logic                        sector announced by flw_sync
``i_announce_tag``     in    [TAG_W-1:0]                  its tag
``i_announce_lba``     in    [LBA_W-1:0]                  its LBA
``i_event``            in    ``sync_event_t``             capture event of flw_sync
``i_filling``          in    logic                        flw_sync fills a sample array
``i_fill_rows``        in    [ROW_W-1:0]                  rows written to that array
``o_array_free``       out   logic                        a sample array is free
``o_queue_full``       out   logic                        the queue holds eight sectors
``i_pred_snap``        in    ``predictor_set_t``          predictors a sector announced now takes
``i_limit_snap``       in    ``limit_set_t``              limits a sector announced now takes
``i_last_pass_row``    in    [ROW_W-1:0]                  ``ZONE_CTRL`` last-pass row
``i_release_row``      in    [ROW_W-1:0]                  ``ZONE_CTRL`` release row
``i_train_en``         in    logic                        ``TRAIN_CTRL.EN``
``i_train_rows``       in    [ROW_W-1:0]                  ``TRAIN_CTRL.ROWS``, rows per training pass
``o_sample_owner``     out   ``sample_owner_e [SLOTS]``   owner table toward flw_buf
``o_llr_owner``        out   ``llr_owner_e [SLOTS]``      owner table toward flw_buf
``o_det_start``        out   logic                        start a pass, one cycle
``o_det_cmd``          out   ``det_cmd_t``                pass command
``o_det_stop``         out   logic                        stop the pass, one cycle
``i_det_done``         in    logic                        pass done, the acknowledgement
``o_ldpc_start``       out   logic                        start a round, one cycle
``o_ldpc_cmd``         out   ``ldpc_cmd_t``               round command
``o_ldpc_stop``        out   logic                        stop the round, one cycle
``i_ldpc_done``        in    logic                        round done, the acknowledgement
``i_ldpc_result``      in    ``ldpc_result_t``            result of the round
``o_fmt_start``        out   logic                        start a delivery, one cycle
``o_fmt_cmd``          out   ``fmt_cmd_t``                delivery command
``i_fmt_ready``        in    logic                        formatter idle
``i_fmt_done``         in    logic                        delivery done, the acknowledgement
``o_lost``             out   logic                        a sector was lost, one cycle
``o_forced``           out   logic                        a sector was finished by force, one cycle
``o_train_pass``       out   logic                        a training pass was started, one cycle
``o_train_skip``       out   logic                        a training candidate was skipped, one cycle
``o_queue_depth``      out   [3:0]                        sectors in the queue
``o_busy``             out   logic                        the queue is not empty
``i_avg_cfg``          in    ``avg_cfg_t``                ``AVG_CTRL`` and ``AVG_LBA``, ``clear`` one cycle
``o_avg_status``       out   ``avg_status_t``             ``AVG_STATUS`` fields and ``AVG_CTRL.CLEAR``
``o_avg_post``         out   logic                        outcome of an averaged read posted, one cycle
``o_merge_start``      out   logic                        start a merge pass, one cycle
``o_merge_cmd``        out   ``merge_cmd_t``              merge command
``o_merge_clear``      out   logic                        empty the per-row counts, one cycle
``i_merge_done``       in    logic                        merge pass done, the acknowledgement
``i_merge_result``     in    ``merge_result_t``           new erasure span and rows rejected
``o_avg_hold``         out   logic                        hold equalizer and target adaptation
``i_eq_changed``       in    logic                        the active equalizer or target set changed
====================== ===== ============================ ===========================================

All outputs are driven from flops except ``o_array_free`` and
``o_queue_full``, which are single comparisons of flops.

3. Sequence queue
=================

3.1 Entries
-----------

A sector announced while the queue holds fewer than eight entries is appended.
It takes the descriptor, ``i_pred_snap`` and ``i_limit_snap`` of the
announcement cycle. A sector announced while the queue is full is lost. The
cycle gives ``o_lost``, and the next sector appended carries ``lost_before``.
An entry leaves the queue in the cycle after its delivery is acknowledged.

Each entry passes through the states below. The capture events of flw_sync
refer to the oldest entry that is waiting for or in capture.

============== ===================================================================
State          Meaning
============== ===================================================================
``ANNOUNCED``  announced, data field not started
``CAPTURE``    owns a sample array that flw_sync fills
``WAIT_DET``   owns a sample array, waiting for the detector
``MERGE``      merge pass running on an averaged read
``DET``        detector pass running
``TRAIN``      training pass running
``WAIT_LDPC``  waiting for the decoder
``LDPC``       decoder round running
``DONE``       finished, waiting for older sectors and the formatter
``DELIVER``    formatter running
============== ===================================================================

``DATA_START`` moves the capture entry to ``CAPTURE`` and gives it the free
sample array of the lowest slot number. While the accumulator is held, slot 2
is never free, so sectors take slot 0 or 1. ``DATA_END`` copies the flags, the
erasure span and the target into the entry and moves it to ``WAIT_DET``.
``NO_DATA`` copies the flags, frees the sample array if one was taken, and
moves the entry to ``DONE`` as a status-only sector.

3.2 Arrays
----------

The sample array of a sector is owned by flw_sync during capture, by the
detector during a pass or a training pass, by the merge engine during a merge
pass and by flw_sched in between. It is
freed when the sector is finished, when a pass ends that used up the pass
limit, or by a forced release. A sector that is given a training pass keeps
it until the training pass ends. The LLR array is taken at the start of the
first pass (the free one of the lowest slot number), is owned by the detector
during a training pass, and is freed when the delivery is acknowledged, or
when a sector is finished by force before its first decoder round or during a
detector pass.

An owner changes only in the cycle after the acknowledgement of the unit that
held it (``i_det_done``, ``i_ldpc_done``, ``i_fmt_done`` or the capture event),
and the new owner is written in the same edge as the start pulse of its unit.

4. Global iterations
====================

4.1 Passes and rounds
---------------------

The detector takes the oldest sector in ``WAIT_DET`` that owns an LLR array
or can take a free one, and that is not held back by the last-pass row
(section 5). ``o_det_cmd.later`` is high when the sector has had a decoder
round. The decoder takes the oldest sector in ``WAIT_LDPC``. A start is given
only in a cycle in which the unit is idle (its previous acknowledgement has
been seen), and the pass or round is counted at its start.

The snapshot limits are ``P = max(passes, 1)``, ``R = max(round_iters, 1)``
and ``T = total_iters``. A round gets the iteration limit
``max(min(R, T - used), 1)``, where ``used`` is the number of decoder
iterations of the sector so far, and ``first_round`` is high in its first
round. After a round the sector adds the round's ``iterations`` to ``used``
(saturated at 127) and keeps ``syndrome_zero`` and ``changed`` of the round.

The sector is finished after a round when any of the following holds:

* ``syndrome_zero`` is set;
* the sector has had ``P`` passes;
* ``used`` is at least ``T``;
* the sector was released by force.

Otherwise it returns to ``WAIT_DET`` for the next pass.

4.2 Delivery
------------

The oldest entry is started on the formatter when it is ``DONE`` and
``i_fmt_ready`` is high. A sector with a data field hands its LLR array to the
formatter. A younger finished sector waits.

5. Forced release
=================

5.1 Sample arrays
-----------------

The release candidate is the oldest sector that owns a sample array and is not
in ``CAPTURE``. The pressure condition holds when no sample array is free and
``i_filling`` is high. While the accumulator is held, only the sample arrays
of slots 0 and 1 count, so the condition holds when both are owned. Under pressure the rows ``i_fill_rows`` act on the
candidate as follows:

* at or past ``i_last_pass_row`` the candidate starts no detector pass;
* at or past ``i_release_row`` the candidate is released once, as in the
  table below, and ``o_forced`` is given.

=============== ==========================================================================
Candidate state Release
=============== ==========================================================================
``WAIT_DET``    sample array freed; finished with the data of its last round, or, with no
                round yet, finished as a failed status-only sector and its LLR array freed
``DET``         ``o_det_stop``; at ``i_det_done`` both arrays are freed and the sector is
                finished as a failed status-only sector, whether or not it had a round
``WAIT_LDPC``   sample array freed; one round of exactly one iteration, then finished
``LDPC``        sample array freed, ``o_ldpc_stop``; finished at ``i_ldpc_done``
=============== ==========================================================================

A candidate in ``TRAIN`` is not released. Its training pass is stopped by
the pressure condition (section 6.3) and frees the sample array when it ends.
A candidate in ``MERGE`` is not released while its merge runs, because the
merge cannot be stopped. With the release row at least a detector pass's rows
past the last-pass row, as the interface requires during a session, the
merge has ended before the release row (section 7.5). Should it still run
there, the release is made in the cycle after ``i_merge_done``, as for a
candidate in ``WAIT_DET`` with no round.

A stopped pass has rewritten only part of the LLR array, which then holds
detector values in some windows and the last decoder decisions in the others.
Such an array is never delivered. Every forced sector that is delivered with
data therefore carries the decisions of its last decoder round, and the round
started on a sector released in ``WAIT_LDPC`` is limited to one iteration
whatever its snapshot limits allow. A forced sector carries ``forced`` in its
status. The unit bench finds the state of every released sector from the
starts and acknowledgements of the engine stand-ins and checks its outcome
against the table (``make test-sched_forced test-sched_release_wait``).

The candidate, the pressure condition and the two row conditions are registered,
so they act one cycle after the fill changes.
While a release is due the candidate is kept out of the detector and decoder
picks, so it is never started in the cycle of its release, and the release
is taken from the entry's registers rather than from the other updates of the
cycle. A candidate whose pass or round is acknowledged in a cycle is released
in the next cycle, so a stop never comes with its own acknowledgement.

5.2 LLR arrays
--------------

Apart from releases, LLR arrays are freed in queue order, because a sector
keeps its LLR array until its packet has been sent. A sector whose last pass has ended gives up
its sample array but keeps its LLR array through its last round, and sectors
that finish behind it keep theirs while they wait. The candidate can then be
a sector that waits for an LLR array for its first pass, and the rule of
section 5.1 would release it before that pass while the sector that holds
the arrays back runs on.

To avoid this, the oldest entry of the queue is released instead when all of
the following hold:

* the pressure condition holds, and the rows ``i_fill_rows`` are at least
  the return rows below both ``i_last_pass_row`` and ``i_release_row``;
* the candidate is in ``WAIT_DET`` and owns no LLR array, and no LLR array is
  free;
* the oldest entry is in ``LDPC``, or in ``WAIT_LDPC`` while the decoder is
  idle, owns no sample array and has not been released.

The oldest entry is released once, as the table of section 5.1 gives for its
state, and ``o_forced`` is given. It has no sample array to free. In
``WAIT_LDPC`` it gets one round of exactly one iteration, and in ``LDPC`` its
round is stopped, so in both cases it is delivered with the decisions of its
last round and ``forced`` set. Its LLR array is freed when its packet has been
sent, and the candidate takes it for its first pass. The pressure and row
conditions are registered as in section 5.1, and the rule reads the
flops of both entries. A release of the candidate under section 5.1 that is
due in the same cycle is taken in its place, and the oldest entry is then not
released in that capture, because the candidate has left ``WAIT_DET`` and its
sample array is free. A release of the oldest entry does not hold back a
later release of the candidate at the release row. While the rule is due no
decoder round is started, so the single iteration of an oldest entry released
in ``WAIT_LDPC`` is the next round, and an entry whose round is acknowledged
in that cycle is not released, because it is then finished. An oldest entry
that waits while the decoder runs the round of a younger sector is not taken,
because its single iteration could not start before that round ends.

The candidate must start its pass before the last-pass row, and before the
release row, which otherwise releases it anyway. A stopped round ends at its next
layer boundary, at most about 40 cycles after the stop, and a single round
runs one iteration of 421 cycles. Either is followed by the decoder's output
pass, which gives ``i_ldpc_done`` about 160 cycles after the last layer
(decoder, section 3.3), and the formatter acknowledges an unstalled packet
1,062 cycles after its start (read formatter, section 3.2). With the owner
changes in the cycles after the acknowledgements, the LLR array is free about
1,230 to 1,650 cycles after the release. This is 34 to 45 rows at
2.8 Gb/s, against the reset last-pass row of 58, and 19 to 26 rows at
1.6 Gb/s. The return rows are a constant of 47, the 45.1 rows of 1,650 cycles
at 2.8 Gb/s and one row more for a release taken late in its row. A release
with fewer rows left could not save the candidate and would only turn the
oldest sector into a forced one. The constant serves every zone, so in
slower zones the rule ends up to about 20 rows earlier than their return
time needs. With the reset rows (58 and 140) the rule can act in rows 0 to
11 of the capture, and with a last-pass or release row below 47 it never acts.

The case below shows the failure without the rule. The sectors are read back
to back at 2.8 Gb/s (data fields of 5,266 cycles, 5,305 cycles apart) with
the limits ``passes`` 1, ``round_iters`` 60 and ``total_iters`` 60, the reset
rows and an output stream that is always ready. Sector 0 does not converge,
and every later sector converges in 3 iterations of its first round. Cycles
count from the start of the data field of sector 0, with a pass of 2,420 and
an iteration of 432 cycles.

====== ====================================================================
Cycle  Event
====== ====================================================================
5,294  data field of sector 0 ends, its only pass starts
7,714  pass ends, sample array freed, round of up to 60 iterations starts
13,019 sector 1 ends its pass and waits for the decoder with its LLR array
18,324 sector 2 does the same, so no LLR array is free
21,209 data field of sector 3 ends, it waits for an LLR array
26,553 sector 5 is captured into the last free sample array (pressure)
28,674 last-pass row 58 of that capture, sector 3 has had no pass
31,673 release row 140, sector 3 released before its first pass
33,634 round of sector 0 ends at 60 iterations
====== ====================================================================

Without the rule sector 3, and sector 4 during the capture of sector 6, are
delivered as failed status-only packets, and sector 0 fails after 60
iterations. With the rule sector 0 is released in its round at 26,554 and
delivered as failed with ``forced``, sector 3 starts its pass at about
27,790 (row 34), and sectors 1 to 6 are delivered with their data. With a
last-pass row of 30 sector 0's array would come back too late for sector 3,
so the rule is not due, and sector 0 keeps its round.

Section 4.1 keeps the decoder on the oldest sector, so the sectors behind a
hard sector also wait for the decoder. A candidate that waits for the decoder
with its sample array is still released under section 5.1 with one
iteration, and this rule does not change that.

The unit bench attributes a release before the release row to this rule,
checks that it took the oldest undelivered sector in ``WAIT_LDPC`` or
``LDPC`` after its last pass, at most two rows past the end of the window,
that a sector released in ``WAIT_LDPC`` starts its round within four cycles,
and checks the outcome against the table of section 5.1. For every such
release it records the delivery that frees the array and the row at which
the candidate's first pass starts, and it requires that pass to start before
the last-pass row, or, when the output stream was held after the release,
the candidate to be released once the capture reaches the release row. The
tests below run one pass per sector with long rounds on a sector in six,
which never converges.

=================================== =================================================================
Test                                Setting and requirement
=================================== =================================================================
``sched_llr_release``               last-pass row 80, release row 140, at least five such releases,
                                    and no other sector released before its first pass
``sched_llr_release_row0``          release row 0, at which no release for an LLR array can
                                    fall due, and none is made
``sched_llr_release_late``          last-pass row 30, and no release for an LLR array
``sched_llr_release_bank``          every sixth sector takes 2 passes, 10 round and 20 total
                                    iterations and converges in its second round at the earliest,
                                    and the one-pass sector behind it never converges
``sched_llr_release_stall``         the output stream held for 600 cycles after every release for
                                    an LLR array, at least three candidates released at the
                                    release row
``sched_llr_release_timed``         the engine timing of the case above with the reset rows, at
                                    least three releases for an LLR array and no other sector
                                    released before its first pass
=================================== =================================================================

6. Training pass
================

6.1 Choice of sectors
---------------------

A sector is a training candidate when the decoder acknowledges a round of it
that ends with ``syndrome_zero`` while ``i_train_en`` is high. Such a
round finishes the sector (section 4.1). In the cycle of the acknowledgement
the candidate is given a training pass when all of the following hold, each
taken from the registers of that cycle:

* the sector owns its sample array and has not been released by force;
* the detector is idle, with no pass running and none acknowledged in the
  cycle;
* no other sector is in ``WAIT_DET``, whether or not it could start a pass;
* the pressure condition of section 5.1 does not hold.

Otherwise the candidate is skipped. It frees its sample array and moves to
``DONE`` as it would without training, and ``o_train_skip`` is given for one
cycle. ``o_train_pass`` is given for one cycle with the start of every
training pass. A sector whose last round does not end with zero syndrome, or
that is finished while the enable is low, is neither trained on nor skipped.

A sector gives up its sample array when a pass ends that uses up the pass
limit (section 3.2), before its last round is known to converge. Such a
sector is skipped, so with a pass limit of one every candidate is skipped.

6.2 The pass
------------

The training pass starts in the cycle after the acknowledgement, with
``o_det_start`` as for a pass. The entry moves to ``TRAIN`` and the detector
takes its sample array and its LLR array. The command has ``train`` set,
``later`` set, the erasure span, target and predictors of the entry, and
``train_rows`` equal to ``i_train_rows``, where 0 acts as 1 and values
above 144 act as 144. The detector reads rows 0 to ``train_rows`` - 1 of both
arrays and writes neither (detector section). The pass is not counted in
``passes``.

At ``i_det_done`` the sample array is freed, the LLR array returns to
flw_sched and the entry moves to ``DONE``. It is then delivered in queue order
with the decisions and status of its last round.

6.3 Stop by pressure
--------------------

While an entry is in ``TRAIN``, the first cycle in which the registered
pressure condition holds gives ``o_det_stop``, once per training pass. The
detector ends the pass at its next row boundary and acknowledges it. The
updates already made stand, and the sector is finished as in section 6.2,
neither forced nor failed. A training pass that is running when the enable
goes low runs to its end.

The release of section 5.1 waits while its candidate is in ``TRAIN``, and
the candidate after the training pass is the oldest sector that still holds
a sample array. The release of section 5.2 takes only an oldest entry in
``WAIT_LDPC`` or ``LDPC``, never one in ``TRAIN``.

6.4 Delay
---------

A trained sector is delivered after its training pass, which the detector
section gives as 256 R + 8 cycles for R rows. Sectors behind it in the queue
wait for it as they wait for any older sector. A training pass also holds the
detector, so a sector that is ready for a pass while a training pass of an
older sector runs waits until that pass ends. A training pass starts only
while no sector waits for the detector, so each pass of a sector waits for
at most one training pass. Training therefore delays the processing of a
sector with P passes by at most P + 1 training passes, its own and one
before each of its passes, and not by one pass alone. Its delivery waits in
addition for older sectors, whose own delays have the same bound.

The case below shows the second training pass. Twenty sectors are read back
to back in zone 7 (2.8 Gb/s) with training of 8 rows enabled, one pass per
sector and every sector converging in its first round, so every sector is
trained on. The data field of a sector ends while the training pass of the
sector before it runs, and its pass waits for it. ``make
test-top_train_load`` (seed 1) measures an added delay of 1,313 cycles on
average and 3,321 cycles at most, against 2,056 cycles of one training pass
and the bound of 4,112 cycles for P = 1.

6.5 Unit bench
--------------

The unit bench answers a training pass by reading rows 0 to ``train_rows`` - 1
of both arrays, one row every ``TRAIN_ROW_CYCLES`` cycles, and ends it after
the row in progress when a stop comes. It checks that every candidate is
answered in the next cycle with exactly one training pass or skip, that a
training pass starts only on a converged sector that still holds its samples,
with the detector idle, no pressure and no other sector waiting for a pass,
that every skip has one of the reasons of section 6.1, that the rows read
carry the sector's samples and decoded bits, that ``train_rows`` is clamped as
section 6.2 gives, that a stop comes exactly when the pressure condition is
first seen during a training pass and only then, and that a trained sector is
delivered with its data after its training pass. The tests below run with
training enabled.

=============================== =====================================================================
Test                            Setting and requirement
=============================== =====================================================================
``sched_train``                 6 rows per pass, at least 20 training passes and 5 skips
``sched_train_toggle``          the enable written at random times, 0 rows acting as 1, at least
                                10 training passes
``sched_train_pressure``        200 rows acting as 144 against fast captures, at least 3 training
                                passes stopped by pressure
``sched_train_wait``            a slow formatter and long rounds, so that candidates find a sector
                                waiting for an LLR array, at least 10 skips
``sched_train_reset``           reset in mid-traffic with training passes running
=============================== =====================================================================

7. Multi-read averaging
=======================

7.1 Averaged reads
------------------

A sector is an averaged read when it is announced (not a continuation) while
``i_avg_cfg.en`` is high and its descriptor LBA equals ``i_avg_cfg.lba``. Its
entry records this together with ``sign_limit``, whether the accumulator was
held, and whether a clear was pending (section 7.4), all from the
announcement cycle, and it keeps them whatever the registers do later.
Continuation fragments belong to their sector. Every other sector is
processed exactly as sections 3 to 6 give.

``o_avg_hold`` is high from the cycle after the announcement of an averaged
read through the cycle of its ``DATA_END`` or ``NO_DATA`` event, so that the
equalizer does not adapt on its samples (equalizer section 6.4).

7.2 Accumulator
---------------

The session takes the accumulator, both arrays of slot 2, in the first cycle
after ``en`` is seen high in which the queue is empty and both arrays of slot
2 are free. The owners of slot 2 become ``SAMPLE_ACC`` and ``LLR_ACC``, the
per-row counts are cleared with ``o_merge_clear``, and ``reads`` and
``rejected`` become zero. Taking the accumulator also applies a pending
clear. The session holds the accumulator until ``en`` is low and no averaged
read that was announced with the accumulator held is still before the
posting of its outcome. In the next
cycle both arrays of slot 2 are freed. When ``en`` is set again before that
cycle, the session goes on with its sum. ``o_avg_status.held`` is high while
the accumulator is held.

While the accumulator is held, only the arrays of slots 0 and 1 are free or
taken for the sectors, for the pressure condition of section 5.1 and for the
LLR rule of section 5.2. The accumulator is never owned by a sector, and a
sector is never given slot 2 while it is held. A session opened while sectors
are in process therefore waits for the queue to empty, and an averaged read
announced before the accumulator is held is not merged (reason 8 below).

7.3 Merge decision
------------------

Each averaged read gets exactly one decision, in queue order among the
averaged reads. The decision is taken in the first cycle in which the read's
``DATA_END`` or ``NO_DATA`` event has been seen, no older averaged read waits
for its decision, and no merge pass runs. The read is merged only when every
check in the table below passes. The checks are made in the order of the
table, and the first that fails gives the outcome.

========= ================ ========================================================================
Outcome   Name             Check failed
========= ================ ========================================================================
8         ``NO_ACC``       the accumulator was not held when the read was announced
2         ``NO_SYNC``      no data field, ``no_sync`` set
5         ``TRUNCATED``    no complete data field for any other reason (truncated, overrun)
3         ``SLIP``         ``cycle_slip`` set, by the postamble or by a resync mark
4         ``ITR_ERROR``    ``itr_error`` set
6         ``EQ_SET``       the equalizer or target set differs from the session's record (7.6)
9         ``READS_FULL``   ``reads`` is 31
7         ``LAST_PASS``    the read is the release candidate, the pressure condition holds and
                           ``i_fill_rows`` is at or past ``i_last_pass_row`` or ``i_release_row``
========= ================ ========================================================================

A read that is not merged is processed as a single read with its own samples
and erasure span, and its outcome is posted in the cycle after the decision.
A read that is released by force before its decision (section 5.1) is not
merged with outcome 7, whatever its other checks give. A merged read starts its merge pass in the cycle after
the decision. Its outcome, 1 (``MERGED``), is posted in the cycle after
``i_merge_done``, together with ``reads`` incremented and ``rejected`` taken
from ``i_merge_result``.

Posting changes ``o_avg_status.outcome``, and for a merged read ``reads``,
``rejected`` and ``busy``, at one edge, the posting edge, and ``o_avg_post``
is high in the cycle after it. flw_regs sets the interrupt and the counters
from ``o_avg_post``, one edge after the status.

7.4 Clear
---------

A cycle with ``i_avg_cfg.clear`` high makes a clear pending, and
``o_avg_status.clear_pending`` is high from the next cycle until the clear is
applied. An averaged read announced while a clear is pending takes it into
its entry. The clear is applied in the first cycle in which it is pending and
either no averaged read is between its announcement and the posting of its
outcome, or the read that took it reaches its decision, in which case it is
applied in the decision cycle before the checks. Applying a clear gives ``o_merge_clear``,
sets ``reads`` to zero, resets the record of section 7.6 and ends the pending
state. ``rejected`` and ``outcome`` keep their values. A clear never falls in
a merge pass, because a read that is merging has had its decision and a read
that took the clear waits for the merge to end.

A clear written while an averaged read is announced, captured or merging
therefore does not touch that read, which completes under the sum it began
with, and empties the sum before the decision of the next averaged read. A
clear that is pending when the accumulator is freed is dropped.

7.5 Merge pass
--------------

In the cycle of ``o_merge_start`` the entry moves to ``MERGE``, and the
owners become ``SAMPLE_MERGE`` for its sample array and ``SAMPLE_ACC_MERGE``
and ``LLR_ACC_MERGE`` for slot 2. The command carries the erasure span of the
entry and the ``sign_limit`` of its announcement. In the cycle after
``i_merge_done`` the owners return to ``SAMPLE_SCHED``, ``SAMPLE_ACC`` and
``LLR_ACC``, the entry's erasure span is replaced by ``i_merge_result``, and
the entry moves to ``WAIT_DET``. An averaged read starts no detector pass
before its decision and, when merged, before its merge has ended. The merge
takes no LLR array and reads no bank register, so a bank switch in the cycle
of a merge start acts on the next sector only.

A merge pass is never stopped, by pressure, by a clear, by ``en`` falling or
by the registers, because it rewrites the sum in place. The check of the last-
pass row keeps it from starting on a release candidate past that row, and the
pass (at most 2,400 cycles) is no longer than a detector pass, so the release
rows that let a started pass end also let a merge end.

A merged read is then decoded as any sector, with the averaged samples and
the new span. A merged read released by force after its merge and before its
first decoder round is delivered as section 5.1 gives (a failed status-only
sector), and its samples stay in the sum. An averaged read, merged or not, is
never a training candidate. It is neither given a training pass nor skipped,
and it counts in neither ``o_train_pass`` nor ``o_train_skip``.

7.6 Equalizer and target record
-------------------------------

A sticky bit is set by every cycle with ``i_eq_changed`` high, which flw_eq
gives for a bank switch of the equalizer or target group and for every LMS
update of a tap or of the target. In the cycle of the ``DATA_START`` event of
an averaged read the bit is copied into its entry and cleared (a set bit and
an ``i_eq_changed`` in the same cycle leave the bit set for the next read).
The copy is made at the data start rather than at the announcement, because
the load of a bank switch at the read's own boundary reaches the equalizer 26
cycles after the announcement. A read with no data start copies nothing and
carries a clear bit.

At each decision the record is updated before the check of outcome 6. With
``reads`` zero the chain bit is cleared, and the read, if it passes every
check, becomes the record. With ``reads`` above zero the chain bit takes the
OR of itself and the entry's bit, and a read with the chain bit set fails
check 6. The chain bit is updated by every decision with ``reads`` above
zero, including those of reads that fail another check, so a change is never
lost behind a read that was not merged. A clear and the end of the session
reset the record.

7.7 Status
----------

``o_avg_status`` carries the fields below.

================= ====== =============================================================
Field             Bits   Meaning
================= ====== =============================================================
``held``          1      the accumulator is held
``busy``          1      a merge pass runs
``reads``         5      reads merged since the accumulator was taken or the last clear
``rejected``      8      rows rejected by the sign check in the last merged read
``outcome``       4      outcome of the last averaged read posted, 0 before the first
``clear_pending`` 1      a clear is pending
================= ====== =============================================================

``busy``, which software reads as ``AVG_STATUS.BUSY``, rises at the edge that
ends the cycle of ``o_merge_start`` and falls at the posting edge, which ends
the cycle of ``i_merge_done``.

7.8 Unit bench
--------------

The unit bench answers merge passes with a stand-in that takes between 2,304
and ``MERGE_MAX_CYCLES`` cycles. The stand-in keeps the per-row counts of the
merge engine, clears them on ``o_merge_clear``, rejects up to two rows with a
count at random, and returns the new span of the merge engine's rule (merge
engine, section 4.4). A session model in the bench predicts, cycle by cycle,
when the accumulator is taken and freed, every ``o_merge_clear``, the
``clear_pending``, ``busy``, ``reads`` and ``rejected`` fields, and the
outcome of each averaged read from the checks of section 7.3 in their order.
It checks that every averaged read gets exactly one outcome, in queue order,
that a merge starts only on a read that passed every check, with the command
of its entry and before its first detector pass, that no detector pass starts
before the decision or during the merge, that no merge runs at the release
row, that a merged read is delivered with the span of its merge, and that no
averaged read is trained on or counted as a training candidate. Outcome 7 is
accepted only for a read that saw the pressure condition past the last-pass
or release row after its capture. The tests below run at a row every 37
cycles with the last-pass row 58 and the release row 140, so a merge that
starts before the last-pass row ends before the release row.

==================== ======================================================================
Test                 Setting and requirement
==================== ======================================================================
``sched_avg_random`` sessions opened and closed at random, most openings pausing the
                     traffic until the accumulator is taken, clears, set changes, slips,
                     interpolator errors and LBA matches at random, at least 10 reads merged,
                     outcomes 1 to 6 and 8 each seen, and EN falls and clears each seen
                     in the announced, captured and merging phases
``sched_avg_full``   every read averaged, the traffic paused until the accumulator is taken,
                     no clear, slip, interpolator error or set change, at least 31 reads
                     merged and outcome 9 seen
``sched_avg_train``  training enabled during a session, at least 10 reads merged and one
                     training pass
``sched_avg_reset``  reset in mid-traffic during a session, at least 5 reads merged
==================== ======================================================================

While the accumulator is held, only two sample arrays serve the sectors. An
averaged read waits for its decision behind the merge of an older read, which
holds the other array, and behind older averaged reads that wait for theirs.
Reads without a data field hold no array, so several of them can wait behind
one merge, and they are decided one a cycle after it ends. Outcome 7 can
therefore be given to a read announced with the accumulator held. The cover
task of the eight-entry proof reaches such a posting in 15 cycles
(``make formal-sched8_cover``). A bounded run of the same proof with the
opposite asserted failed with the sequence below, which takes six entries.

#. Averaged read M is captured and merged, and three averaged reads with no
   data field end while its merge runs and wait.
#. Read R is captured into the other array while the merge runs, and its
   ``DATA_END`` comes in the cycle after ``i_merge_done``. M, the candidate,
   is released in that cycle (section 5.1), because R was still filling with
   both arrays owned at the release row.
#. A younger sector is captured into the array of M while the three waiting
   reads are decided. R is then the candidate under pressure, and its decision
   gives outcome 7 with ``held`` high.

At the rates of the interface this sequence does not occur, because R's whole
data field would have to fit within M's merge pass and a few cycles around it,
whereas a merge pass takes at most 2,400 cycles and a data field at least
5,266 cycles (36,864 bits at 2.8 Gb/s). The proof leaves these times and the
fill rows free, so this bound is argued and not proved.
No run of the tests above has given outcome 7 or a release before the
decision.

8. Status
=========

The status word of each sector is assembled from the entry as listed below.

=================== =====================================================================
Field               Source
=================== =====================================================================
``result``          ``NO_DATA`` for a status-only sector, otherwise ``FAILED`` (flw_fmt sets
                    the result, failed for a status-only sector with ``forced``)
``crc_ok``          0 (set by flw_fmt)
``syndrome_zero``   last round, 0 without a round and after a stopped pass
``iterations``      ``used``
``passes``          passes started, saturated at 7
event flags         flw_sync, ``forced`` and ``lost_before`` from flw_sched
``erase_start``     bits 15:0 of the span start of flw_sync
``erase_len``       bits 15:0 of the span length
``changed``         ``changed`` of the last round, saturated at 255
=================== =====================================================================

The erasure span of a merged read is the span of ``i_merge_result`` (section
7.5), and that of every other sector the span of flw_sync.

9. Properties
=============

The properties below are asserted in the RTL, each as a concurrent assertion
and as an immediate assertion of the same expression for the formal proof.

* No unit owns more than one sample array or more than one LLR array.
* Every owned array belongs to exactly one queue entry, and an entry in
  ``CAPTURE`` or ``DET`` owns its sample array through flw_sync or the
  detector.
* The formatter is started only on the oldest entry.
* A start is given only to an idle unit, and an acknowledgement only comes
  from a busy one.
* The queue count equals the distance between its pointers.
* A release for an LLR array (section 5.2) takes only the oldest entry, in
  ``WAIT_LDPC`` or ``LDPC`` with no sample array, and only while the
  candidate waits for an LLR array and the return rows fit below both rows.
  In ``WAIT_LDPC`` it finds the decoder idle, and no round starts in its
  cycle.
* An entry in ``TRAIN`` owns its sample array and its LLR array through the
  detector, and the detector runs its training pass.
* A training pass starts only on a sector whose last round ended with zero
  syndrome, with the enable high, the detector idle, no sector in
  ``WAIT_DET`` and the pressure condition clear.
* Every training candidate is given exactly one training pass or one skip,
  and a trained sector is delivered once, after its training pass has been
  acknowledged.
* A training pass is stopped only under the pressure condition, and at most
  once.
* No merge pass runs when the release row is reached under pressure, while
  ``i_release_row`` lies at least 67 rows past ``i_last_pass_row``, the rows
  of a detector pass at the fastest zone rate.
* Slot 2 is never owned by a sector while the accumulator is held, and the
  ``ACC`` owners appear only while it is held.
* A merge starts only on an averaged read in ``WAIT_DET`` that passed every
  check of section 7.3, with the accumulator held, and never while a pass
  runs. A clear taken by the read is applied at its decision, so its
  ``o_merge_clear`` comes in the cycle of ``o_merge_start``, which the merge
  engine allows.
* ``reads`` lies in 0 to 31 and rises only with a merged outcome.
* Every averaged read is posted exactly once, and none is given a training
  pass.

``make formal-sched8`` proves these properties except the first of the
averaging properties and the posting of every averaged read, with the handshake and release
assertions of the unit and the delivery, handover, release and training
properties bound into it, on the queue of eight entries and the three slots,
and ``make formal-sched`` proves them on a queue of four entries. The
training properties at the ports are that a training pass starts only in the
cycle after a candidate and without the pressure of the decision cycle, that
every candidate is answered once, and that a training pass is stopped only
under pressure. The environment announces sectors, gives capture events only
where the sequence allows them, answers every start once and never in its own
cycle, answers a stop within four cycles, and leaves the rows, limits, status
flags, decoder results, training enable and rows per pass free. A stopped
training pass of the detector takes 8 to 263 cycles to end (detector
section), so the release bound of the proof holds for the four cycles of its
environment, not for the detector's own stop time. The environment also
drives the averaging registers, the LBA match, the sign limit and
``i_eq_changed`` freely, and answers a merge start once, never in its own
cycle and within four cycles. A merge cannot be stopped, and with the rows
free the proof cannot show that it ends before the release row, so the four
cycles stand for the timing of section 7.5. The rule that no merge runs at
the release row depends on the real fill rate and is checked by the unit
bench only, and the posting of every averaged read is checked by the bench.
The proofs are unbounded, by k-induction at a depth of
10 cycles, closed by invariants that tie the queue pointers, the entry
states, the owners, the engines, the averaged entries, the merge engine and
the accumulator together. At either depth the cover task reaches the posting
of outcome 4 in 7 cycles, of a merged read in 9 cycles, a delivery finished
by force in 10 cycles, a training pass stopped by pressure in 12 cycles and a
delivery after a training pass in 13 cycles (``make formal-sched_cover`` and
``make formal-sched8_cover``). At eight entries it also reaches the posting
of outcome 7 with the accumulator held in 15 cycles (section 7.8).

10. Reset
=========

Reset empties the queue, frees every array and clears the lost flag. It ends
the session, drops a pending clear, the record and the sticky bit, sets every
field of ``o_avg_status`` to zero and drops a merge pass in progress without
its acknowledgement (the merge engine clears its counts). A
training pass in progress is dropped without its acknowledgement. No start
pulse is given in the cycle after reset is released.
