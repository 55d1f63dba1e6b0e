# =============================================================================
# dv/sched/tests.mk : scheduler and buffer benches
# =============================================================================

SCHED_TESTS := sched_random sched_stall sched_forced sched_reset sched_release_wait \
               sched_llr_release sched_llr_release_row0 sched_llr_release_late \
               sched_llr_release_bank sched_llr_release_stall \
               sched_llr_release_timed sched_limits sched_passes \
               sched_train sched_train_toggle sched_train_pressure sched_train_reset \
               sched_train_wait sched_avg_random sched_avg_full sched_avg_train \
               sched_avg_reset
TESTS       += $(SCHED_TESTS)

# One build serves every test of this bench
$(foreach t,$(SCHED_TESTS),$(eval $(t)_TOP := tb_flw_sched)$(eval \
  $(t)_F := dv/sched/tb_flw_sched.f)$(eval $(t)_C :=)$(eval $(t)_BIN := sched_random))

sched_random_ARGS  := +TEST=sched_random +SECTORS=300
sched_random_SEEDS := 1 2 3

# Output stream stalled across more than eight announced sectors
sched_stall_ARGS  := +TEST=sched_stall +SECTORS=60 +STALL_AT=3000 +STALL_LEN=20000
sched_stall_SEEDS := 1 2 3

# Slow engines, so that the release rows finish sectors by force
sched_forced_ARGS  := +TEST=sched_forced +SECTORS=150 +DET_MIN=300 +DET_MAX=600 \
                      +ITER_CYCLES=40 +CONVERGE=20
sched_forced_SEEDS := 1 2 3

# A slow decoder and a pass limit that frees older sample arrays, so that the
# release finds sectors waiting for the decoder
sched_release_wait_ARGS  := +TEST=sched_release_wait +SECTORS=150 +PASSES=3 +ROUND=8 +TOTAL=16 \
                            +ITER_CYCLES=50 +DET_MIN=40 +DET_MAX=80 +CONVERGE=20 \
                            +MIN_WAIT_RELEASES=5
sched_release_wait_SEEDS := 1 2 3

# One pass per sector and long rounds on every sixth sector, which never
# converges, so that the two sectors behind it keep their LLR arrays and the
# third waits for one. The hard sector must give way, not the easy one.
SCHED_LLR_ARGS := +SECTORS=150 +PASSES=1 +ROUND=60 +TOTAL=60 +ITER_CYCLES=50 +DET_MIN=80 \
                  +DET_MAX=120 +FMT_MIN=20 +FMT_MAX=60 +CONVERGE=100 +ROW_GAP=3 +HARD_EVERY=6

sched_llr_release_ARGS  := +TEST=sched_llr_release $(SCHED_LLR_ARGS) +LAST_PASS_ROW=80 \
                           +RELEASE_ROW=140 +MIN_LLR_RELEASES=5 +MAX_EASY_STARVED=0
sched_llr_release_SEEDS := 1 2 3

# A release row of 0, so that the release of the candidate falls due with the
# first row and takes the place of the other
sched_llr_release_row0_ARGS  := +TEST=sched_llr_release_row0 $(SCHED_LLR_ARGS) +LAST_PASS_ROW=80 \
                                +RELEASE_ROW=0 +MAX_LLR_RELEASES=0
sched_llr_release_row0_SEEDS := 1 2

# A last-pass row of 30, below the return time of an LLR array, so that the
# hard sector is never released for one
sched_llr_release_late_ARGS  := +TEST=sched_llr_release_late $(SCHED_LLR_ARGS) +LAST_PASS_ROW=30 \
                                +RELEASE_ROW=140 +MAX_LLR_RELEASES=0
sched_llr_release_late_SEEDS := 1 2

