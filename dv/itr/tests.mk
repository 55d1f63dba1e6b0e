# =============================================================================
# dv/itr/tests.mk : timing recovery bench
# =============================================================================

TESTS += itr_acquisition

itr_acquisition_TOP   := tb_flw_itr
itr_acquisition_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr.f
itr_acquisition_C     :=
itr_acquisition_ARGS  :=
itr_acquisition_SEEDS := 1 2

TESTS += itr_interp_band

itr_interp_band_TOP   := tb_flw_itr_interp
itr_interp_band_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr_interp.f
itr_interp_band_C     :=
itr_interp_band_ARGS  :=
itr_interp_band_SEEDS := 1 2

TESTS += itr_loop_delay

itr_loop_delay_TOP   := tb_flw_itr
itr_loop_delay_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr.f
itr_loop_delay_C     := -GLOOP_DELAY_TEST=1
itr_loop_delay_ARGS  :=
itr_loop_delay_SEEDS := 1 2

TESTS += itr_cordic

itr_cordic_TOP   := tb_flw_itr_cordic
itr_cordic_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr_cordic.f
itr_cordic_C     :=
itr_cordic_ARGS  :=
itr_cordic_SEEDS := 1

TESTS += itr_range

itr_range_TOP   := tb_flw_itr
itr_range_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr.f
itr_range_C     := -GRANGE_TEST=1
itr_range_ARGS  :=
itr_range_SEEDS := 1 2

TESTS += itr_reset_edge

itr_reset_edge_TOP   := tb_flw_itr
itr_reset_edge_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr.f
itr_reset_edge_C     := -GRESET_EDGE_TEST=1
itr_reset_edge_ARGS  :=
itr_reset_edge_SEEDS := 1 2 3 4 5 6 7 8

TESTS += itr_zone_write

itr_zone_write_TOP   := tb_flw_itr
itr_zone_write_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr.f
itr_zone_write_C     := -GZONE_WRITE_TEST=1
itr_zone_write_ARGS  :=
itr_zone_write_SEEDS := 1 2

TESTS += itr_new_after_hold

itr_new_after_hold_TOP   := tb_flw_itr
itr_new_after_hold_F     := rtl/itr/flw_itr.f dv/itr/tb_flw_itr.f
itr_new_after_hold_C     := -GNEW_AFTER_HOLD_TEST=1
itr_new_after_hold_ARGS  :=
itr_new_after_hold_SEEDS := 1 2 3
