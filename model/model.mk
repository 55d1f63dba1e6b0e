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

# Error-rate runs, SNR in dB of the plant description
ERRATE_SECTORS       ?= 3000
ERRATE_SEED          ?= 1
ERRATE_JOBS          ?= 2
ERRATE_TARGET        ?= 1e-2
ERRATE_ZONE          ?= 7
ERRATE_FIXED_SNRS    ?= 4.4 4.5 4.6
ERRATE_FLOAT_SNRS    ?= 2.6 2.65 2.7 2.75
ERRATE_FIXED_ARGS    ?= --path frontend --zone $(ERRATE_ZONE) --load 1
ERRATE_FLOAT_ARGS    ?= --path ideal --passes 1 --round-iters 50 --total-iters 50
ERRATE_BITRATE_SNRS  ?= 5.25 5.30 5.35 5.40 5.45
ERRATE_BITRATE_ARGS  ?= --path bitrate --passes 1 --round-iters 50 --total-iters 50
ERRATE_KDEC_SNR      ?= 2.7
ERRATE_KDEC_VALUES   ?= 0 2 4 6 8 10 12 14
ERRATE_KDEC_ARGS     ?= --path ideal --passes 3 --round-iters 10 --total-iters 30

.PHONY: model-test model-tables model-tables-check model-float-check model-rfe-slip model-rfe-scurve \
        errate errate-bitrate errate-kdec model-eq-loops

# ============================================================================
# Builds
# ============================================================================

$(MODEL_BUILD)/errate_fixed: model/flw_errate.c $(MODEL_DEPS) model/flw_rfe.c model/flw_rfe.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ model/flw_errate.c model/flw_rfe.c $(MODEL_SRC) -lm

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

# The slip count includes the front-end model's source to read its state
$(MODEL_BUILD)/rfe_slip: model/flw_rfe_slip.c model/flw_rfe_track.h $(RFE_DEPS) $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -D_DEFAULT_SOURCE -Imodel -o $@ model/flw_rfe_slip.c \
	  $(MODEL_SRC) model/flw_eq_lms.c -lm

$(MODEL_BUILD)/libflw_float.so: $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -fPIC -shared -o $@ $(MODEL_SRC) -lm

# ============================================================================
# Checks
# ============================================================================

model-test: $(MODEL_BUILD)/model_test_fixed $(MODEL_BUILD)/model_test_float $(MODEL_BUILD)/rfe_test \
            $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float
	$(MODEL_BUILD)/model_test_fixed
	$(MODEL_BUILD)/model_test_float
	$(MODEL_BUILD)/rfe_test
	$(MODEL_BUILD)/errate_fixed --path frontend --load 1 --snr 30 --sectors 3 --max-failures 0
	$(MODEL_BUILD)/errate_float --path ideal --snr 30 --sectors 2 --max-failures 0

# Rewrites the committed C header of the code tables
model-tables:
	$(PYTHON) -P model/gen_code_tables.py

model-tables-check:
	$(PYTHON) -P model/gen_code_tables.py --check

# Acquisition errors and cycle slips at 5.9 dB, outside CI
RFE_SLIP_SNR    ?= 5.9
RFE_SLIP_TRACKS ?= 40

model-rfe-slip: $(MODEL_BUILD)/rfe_slip
	for zone in 0 7; do for offset in 0.002 -0.002; do \
	  $(MODEL_BUILD)/rfe_slip $$zone $$offset $(RFE_SLIP_SNR) $(RFE_SLIP_TRACKS) 1 || exit 1; \
	done; done

# Detector S-curve with the loop held open, outside CI
RFE_SCURVE_SECTORS ?= 8

$(MODEL_BUILD)/rfe_scurve: model/flw_rfe_scurve.c model/flw_rfe_track.h $(RFE_DEPS) $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -D_DEFAULT_SOURCE -Imodel -o $@ model/flw_rfe_scurve.c \
	  $(MODEL_SRC) model/flw_eq_lms.c -lm

model-rfe-scurve: $(MODEL_BUILD)/rfe_scurve
	for zone in 0 7; do for offset in 0 48; do \
	  $(MODEL_BUILD)/rfe_scurve $$zone $(RFE_SLIP_SNR) $$offset $(RFE_SCURVE_SECTORS) || exit 1; \
	done; done

# Equalizer adaptation against the front-end loops, outside CI. With
# EQ_LOOPS_KEEP=1 the detector offset stays in the loop while adapting.
EQ_LOOPS_SECTORS ?= 6
EQ_LOOPS_SEED    ?= 1
EQ_LOOPS_KEEP    ?= 0

$(MODEL_BUILD)/eq_loops: model/flw_eq_loops.c model/flw_rfe_track.h $(RFE_DEPS) $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -D_DEFAULT_SOURCE -Imodel -o $@ model/flw_eq_loops.c \
	  $(MODEL_SRC) model/flw_eq_lms.c -lm

model-eq-loops: $(MODEL_BUILD)/eq_loops
	status=0; for pw50 in 0.9 1.15; do for zone in 0 7; do for offset in 0.001 -0.001; do \
	  $(MODEL_BUILD)/eq_loops $$zone $$offset $$pw50 $(EQ_LOOPS_SECTORS) $(EQ_LOOPS_SEED) \
	    $(EQ_LOOPS_KEEP) || status=1; \
	done; done; done; exit $$status

model-float-check: $(MODEL_BUILD)/libflw_float.so
	$(PYTHON) -P model/py/flw_float_check.py --lib $<

# One run line per point, at most ERRATE_JOBS at once
define errate_runs
	@rm -f $(1)
	@printf '%s\n' $(2) | xargs -P $(ERRATE_JOBS) -I{} sh -c '{} >> $(1) || echo "run failed: {}" >> $(1)'
endef

# Fixed point through the front end against the float model on ideal samples
errate: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float
	$(call errate_runs,$(MODEL_BUILD)/errate.txt,\
	  $(foreach snr,$(ERRATE_FIXED_SNRS),"$(MODEL_BUILD)/errate_fixed --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_FIXED_ARGS)") \
	  $(foreach snr,$(ERRATE_FLOAT_SNRS),"$(MODEL_BUILD)/errate_float --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_FLOAT_ARGS)"))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --fixed fixed-frontend-zone$(ERRATE_ZONE) \
	  --float float-ideal $(MODEL_BUILD)/errate.txt

# Both models on bit-rate samples of the plant, without the front end
errate-bitrate: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float
	$(call errate_runs,$(MODEL_BUILD)/errate_bitrate.txt,\
	  $(foreach snr,$(ERRATE_BITRATE_SNRS),"$(MODEL_BUILD)/errate_fixed --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_BITRATE_ARGS)" \
	    "$(MODEL_BUILD)/errate_float --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_BITRATE_ARGS)"))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --fixed fixed-bitrate \
	  --float float-bitrate $(MODEL_BUILD)/errate_bitrate.txt

# Share of the decoder extrinsic on later passes, float model, same sectors
errate-kdec: $(MODEL_BUILD)/errate_float
	$(call errate_runs,$(MODEL_BUILD)/errate_kdec.txt,\
	  $(foreach k,$(ERRATE_KDEC_VALUES),"$(MODEL_BUILD)/errate_float --snr $(ERRATE_KDEC_SNR) --k-dec $(k) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_KDEC_ARGS)"))
	@sort -t' ' -k22,22n $(MODEL_BUILD)/errate_kdec.txt
	@! grep -q "run failed" $(MODEL_BUILD)/errate_kdec.txt
