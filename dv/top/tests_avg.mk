# =============================================================================
# dv/top/tests_avg.mk : multi-read averaging against the merge model
# =============================================================================

AVG_TESTS := top_avg_session top_avg_pop top_avg_reasons top_avg_ctrl top_avg_reset top_avg_next \
             top_avg_split_slip top_avg_behind top_avg_release_edge top_avg_bank_merge \
             top_avg_status_edge top_avg_itr top_avg_phases

TESTS += $(AVG_TESTS)

top_bench_C += model/flw_avg.c model/flw_dpi_avg.c

$(foreach t,$(AVG_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(AVG_TESTS),$(eval $(t)_ARGS := +test=$(t)))

# Near the single read's half-failure point, which lies at 3.4 to 3.5 dB in
# zones 0 and 7; seed 3 has a read that noise flags as slipped
top_avg_session_ARGS := +test=top_avg_session +snr=3.5

top_avg_session_SEEDS    := 1 3
top_avg_pop_SEEDS        := 1
top_avg_reasons_SEEDS    := 1
top_avg_ctrl_SEEDS       := 1
top_avg_reset_SEEDS      := 1
top_avg_next_SEEDS       := 1
top_avg_split_slip_SEEDS := 1
top_avg_behind_SEEDS       := 1
top_avg_release_edge_SEEDS := 1
top_avg_bank_merge_SEEDS   := 1
top_avg_status_edge_SEEDS  := 1
top_avg_itr_SEEDS          := 1
top_avg_phases_SEEDS       := 1

# Thirty-two reads of one sector, outside CI
top_avg_full_BIN   := top_bench
top_avg_full_ARGS  := +test=top_avg_full +watchdog=8000000
top_avg_full_SEEDS := 1

# Fifteen sectors, as many as the track holds, read four times each in zone 7,
# outside CI. With one read a sector (top_avg_session_ARGS="+test=top_avg_session
# +zone=7 +avg_sectors=12 +avg_reads=1 +snr=N" and seed 2), 1 of 12 sectors
# decoded at 3.4 dB, 6 of 12 at 3.45 dB and 9 of 12 at 3.5 dB.
AVG_LONG_SNR               := 3.45
top_avg_session_long_BIN   := top_bench
top_avg_session_long_ARGS  := +test=top_avg_session +zone=7 +snr=$(AVG_LONG_SNR) \
                              +avg_sectors=15 +watchdog=4000000
top_avg_session_long_SEEDS := 1

.PHONY: avg-long
avg-long: test-top_avg_full test-top_avg_session_long
