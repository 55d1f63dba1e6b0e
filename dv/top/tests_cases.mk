# =============================================================================
# dv/top/tests_cases.mk : top-level tests of read-side special cases
# =============================================================================

CASE_TESTS := top_case_sync top_case_ta top_case_split top_case_gate top_case_bank \
              top_case_reset top_case_offset top_case_stats top_case_pressure \
              top_case_lms top_case_range

TESTS += $(CASE_TESTS)

$(foreach t,$(CASE_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(CASE_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_case_sync_SEEDS   := 1 2
top_case_ta_SEEDS     := 1 2
top_case_split_SEEDS  := 1 2
top_case_gate_SEEDS   := 1 2
top_case_bank_SEEDS   := 1
top_case_reset_SEEDS  := 1 2
top_case_offset_SEEDS := 1 2
top_case_stats_SEEDS  := 1
top_case_pressure_SEEDS := 1
top_case_lms_SEEDS      := 1 2
top_case_range_SEEDS    := 1 2
