# =============================================================================
# dv/top/tests_gates.mk : read gate placement and first-fragment slips
# =============================================================================

GATES_TESTS := top_gate_held top_gate_window top_gate_resync_slip

TESTS += $(GATES_TESTS)

$(foreach t,$(GATES_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(GATES_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_gate_held_SEEDS   := 1 2
top_gate_window_SEEDS := 1
top_gate_resync_slip_SEEDS := 1
