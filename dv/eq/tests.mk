# =============================================================================
# dv/eq/tests.mk : equalizer bench against a reference in the bench
# =============================================================================

TESTS += eq_directed

eq_directed_TOP   := tb_flw_eq
eq_directed_F     := rtl/eq/flw_eq.f dv/eq/tb_flw_eq.f
eq_directed_C     :=
eq_directed_ARGS  :=
eq_directed_SEEDS := 1 2 3
