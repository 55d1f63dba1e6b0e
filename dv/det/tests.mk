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

# Training passes: back-to-back updates of one pattern, passes, stop, load
# and reset, against the trainer model of the bench
TESTS += det_train

det_train_TOP   := tb_flw_det_train
det_train_F     := dv/det/tb_flw_det_train.f
det_train_C     := model/flw_dpi_train.c model/flw_train.c
det_train_ARGS  := +test=all
det_train_SEEDS := 1 2 3
