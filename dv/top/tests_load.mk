# =============================================================================
# dv/top/tests_load.mk : top-level servo and load tests
# =============================================================================

LOAD_TESTS := top_servo top_load top_forced top_forced_finish top_llr_release top_stall top_sweep

TESTS += $(LOAD_TESTS)

# Full-size runs, outside CI
LOAD_LONG := top_load_long top_sweep_long

$(foreach t,$(LOAD_TESTS) $(LOAD_LONG),$(eval $(t)_BIN := top_bench))
$(foreach t,$(LOAD_TESTS) $(LOAD_LONG),$(eval $(t)_TOP = $$(top_bench_TOP)))
$(foreach t,$(LOAD_TESTS) $(LOAD_LONG),$(eval $(t)_F = $$(top_bench_F)))
$(foreach t,$(LOAD_TESTS) $(LOAD_LONG),$(eval $(t)_C = $$(top_bench_C)))

top_servo_ARGS  := +test=top_servo
top_load_ARGS   := +test=top_load +sectors=20
# The burst must keep the decoder busy. At zone 7's swept CTLE code sectors at
# 4 dB decode in one pass, so the burst is read at 3.2 dB
top_forced_ARGS := +test=top_forced +hard_snr=3.2
# The hard sectors must run to their limits and need their arrays after
# decoder rounds. At 4 dB they now decode, so they are read at 3.2 dB
top_forced_finish_ARGS := +test=top_forced_finish +hard_snr=3.2 +hard=5
# A hard sector at its limits ahead of easy sectors at the operating SNR
top_llr_release_ARGS := +test=top_llr_release
top_stall_ARGS  := +test=top_stall
top_sweep_ARGS  := +test=top_sweep +sectors=2

top_servo_SEEDS  := 1
top_load_SEEDS   := 1
top_forced_SEEDS := 1
top_forced_finish_SEEDS := 1
top_llr_release_SEEDS := 1
top_stall_SEEDS  := 1
top_sweep_SEEDS  := 1

# Servo results at the extremes, one run for each sign of the frequency offset
SERVO_EXTREME_TESTS := top_servo_plus top_servo_minus
TESTS += $(SERVO_EXTREME_TESTS)
$(foreach t,$(SERVO_EXTREME_TESTS),$(eval $(t)_BIN := top_bench))
top_servo_plus_ARGS   := +test=top_servo_extremes +offset=0.002
top_servo_minus_ARGS  := +test=top_servo_extremes +offset=-0.002
top_servo_plus_SEEDS  := 1
top_servo_minus_SEEDS := 1

top_load_long_ARGS   := +test=top_load +sectors=200 +watchdog=4000000
top_sweep_long_ARGS  := +test=top_sweep +sectors=50 +watchdog=6000000
top_load_long_SEEDS  := 1
top_sweep_long_SEEDS := 1

.PHONY: load-long sweep-long
load-long: test-top_load_long
sweep-long: test-top_sweep_long