# The output stream held for 600 cycles after every release for an LLR
# array, so that the array comes back past the release row and the candidate
# is released there all the same
sched_llr_release_stall_ARGS  := +TEST=sched_llr_release_stall $(SCHED_LLR_ARGS) +LAST_PASS_ROW=80 \
                                 +RELEASE_ROW=140 +LLR_STALL=600 +MIN_LLR_RELEASES=3 \
                                 +MIN_CANDIDATE_RELEASES=3
sched_llr_release_stall_SEEDS := 1 2 3

# Every sixth sector takes a bank of 2 passes, 10 round and 20 total
# iterations, and the one-pass sector behind it never converges, so that the
# oldest sector can wait for the decoder behind a younger round
sched_llr_release_bank_ARGS  := +TEST=sched_llr_release_bank $(SCHED_LLR_ARGS) +HARD_PHASE=1 \
                                +BANK_EVERY=6 +BANK_PASSES=2 +BANK_ROUND=10 +BANK_TOTAL=20 \
                                +LAST_PASS_ROW=80 +RELEASE_ROW=140
sched_llr_release_bank_SEEDS := 1 2 3

# Back-to-back sectors at 2.8 Gb/s (a row every 37 cycles) with the reset
# rows, a pass of 2,420 and an iteration of 432 cycles, a stopped round that
# ends within 40 cycles, the decoder's output pass of 160 cycles and a packet
# acknowledged about 1,062 cycles after its start, to measure the return time
# of the LLR array
SCHED_TIMED_ARGS := +SECTORS=60 +PASSES=1 +ROUND=60 +TOTAL=60 +ITER_CYCLES=432 +DET_MIN=2420 \
                    +DET_MAX=2420 +FMT_MIN=1055 +FMT_MAX=1055 +STOP_CYCLES=40 \
                    +OUTPUT_CYCLES=160 +CONVERGE=100 +ROW_GAP=37 +HARD_EVERY=6 \
                    +LAST_PASS_ROW=58 +RELEASE_ROW=140

sched_llr_release_timed_ARGS  := +TEST=sched_llr_release_timed $(SCHED_TIMED_ARGS) \
                                 +MIN_LLR_RELEASES=3 +MAX_EASY_STARVED=0
sched_llr_release_timed_SEEDS := 1 2 3

# Limits of zero, which act as one pass and one iteration
sched_limits_ARGS  := +TEST=sched_limits +SECTORS=100 +PASSES=0 +ROUND=0 +TOTAL=0
sched_limits_SEEDS := 1 2

# Nine passes of one iteration each, so that the status saturates the pass
# count at seven
sched_passes_ARGS  := +TEST=sched_passes +SECTORS=60 +PASSES=9 +ROUND=1 +TOTAL=100 +CONVERGE=0 \
                      +DET_MIN=20 +DET_MAX=40 +ITER_CYCLES=5 +ROW_GAP=6 +MIN_SATURATED=10
sched_passes_SEEDS := 1 2

# Reset in mid-traffic, with an announcement in the first cycle after it
sched_reset_ARGS  := +TEST=sched_reset +SECTORS=80 +RESET_AT=15000
sched_reset_SEEDS := 1 2 3

# Training on every converged sector that finds the detector idle, with a
# pass limit of three so that most sectors keep their samples to the end
sched_train_ARGS  := +TEST=sched_train +SECTORS=200 +TRAIN=1 +TRAIN_ROWS=6 +TRAIN_ROW_CYCLES=30 \
                     +CONVERGE=70 +MIN_TRAINED=20 +MIN_SKIPPED=5
sched_train_SEEDS := 1 2 3

# The enable written at random times, and rows of 0, which act as one row
sched_train_toggle_ARGS  := +TEST=sched_train_toggle +SECTORS=200 +TRAIN=1 +TRAIN_TOGGLE=3000 \
                            +TRAIN_ROWS=0 +TRAIN_ROW_CYCLES=40 +CONVERGE=70 +MIN_TRAINED=10
sched_train_toggle_SEEDS := 1 2

