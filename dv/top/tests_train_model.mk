# =============================================================================
# dv/top/tests_train_model.mk : predictor training against the reference model
# =============================================================================

TRAIN_MODEL_TESTS := top_train_converge top_train_stop top_train_boundary top_train_reset_load

TESTS += $(TRAIN_MODEL_TESTS)

top_bench_C += model/flw_dpi_train.c model/flw_train.c

$(foreach t,$(TRAIN_MODEL_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(TRAIN_MODEL_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_train_converge_SEEDS   := 1
top_train_stop_SEEDS       := 1 2
top_train_boundary_SEEDS   := 1 2
top_train_reset_load_SEEDS := 1 2
