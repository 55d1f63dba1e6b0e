# =============================================================================
# dv/wr/tests.mk : write path unit bench
# =============================================================================

TESTS += wr_unit

wr_unit_TOP   := tb_flw_wr
wr_unit_F     := rtl/wr/flw_wr.f dv/wr/tb_flw_wr.f
wr_unit_C     :=
wr_unit_ARGS  :=
wr_unit_SEEDS := 1 2 3
