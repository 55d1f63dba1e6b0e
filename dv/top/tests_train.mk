# =============================================================================
# dv/top/tests_train.mk : top-level tests of predictor training
# =============================================================================

TRAIN_TESTS := top_train_enable top_train_bank top_train_read top_train_skip \
               top_train_erasure top_train_reset top_train_load

TESTS += $(TRAIN_TESTS)

# Full-size run, outside CI
TRAIN_LONG := top_train_load_long

$(foreach t,$(TRAIN_TESTS) $(TRAIN_LONG),$(eval $(t)_BIN := top_bench))
$(foreach t,$(TRAIN_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_train_load_ARGS      := +test=top_train_load +sectors=10
top_train_load_long_ARGS := +test=top_train_load +sectors=200 +watchdog=8000000

top_train_enable_SEEDS    := 1
top_train_bank_SEEDS      := 1 2
top_train_read_SEEDS      := 1
top_train_skip_SEEDS      := 1
top_train_erasure_SEEDS   := 1 2
top_train_reset_SEEDS     := 1
top_train_load_SEEDS      := 1
top_train_load_long_SEEDS := 1

.PHONY: train-load-long
train-load-long: test-top_train_load_long
