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

# The unwritten sector and the weak head against the reference model at
# every edge, with the outcomes of their sectors
DRIFT_MODEL_TESTS := top_frontend_blank top_frontend_weak

TESTS += $(DRIFT_MODEL_TESTS)

$(foreach t,$(DRIFT_MODEL_TESTS),$(eval $(t)_BIN := top_bench))

top_frontend_blank_ARGS  := +test=top_drift_blank +rfe_compare
top_frontend_weak_ARGS   := +test=top_drift_weak +rfe_compare
top_frontend_blank_SEEDS := 1
top_frontend_weak_SEEDS  := 1
