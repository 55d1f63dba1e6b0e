# =============================================================================
# tests.mk : decoder unit tests
# =============================================================================

LDPC_TESTS := ldpc_decode ldpc_control

TESTS += $(LDPC_TESTS)

$(foreach t,$(LDPC_TESTS),$(eval $(t)_TOP   := tb_flw_ldpc))
$(foreach t,$(LDPC_TESTS),$(eval $(t)_F     := rtl/ldpc/flw_ldpc.f dv/ldpc/tb_flw_ldpc.f))
$(foreach t,$(LDPC_TESTS),$(eval $(t)_C     :=))
$(foreach t,$(LDPC_TESTS),$(eval $(t)_ARGS  := +test=$(t)))
$(foreach t,$(LDPC_TESTS),$(eval $(t)_SEEDS := 1 2))

# One build serves every test of this bench
$(foreach t,$(LDPC_TESTS),$(eval $(t)_BIN := ldpc_decode))

# The test sequence computes the reference decoding, so it is optimized too
ldpc_decode_COLD_OPT := -O1
