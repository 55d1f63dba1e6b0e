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
buf_merge_SEEDS := 1 2 3
