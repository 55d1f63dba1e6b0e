# =============================================================================
# dv/top/tests_ta_gate_low.mk : TA pops over gate-low backgrounds
# =============================================================================

TA_GATE_LOW_TESTS := top_ta_gate_low

TESTS += $(TA_GATE_LOW_TESTS)

$(foreach t,$(TA_GATE_LOW_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(TA_GATE_LOW_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_ta_gate_low_SEEDS := 1

# More rounds on more seeds, outside CI
top_ta_gate_low_long_BIN   := top_bench
top_ta_gate_low_long_ARGS  := +test=top_ta_gate_low +tagl_rounds=24
top_ta_gate_low_long_SEEDS := 2 3 4 5

.PHONY: ta-gate-low-long
ta-gate-low-long: test-top_ta_gate_low_long
