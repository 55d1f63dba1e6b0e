# =============================================================================
# dv/top/tests_frontend.mk : read front end against the reference model
# =============================================================================

FRONTEND_TESTS := top_frontend_rows top_frontend_ta top_frontend_split top_frontend_reset \
                  top_frontend_range top_frontend_left_split top_frontend_ta_gap

TESTS += $(FRONTEND_TESTS)

top_bench_C += model/flw_dpi_rfe.c model/flw_rfe.c model/flw_eq.c

$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_TOP := $(top_bench_TOP)))
$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_F := $(top_bench_F)))

top_frontend_rows_ARGS  := +test=top_frontend_rows

# New sectors that rise while the read path holds for a split sector whose
# continuation is never read, after a zone write and after an unwritten
# first fragment
top_frontend_left_split_ARGS := +test=top_frontend_left_split

# Pops of the erased level's sign with the read gate low, between two sectors
# and in the hold after a wedge, with CTRL.TA_EN set
top_frontend_ta_gap_ARGS := +test=top_frontend_ta_gap

# Special cases compared at every edge: a thermal asperity, split sectors, a
# reset in mid-read, and range errors cleared through STAT_CLEAR
top_frontend_ta_ARGS    := +test=top_case_ta +rfe_compare
top_frontend_split_ARGS := +test=top_case_split +rfe_compare
top_frontend_reset_ARGS := +test=top_case_reset +rfe_compare
top_frontend_range_ARGS := +test=top_case_range +rfe_compare

top_frontend_rows_SEEDS  := 1 2
top_frontend_ta_SEEDS    := 1
top_frontend_split_SEEDS := 1
top_frontend_reset_SEEDS := 1
top_frontend_range_SEEDS := 1
top_frontend_left_split_SEEDS := 1
top_frontend_ta_gap_SEEDS := 1
