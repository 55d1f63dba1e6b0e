# =============================================================================
# dv/top/tests_ports.mk : late tags, gate edges and short resets
# =============================================================================

PORTS_TESTS := top_port_late_tag top_port_fall_margin top_port_wrong_cont top_port_itr_flag \
               top_port_servo_reset top_port_short_reset top_port_left_split \
               top_port_ta_gap

TESTS += $(PORTS_TESTS)

$(foreach t,$(PORTS_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(PORTS_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_port_late_tag_SEEDS    := 1
top_port_fall_margin_SEEDS := 1
top_port_wrong_cont_SEEDS  := 1
top_port_itr_flag_SEEDS    := 1
top_port_servo_reset_SEEDS := 1
top_port_short_reset_SEEDS := 1
# Seed 2, whose erased-fragment round in zone 7 fails when a new sector is
# acquired as a continuation, as neither of seed 1's does
top_port_left_split_SEEDS  := 2
top_port_ta_gap_SEEDS      := 1

# Random cases and zones after the fixed ones, outside CI
top_port_left_split_long_BIN   := top_bench
top_port_left_split_long_ARGS  := +test=top_port_left_split +left_rounds=12
top_port_left_split_long_SEEDS := 1 3 4

.PHONY: left-split-long
left-split-long: test-top_port_left_split_long

# Random rounds after the fixed ones, outside CI
top_port_ta_gap_long_BIN   := top_bench
top_port_ta_gap_long_ARGS  := +test=top_port_ta_gap +ta_rounds=12
top_port_ta_gap_long_SEEDS := 2 3 4

.PHONY: ta-gap-long
ta-gap-long: test-top_port_ta_gap_long
