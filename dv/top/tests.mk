# =============================================================================
# dv/top/tests.mk : top-level write-path and read-back tests
# =============================================================================

TOP_TESTS := top_wr_random top_wr_framing top_wr_reset top_wr_backpressure \
             top_wr_early top_wr_split top_wr_causes top_readback top_readback_operating

TESTS += $(TOP_TESTS)

# One build of the bench serves every test
top_bench_TOP := flw_tb_top
top_bench_F   := rtl/flw_top.f dv/top/flw_tb_top.f
top_bench_C   := model/flw_crc.c model/flw_encoder.c model/flw_dpi_wr.c

# The runs take longer than the build, so the logic is fully optimized
top_bench_OPT := -O2

$(foreach t,$(TOP_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(TOP_TESTS),$(eval $(t)_TOP := $(top_bench_TOP)))
$(foreach t,$(TOP_TESTS),$(eval $(t)_F := $(top_bench_F)))
$(foreach t,$(TOP_TESTS),$(eval $(t)_C := $(top_bench_C)))
$(foreach t,$(TOP_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_wr_random_SEEDS       := 1 2
top_wr_framing_SEEDS      := 1
top_wr_reset_SEEDS        := 1 2
top_wr_backpressure_SEEDS := 1
top_wr_early_SEEDS        := 1
top_wr_split_SEEDS        := 1 2
top_wr_causes_SEEDS       := 1
top_readback_SEEDS        := 1 3
top_readback_operating_SEEDS := 1
