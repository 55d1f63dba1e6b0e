# =============================================================================
# dv/fe/tests.mk : front-end directed bench
# =============================================================================

TESTS += fe_directed

fe_directed_TOP   := tb_flw_fe
fe_directed_F     := rtl/fe/flw_fe.f dv/fe/tb_flw_fe.f
fe_directed_C     :=
fe_directed_ARGS  :=
fe_directed_SEEDS := 1 2 3
