# =============================================================================
# dv/eq/tests.mk : equalizer benches, reference in the bench and C model
# =============================================================================

TESTS += eq_directed

eq_directed_TOP   := tb_flw_eq
eq_directed_F     := rtl/eq/flw_eq.f dv/eq/tb_flw_eq.f
eq_directed_C     :=
eq_directed_ARGS  :=
eq_directed_SEEDS := 1 2 3

# Adaptation trajectories over whole sectors against the C model
TESTS += eq_lms

eq_lms_TOP   := tb_flw_eq_lms
eq_lms_F     := rtl/eq/flw_eq.f dv/eq/tb_flw_eq_lms.f
eq_lms_C     := model/flw_dpi_eq.c model/flw_eq_lms.c model/flw_eq.c
eq_lms_ARGS  :=
eq_lms_SEEDS := 1 2