# Long training passes of 200 rows, which act as 144, against captures one
# row every two cycles, so that pressure stops them
sched_train_pressure_ARGS  := +TEST=sched_train_pressure +SECTORS=150 +TRAIN=1 +TRAIN_ROWS=200 \
                              +TRAIN_ROW_CYCLES=8 +CONVERGE=80 +ROW_GAP=2 +MIN_TRAINED=5 \
                              +MIN_TRAIN_STOPS=3
sched_train_pressure_SEEDS := 1 2 3

# Reset in mid-traffic with training on
sched_train_reset_ARGS  := +TEST=sched_train_reset +SECTORS=80 +RESET_AT=15000 +TRAIN=1 \
                           +TRAIN_ROWS=4 +TRAIN_ROW_CYCLES=30 +CONVERGE=70 +MIN_TRAINED=3
sched_train_reset_SEEDS := 1 2

# A slow formatter, long rounds and gaps between sectors, so that a sector
# waits for an LLR array without pressure when a round converges and the
# candidate must be skipped for it
sched_train_wait_ARGS  := +TEST=sched_train_wait +SECTORS=150 +TRAIN=1 +TRAIN_ROWS=6 \
                          +TRAIN_ROW_CYCLES=30 +ROW_GAP=3 +CONVERGE=90 +FMT_MIN=2500 \
                          +FMT_MAX=3500 +ITER_CYCLES=300 +SECTOR_GAP=600 +MIN_TRAINED=1 \
                          +MIN_SKIPPED=10
sched_train_wait_SEEDS := 1 2 3

# Averaging sessions opened and closed at random over back-to-back traffic at
# the fastest zone's row rate, with clears, set changes, slips, interpolator
# errors and LBA matches drawn at random. Most openings pause the traffic
# until the accumulator is taken, and EN falls and clears are timed to hit
# each phase of an averaged read.
SCHED_AVG_ARGS := +AVG=1 +ROW_GAP=37 +LAST_PASS_ROW=58 +RELEASE_ROW=140

sched_avg_random_ARGS  := +TEST=sched_avg_random $(SCHED_AVG_ARGS) +SECTORS=160 +AVG_MATCH=90 \
                          +AVG_TOGGLE=15000 +AVG_PAUSE=70 +AVG_CLEAR=20000 +EQ_CHANGE=10000 \
                          +SLIP=15 +ITR_ERROR=20 +MIN_MERGED=10 +WANT_OUTCOMES=17E \
                          +MIN_PHASE_EVENTS=1
sched_avg_random_SEEDS := 1 2 3

# Every read averaged with no clear, so that the count reaches its limit
sched_avg_full_ARGS  := +TEST=sched_avg_full $(SCHED_AVG_ARGS) +SECTORS=70 +AVG_MATCH=100 +SLIP=0 \
                        +ITR_ERROR=0 +AVG_PAUSE=100 +MIN_MERGED=31 +WANT_OUTCOMES=202
sched_avg_full_SEEDS := 1 2

# Training enabled during a session, which gives averaged reads neither a
# training pass nor a skip
sched_avg_train_ARGS  := +TEST=sched_avg_train $(SCHED_AVG_ARGS) +SECTORS=80 +AVG_MATCH=50 \
                         +TRAIN=1 +TRAIN_ROWS=6 +TRAIN_ROW_CYCLES=30 +CONVERGE=70 +MIN_MERGED=10 \
                         +SLIP=10 +ITR_ERROR=5 \
                         +MIN_TRAINED=1
sched_avg_train_SEEDS := 1 2

# Reset in mid-traffic during a session
sched_avg_reset_ARGS  := +TEST=sched_avg_reset $(SCHED_AVG_ARGS) +SECTORS=60 +AVG_MATCH=80 \
                         +RESET_AT=100000 +AVG_CLEAR=20000 +SLIP=10 +ITR_ERROR=5 +MIN_MERGED=5
sched_avg_reset_SEEDS := 1 2
