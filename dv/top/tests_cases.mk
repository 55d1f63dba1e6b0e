# =============================================================================
# dv/top/tests_cases.mk : top-level tests of read-side special cases
# =============================================================================

CASE_TESTS := top_case_sync top_case_ta top_case_split top_case_gate top_case_bank \
              top_case_reset top_case_offset top_case_stats top_case_pressure \
              top_case_lms top_case_range top_case_ta_negative top_case_ta_preamble \
              top_case_restart top_case_slip top_case_status top_case_reset_ports \
              top_case_zone top_case_resync top_case_meet top_case_lost_clear \
              top_case_shadow_copy top_case_bank_announce

TESTS += $(CASE_TESTS)

$(foreach t,$(CASE_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(CASE_TESTS),$(eval $(t)_ARGS := +test=$(t)))

# top_frontend_ta, top_frontend_split and top_frontend_reset run the
# sequences of top_case_ta, top_case_split and top_case_reset on their first
# seeds, so these take a seed of their own
top_case_sync_SEEDS   := 1
top_case_ta_SEEDS     := 4
top_case_split_SEEDS  := 3
top_case_gate_SEEDS   := 1
top_case_bank_SEEDS   := 1
top_case_reset_SEEDS  := 3
top_case_offset_SEEDS := 1
top_case_stats_SEEDS  := 1
top_case_pressure_SEEDS := 1
top_case_lms_SEEDS      := 1
top_case_range_SEEDS    := 1
top_case_ta_negative_SEEDS := 1
top_case_ta_preamble_SEEDS := 1
top_case_restart_SEEDS     := 1
top_case_slip_SEEDS        := 1
top_case_status_SEEDS      := 1
top_case_reset_ports_SEEDS := 1
top_case_zone_SEEDS        := 1
top_case_resync_SEEDS      := 1 2
top_case_meet_SEEDS        := 1 2
top_case_lost_clear_SEEDS    := 1 2
top_case_shadow_copy_SEEDS   := 1 2
top_case_bank_announce_SEEDS := 1 2
