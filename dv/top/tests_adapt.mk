# =============================================================================
# dv/top/tests_adapt.mk : top-level tests of equalizer and target adaptation
# =============================================================================

ADAPT_TESTS := top_adapt_ta top_adapt_bank

TESTS += $(ADAPT_TESTS)

$(foreach t,$(ADAPT_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(ADAPT_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_adapt_ta_SEEDS   := 1 2
top_adapt_bank_SEEDS := 1 2
