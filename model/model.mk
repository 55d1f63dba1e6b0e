# =============================================================================
# model.mk : C reference model builds, float checks and error-rate runner
# =============================================================================

BUILD        ?= build
PYTHON       ?= python3
MODEL_BUILD  ?= $(BUILD)/model
MODEL_CC     ?= gcc
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra

MODEL_SRC  := model/flw_det.c model/flw_ldpc.c model/flw_fmt.c model/flw_plant.c \
              model/flw_code.c model/flw_crc.c model/flw_encoder.c model/flw_eq.c
MODEL_DEPS := $(MODEL_SRC) model/flw_model.h model/flw_code_tables.h

# Error-rate points, in dB of 1 / sigma at the detector input
ERRATE_SNRS        ?= 5.0 5.2 5.4 5.6 5.8 6.0
ERRATE_SECTORS     ?= 200
ERRATE_SEED        ?= 1
ERRATE_JOBS        ?= 4
ERRATE_FIXED_ARGS  ?= --passes 1 --round-iters 50 --total-iters 50
ERRATE_FLOAT_ARGS  ?= --passes 1 --round-iters 50 --total-iters 50
ERRATE_TARGET      ?= 1e-2

.PHONY: model-test model-tables model-tables-check model-float-check errate

# ============================================================================
# Builds
# ============================================================================

$(MODEL_BUILD)/errate_fixed: model/flw_errate.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ model/flw_errate.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/errate_float: model/flw_errate.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -o $@ model/flw_errate.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/model_test_fixed: model/flw_model_test.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ model/flw_model_test.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/model_test_float: model/flw_model_test.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -o $@ model/flw_model_test.c $(MODEL_SRC) -lm

RFE_SRC  := model/flw_rfe.c model/flw_eq.c model/flw_eq_lms.c
RFE_DEPS := $(RFE_SRC) model/flw_rfe.h model/flw_eq_lms.h model/flw_model.h

$(MODEL_BUILD)/rfe_test: model/flw_rfe_test.c $(RFE_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -D_DEFAULT_SOURCE -o $@ model/flw_rfe_test.c $(RFE_SRC) -lm

$(MODEL_BUILD)/libflw_float.so: $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -fPIC -shared -o $@ $(MODEL_SRC) -lm

# ============================================================================
# Checks
# ============================================================================

model-test: $(MODEL_BUILD)/model_test_fixed $(MODEL_BUILD)/model_test_float $(MODEL_BUILD)/rfe_test
	$(MODEL_BUILD)/model_test_fixed
	$(MODEL_BUILD)/model_test_float
	$(MODEL_BUILD)/rfe_test

# Rewrites the committed C header of the code tables
model-tables:
	$(PYTHON) model/gen_code_tables.py

model-tables-check:
	$(PYTHON) model/gen_code_tables.py --check

model-float-check: $(MODEL_BUILD)/libflw_float.so
	$(PYTHON) model/py/flw_float_check.py --lib $<

# Fixed against float sector failure rate, each point a separate process
errate: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float
	@rm -f $(MODEL_BUILD)/errate.txt
	@for snr in $(ERRATE_SNRS); do \
	  echo "$(MODEL_BUILD)/errate_fixed --snr $$snr --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_FIXED_ARGS)"; \
	  echo "$(MODEL_BUILD)/errate_float --snr $$snr --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_FLOAT_ARGS)"; \
	done | xargs -P $(ERRATE_JOBS) -I{} sh -c '{} >> $(MODEL_BUILD)/errate.txt || echo "run failed: {}" >> $(MODEL_BUILD)/errate.txt'
	$(PYTHON) model/py/errate_gap.py --target $(ERRATE_TARGET) $(MODEL_BUILD)/errate.txt
