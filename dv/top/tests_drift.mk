# =============================================================================
# dv/top/tests_drift.mk : loop state carried from one read to the next
# =============================================================================

DRIFT_TESTS := top_drift_blank top_drift_reread top_drift_weak top_drift_gain_window

TESTS += $(DRIFT_TESTS)

$(foreach t,$(DRIFT_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(DRIFT_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_drift_blank_SEEDS       := 1
top_drift_reread_SEEDS      := 1
top_drift_weak_SEEDS        := 1
top_drift_gain_window_SEEDS := 1
