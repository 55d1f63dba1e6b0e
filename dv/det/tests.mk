# =============================================================================
# tests.mk : detector unit bench
# =============================================================================

# One build runs every pass list (first, later, erasure, stop) per seed
TESTS += det_unit

det_unit_TOP   := tb_flw_det
det_unit_F     := dv/det/tb_flw_det.f
det_unit_C     :=
det_unit_ARGS  := +test=all
det_unit_SEEDS := 1 2 3
