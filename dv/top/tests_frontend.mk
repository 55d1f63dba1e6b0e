# =============================================================================
# dv/top/tests_frontend.mk : read front end against the reference model
# =============================================================================

FRONTEND_TESTS := top_frontend_rows

TESTS += $(FRONTEND_TESTS)

top_bench_C += model/flw_dpi_rfe.c model/flw_rfe.c model/flw_eq.c

$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_TOP := $(top_bench_TOP)))
$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_F := $(top_bench_F)))
$(foreach t,$(FRONTEND_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_frontend_rows_SEEDS := 1 2
