# =============================================================================
# dv/sync/tests.mk : sync unit benches
# =============================================================================

TESTS += sync_marks sync_slip sync_trunc sync_split sync_overrun sync_ta sync_rates

SYNC_BENCH_F := dv/sync/tb_flw_sync.f

# Marks found, SM1 corrupted, both marks corrupted
sync_marks_TOP   := tb_flw_sync
sync_marks_F     := $(SYNC_BENCH_F)
sync_marks_C     :=
sync_marks_ARGS  := +TEST=sync_marks
sync_marks_SEEDS := 1 2 3

# Postamble one bit late
sync_slip_TOP   := tb_flw_sync
sync_slip_F     := $(SYNC_BENCH_F)
sync_slip_C     :=
sync_slip_ARGS  := +TEST=sync_slip
sync_slip_SEEDS := 1 2

# Read gate falls inside the data field
sync_trunc_TOP   := tb_flw_sync
sync_trunc_F     := $(SYNC_BENCH_F)
sync_trunc_C     :=
sync_trunc_ARGS  := +TEST=sync_trunc
sync_trunc_SEEDS := 1 2 3

# Sectors split by wedges, continued on the resync mark
sync_split_TOP   := tb_flw_sync
sync_split_F     := $(SYNC_BENCH_F)
sync_split_C     :=
sync_split_ARGS  := +TEST=sync_split
sync_split_SEEDS := 1 2 3

# No free array at the mark, and a sector announced on a full queue
sync_overrun_TOP   := tb_flw_sync
sync_overrun_F     := $(SYNC_BENCH_F)
sync_overrun_C     :=
sync_overrun_ARGS  := +TEST=sync_overrun
sync_overrun_SEEDS := 1 2

# TA pulse inside the data field
sync_ta_TOP   := tb_flw_sync
sync_ta_F     := $(SYNC_BENCH_F)
sync_ta_C     :=
sync_ta_ARGS  := +TEST=sync_ta
sync_ta_SEEDS := 1 2 3

# Bottom zone rate and the shortest front-end latency the delay allows
sync_rates_TOP   := tb_flw_sync
sync_rates_F     := $(SYNC_BENCH_F)
sync_rates_C     :=
sync_rates_ARGS  := +TEST=sync_split +RATE_NUM=4 +LATENCY=18
sync_rates_SEEDS := 1 2

# Reset inside a data field, with words arriving in the first cycle after it
TESTS += sync_reset
sync_reset_TOP   := tb_flw_sync
sync_reset_F     := $(SYNC_BENCH_F)
sync_reset_C     :=
sync_reset_ARGS  := +TEST=sync_reset +RESET_SECTOR=1 +RESET_DATA=12000
sync_reset_SEEDS := 1 2

# Gates held past the postamble and past the end of a first fragment
TESTS += sync_held
sync_held_TOP   := tb_flw_sync
sync_held_F     := $(SYNC_BENCH_F)
sync_held_C     :=
sync_held_ARGS  := +TEST=sync_held
sync_held_SEEDS := 1 2

# Preamble decisions of a slip-runner sector that lost its data start, with
# the gate placed so that timing acquisition covers the same preamble bits as
# at the top level
TESTS += sync_early
sync_early_TOP   := tb_flw_sync
sync_early_F     := $(SYNC_BENCH_F)
sync_early_C     :=
sync_early_ARGS  := +TEST=sync_early +LATENCY=22
sync_early_SEEDS := 1 2

# Unwritten sectors read over their whole length, the search ending without a mark
TESTS += sync_blank
sync_blank_TOP   := tb_flw_sync
sync_blank_F     := $(SYNC_BENCH_F)
sync_blank_C     :=
sync_blank_ARGS  := +TEST=sync_blank
sync_blank_SEEDS := 1 2

# Gates first seen low just after a fragment's data, 8 bits after the postamble,
# and inside the postamble, at the bottom zone rate with the words leaving the
# equalizer six bits after their last bit
TESTS += sync_cut
sync_cut_TOP   := tb_flw_sync
sync_cut_F     := $(SYNC_BENCH_F)
sync_cut_C     :=
sync_cut_ARGS  := +TEST=sync_cut +RATE_NUM=4 +LATENCY=22 +LOOKAHEAD=6
sync_cut_SEEDS := 1 2 3

# Continuation gates with another tag in the wedges, and with no sector pending
TESTS += sync_stray
sync_stray_TOP   := tb_flw_sync
sync_stray_F     := $(SYNC_BENCH_F)
sync_stray_C     :=
sync_stray_ARGS  := +TEST=sync_stray
sync_stray_SEEDS := 1 2

# Interpolator error events ahead of the sector's delayed rise
TESTS += sync_itr
sync_itr_TOP   := tb_flw_sync
sync_itr_F     := $(SYNC_BENCH_F)
sync_itr_C     :=
sync_itr_ARGS  := +TEST=sync_itr
sync_itr_SEEDS := 1 2

# One build serves every test of this bench
$(foreach t,sync_marks sync_slip sync_trunc sync_split sync_overrun sync_ta sync_rates sync_reset sync_held \
  sync_early sync_blank sync_cut sync_stray sync_itr,$(eval $(t)_BIN := sync_marks))
