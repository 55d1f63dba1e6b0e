# =============================================================================
# dv/regs/tests.mk : register block bench
# =============================================================================

TESTS += regs_unit

regs_unit_TOP   := tb_flw_regs
regs_unit_F     := rtl/regs/flw_regs.f dv/regs/tb_flw_regs.f
regs_unit_C     :=
regs_unit_ARGS  :=
regs_unit_SEEDS := 1 2
