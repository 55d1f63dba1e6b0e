# =============================================================================
# dv/fmt/tests.mk : read formatter unit bench
# =============================================================================

TESTS += fmt_unit

fmt_unit_TOP   := tb_flw_fmt
fmt_unit_F     := rtl/fmt/flw_fmt.f dv/fmt/tb_flw_fmt.f
fmt_unit_C     :=
fmt_unit_ARGS  :=
fmt_unit_SEEDS := 1 2 3
