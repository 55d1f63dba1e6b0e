# =============================================================================
# tests.mk : merge engine unit bench
# =============================================================================

# Sessions, spans, shifted rows, counts at their limit, random passes and a
# reset in mid-pass, against the C model's row merge
TESTS += buf_merge

buf_merge_TOP   := tb_flw_buf_merge
buf_merge_F     := dv/buf/tb_flw_buf_merge.f
buf_merge_C     := model/flw_dpi_avg.c model/flw_avg.c
buf_merge_ARGS  := +test=all
buf_merge_SEEDS := 1 2 3 4 5 6 7 8

# Merge passes through flw_buf's arrays, with another slot written and read
# while the engine runs
TESTS += buf_route

buf_route_TOP   := tb_flw_buf_route
buf_route_F     := dv/buf/tb_flw_buf_route.f
buf_route_C     := model/flw_dpi_avg.c model/flw_avg.c
buf_route_ARGS  :=
buf_route_SEEDS := 1 2 3 4 5 6 7 8
