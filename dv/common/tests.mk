# =============================================================================
# dv/common/tests.mk : RAM wrapper and FIFO benches
# =============================================================================

TESTS += common_ram common_fifo

common_ram_TOP   := tb_flw_ram
common_ram_F     := rtl/common/flw_common.f dv/common/tb_flw_ram.f
common_ram_C     :=
common_ram_ARGS  :=
common_ram_SEEDS := 1 2 3

common_fifo_TOP   := tb_flw_fifo
common_fifo_F     := rtl/common/flw_common.f dv/common/tb_flw_fifo.f
common_fifo_C     :=
common_fifo_ARGS  :=
common_fifo_SEEDS := 1 2 3
