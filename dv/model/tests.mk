# =============================================================================
# dv/model/tests.mk : units against the C reference model
# =============================================================================

TESTS += model_det model_det_stop model_ldpc

MODEL_C := model/flw_dpi_rd.c model/flw_det.c model/flw_ldpc.c model/flw_fmt.c \
           model/flw_plant.c model/flw_code.c model/flw_crc.c model/flw_encoder.c

model_det_TOP   := tb_model_det
model_det_F     := rtl/det/flw_det.f dv/model/tb_model_det.f
model_det_C     := $(MODEL_C)
model_det_ARGS  :=
model_det_SEEDS := 1 2 3

# i_stop in mid-pass, apart from model_det so that its known failure hides no
# field check
model_det_stop_TOP   := tb_model_det
model_det_stop_F     := $(model_det_F)
model_det_stop_C     := $(MODEL_C)
model_det_stop_ARGS  := +stop
model_det_stop_SEEDS := 1 2 3

model_ldpc_TOP   := tb_model_ldpc
model_ldpc_F     := rtl/ldpc/flw_ldpc.f dv/model/tb_model_ldpc.f
model_ldpc_C     := $(MODEL_C)
model_ldpc_ARGS  :=
model_ldpc_SEEDS := 1 2 3

# One build serves both detector tests
model_det_stop_BIN := model_det
