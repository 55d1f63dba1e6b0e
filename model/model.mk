# =============================================================================
# model.mk : C reference model builds, float checks and error-rate runner
# =============================================================================

BUILD        ?= build
PYTHON       ?= python3
MODEL_BUILD  ?= $(BUILD)/model
MODEL_CC     ?= gcc
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra

MODEL_SRC  := model/flw_det.c model/flw_ldpc.c model/flw_fmt.c model/flw_plant.c model/flw_avg.c \
              model/flw_code.c model/flw_crc.c model/flw_encoder.c model/flw_eq.c model/flw_train.c
MODEL_DEPS := $(MODEL_SRC) model/flw_model.h model/flw_code_tables.h model/flw_train.h

# Error-rate runs, SNR in dB of the plant description
ERRATE_SECTORS       ?= 3000
ERRATE_CHAIN_SECTORS ?= $(ERRATE_SECTORS)
ERRATE_SEED          ?= 1
ERRATE_JOBS          ?= 2
ERRATE_TARGET        ?= 1e-2
ERRATE_ZONES         ?= 0 7
ERRATE_FIXED_SNRS_0  ?= 3.1 3.3 3.5
ERRATE_FIXED_SNRS_7  ?= 3.75 3.82 3.9
ERRATE_CHAIN_SNRS_0  ?= 3.5 3.7
ERRATE_CHAIN_SNRS_7  ?= 3.62 3.7
ERRATE_FLOAT_ARGS    ?= --path ideal --passes 1 --round-iters 50 --total-iters 50
ERRATE_CHAIN_ARGS    ?= --passes 1 --round-iters 50 --total-iters 50

# Drive settings: calibrated, reset, or ctle (the chosen CTLE codes with the
# reset equalizer). The CTLE code of each zone is the
# choice of make errate-ctle. The equalizer and target adapt over training
# sectors at ERRATE_TRAIN_SNR, first at the reset steps and then at steps
# 16 times smaller, and are frozen for the measured sectors.
ERRATE_SETTINGS      ?= calibrated
ERRATE_CTLE_0        ?= 10
ERRATE_CTLE_1        ?= 6
ERRATE_CTLE_2        ?= 6
ERRATE_CTLE_3        ?= 6
ERRATE_CTLE_4        ?= 6
ERRATE_CTLE_5        ?= 6
ERRATE_CTLE_6        ?= 6
ERRATE_CTLE_7        ?= 3
ERRATE_TRAIN_SNR     ?= 5.06
ERRATE_TRAIN_ARGS    ?= --train 6 --train-fine 12 --fine-step 4 --train-snr $(ERRATE_TRAIN_SNR)

# CTLE sweep, all 16 codes of each zone with training. The SNR of a zone lies
# a little above the point where the back-to-back load gives way and nearly
# every sector fails, about 3.1 dB in zone 0 and 4.1 dB in zone 7.
ERRATE_CTLE_ZONES    ?= 7 0 1 2 3 4 5 6
ERRATE_CTLE_SECTORS  ?= 300
ERRATE_CTLE_SNR_0    ?= 3.35
ERRATE_CTLE_SNR_1    ?= 3.49
ERRATE_CTLE_SNR_2    ?= 3.62
ERRATE_CTLE_SNR_3    ?= 3.76
ERRATE_CTLE_SNR_4    ?= 3.89
ERRATE_CTLE_SNR_5    ?= 4.03
ERRATE_CTLE_SNR_6    ?= 4.16
ERRATE_CTLE_SNR_7    ?= 4.3
ERRATE_CTLE_OUT      ?= $(MODEL_BUILD)/errate_ctle.txt
ERRATE_BITRATE_SNRS  ?= 5.25 5.30 5.35 5.40 5.45
ERRATE_BITRATE_ARGS  ?= --path bitrate --passes 1 --round-iters 50 --total-iters 50
ERRATE_KNOWN_PHASE   ?= 0.37
ERRATE_KNOWN_SNRS_0  ?= 2.8 2.9 3.0 3.1
ERRATE_KNOWN_SNRS_7  ?= 4.1 4.2 4.3 4.4
ERRATE_KDEC_SNR      ?= 2.7
ERRATE_KDEC_VALUES   ?= 0 2 4 6 8 10 12 14
ERRATE_KDEC_ARGS     ?= --path ideal --passes 3 --round-iters 10 --total-iters 30

# Error-rate budget, stage by stage. Stages 1 to 6 run alone on
# BUDGET_SECTORS a point, stages 7 to 10 on BUDGET_LOOP_SECTORS and the
# floating-point chain of stage 11 on BUDGET_CHAIN_SECTORS.
BUDGET_SECTORS       ?= 600
BUDGET_LOOP_SECTORS  ?= $(ERRATE_SECTORS)
BUDGET_CHAIN_SECTORS ?= $(ERRATE_CHAIN_SECTORS)
BUDGET_ZONES         ?= 0 7
BUDGET_STAGES        ?= 1 2 3 4 5 6 7 8 9 10 11
BUDGET_PHASE         ?= 0.37
BUDGET_SNRS_1   ?= 2.65 2.7 2.72 2.75
BUDGET_SNRS_2_0 ?= 2.65 2.7 2.72 2.75
BUDGET_SNRS_2_7 ?= 3.2 3.35 3.4 3.44 3.47 3.52
BUDGET_SNRS_3_0 ?= 2.68 2.72 2.76
BUDGET_SNRS_3_7 ?= 3.96 4.0 4.04
BUDGET_SNRS_4_0 ?= 2.81 2.85 2.89
BUDGET_SNRS_4_7 ?= 4.01 4.05 4.09
BUDGET_SNRS_5_0 ?= 2.84 2.92
BUDGET_SNRS_5_7 ?= 4.03 4.11 4.15 4.18
BUDGET_SNRS_6_0 ?= 2.85 2.89 2.92 2.95
BUDGET_SNRS_6_7 ?= 4.05 4.15 4.19 4.23
BUDGET_SNRS_7_0 ?= 3.2 3.5 3.9
BUDGET_SNRS_7_7 ?= 4.3 4.5 4.8
BUDGET_SNRS_8_0 ?= 3.2 3.4 3.6 3.9
BUDGET_SNRS_8_7 ?= 4.4 4.5 4.6 4.7
BUDGET_SNRS_9_0 ?= 2.9 3.1 3.3
BUDGET_SNRS_9_7 ?= 4.1 4.25 4.4
BUDGET_SNRS_10_0 ?= $(ERRATE_FIXED_SNRS_0)
BUDGET_SNRS_10_7 ?= $(ERRATE_FIXED_SNRS_7)
BUDGET_SNRS_11_0 ?= $(ERRATE_CHAIN_SNRS_0)
BUDGET_SNRS_11_7 ?= $(ERRATE_CHAIN_SNRS_7)

CTLE_CODES := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15

# ITR_CFG and ITR_TAPS other than the reset values, for every run of the
# front-end model
ifneq ($(RFE_ITR_CFG),)
export FLW_ITR_CFG := $(RFE_ITR_CFG)
endif
ifneq ($(RFE_ITR_TAPS),)
export FLW_ITR_TAPS := $(RFE_ITR_TAPS)
endif

.PHONY: model-test model-tables model-tables-check model-float-check model-rfe-slip model-rfe-scurve \
        model-rfe-draws model-rfe-hold errate-known errate errate-bitrate errate-kdec \
        errate-budget errate-train model-eq-loops errate-live errate-ctle errate-chain-predictors \
        errate-avg

# ============================================================================
# Builds
# ============================================================================

# The fixed-point runner adapts the equalizer through the adaptation model
ADAPT_SRC  := model/flw_errate_lms.c model/flw_eq_lms.c
ADAPT_DEPS := $(ADAPT_SRC) model/flw_errate_lms.h model/flw_eq_lms.h model/flw_rfe.c model/flw_rfe.h

$(MODEL_BUILD)/errate_fixed: model/flw_errate.c $(MODEL_DEPS) $(ADAPT_DEPS) model/flw_rfe_draw.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_ADAPT -Imodel -o $@ model/flw_errate.c $(ADAPT_SRC) \
	  $(MODEL_SRC) -lm

$(MODEL_BUILD)/errate_float: model/flw_errate.c $(MODEL_DEPS) model/flw_rfe.c model/flw_rfe.h \
                             model/flw_rfe_draw.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -o $@ model/flw_errate.c model/flw_rfe.c $(MODEL_SRC) -lm

# Floating-point build of the whole read chain
$(MODEL_BUILD)/errate_chain: model/flw_errate.c $(MODEL_DEPS) model/flw_rfe.c model/flw_rfe.h \
                             model/flw_rfe_draw.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -DFLW_RFE_FLOAT -o $@ model/flw_errate.c model/flw_rfe.c \
	  $(MODEL_SRC) -lm

$(MODEL_BUILD)/model_test_fixed: model/flw_model_test.c model/flw_dpi_avg.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ model/flw_model_test.c model/flw_dpi_avg.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/model_test_float: model/flw_model_test.c model/flw_dpi_avg.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -o $@ model/flw_model_test.c model/flw_dpi_avg.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/model_test_chain: model/flw_model_test.c model/flw_dpi_avg.c $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -DFLW_RFE_FLOAT -o $@ model/flw_model_test.c model/flw_dpi_avg.c $(MODEL_SRC) -lm

RFE_SRC  := model/flw_rfe.c model/flw_eq.c model/flw_eq_lms.c
RFE_DEPS := $(RFE_SRC) model/flw_rfe.h model/flw_eq_lms.h model/flw_model.h

# Measurement options of the front-end checks and runners only, never of the
# library that the testbenches load (-DFLW_RFE_IMAGE takes the tone's image off
# the acquisition windows). A change does not rebuild, so give such a build a
# BUILD folder of its own.
RFE_OPTIONS ?=

$(MODEL_BUILD)/rfe_test: model/flw_rfe_test.c $(RFE_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) $(RFE_OPTIONS) -D_DEFAULT_SOURCE -o $@ model/flw_rfe_test.c $(RFE_SRC) -lm

# The slip count includes the front-end model's source to read its state
$(MODEL_BUILD)/rfe_slip: model/flw_rfe_slip.c model/flw_rfe_track.h model/flw_rfe_draw.h \
                         $(RFE_DEPS) $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) $(RFE_OPTIONS) -D_DEFAULT_SOURCE -Imodel -o $@ model/flw_rfe_slip.c \
	  $(MODEL_SRC) model/flw_eq_lms.c -lm

$(MODEL_BUILD)/libflw_float.so: $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DFLW_FLOAT -fPIC -shared -o $@ $(MODEL_SRC) -lm

# ============================================================================
# Checks
# ============================================================================

# Track 78 of the zone 7 slip run at +0.2% and 4.87 dB holds a sector whose
# decisions ahead of the timing load come within SYNC_THR of SM2 in the
# preamble, so FLW_SLIP_NONE fails the run if that sector loses its data start.
model-test: $(MODEL_BUILD)/model_test_fixed $(MODEL_BUILD)/model_test_float $(MODEL_BUILD)/rfe_test \
            $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float $(MODEL_BUILD)/model_test_chain \
            $(MODEL_BUILD)/errate_chain $(MODEL_BUILD)/rfe_slip
	$(MODEL_BUILD)/model_test_fixed
	$(MODEL_BUILD)/model_test_float
	$(MODEL_BUILD)/model_test_chain
	$(MODEL_BUILD)/rfe_test
	$(foreach zone,0 7,$(foreach offset,0.002 -0.002,$(MODEL_BUILD)/rfe_slip $(zone) $(offset) 30 1 1$(newline)))
	FLW_SLIP_NONE=1 $(MODEL_BUILD)/rfe_slip 7 0.002 4.87 1 78 928
	$(MODEL_BUILD)/errate_fixed --path frontend --load 1 --snr 30 --sectors 3 --max-failures 0
	$(MODEL_BUILD)/errate_float --path ideal --snr 30 --sectors 2 --max-failures 0
	$(MODEL_BUILD)/errate_fixed --path frontend --load 1 --snr 30 --sectors 2 --max-failures 0 \
	  --train-sectors 2 --jitter-share 0.5
	$(foreach zone,0 7,$(MODEL_BUILD)/errate_fixed --path frontend --zone $(zone) --load 1 --timing known \
	  --phase $(ERRATE_KNOWN_PHASE) --snr 30 --sectors 2 --max-failures 0$(newline))
	$(foreach zone,0 7,$(foreach stage,2 3 4 5 6 7 8, \
	  $(call budget_run,$(stage),$(zone)) --snr 30 --sectors 2 --max-failures 0$(newline)))
	$(MODEL_BUILD)/errate_fixed --path frontend --zone 7 --ctle 3 --train 1 --train-fine 1 --snr 30 \
	  --sectors 0 --taps-out $(MODEL_BUILD)/errate_taps_test.txt
	$(MODEL_BUILD)/errate_fixed --path frontend --load 1 --zone 7 --ctle 3 \
	  --taps $(MODEL_BUILD)/errate_taps_test.txt --snr 30 --sectors 2 --max-failures 0
	$(MODEL_BUILD)/errate_fixed --path frontend --load 1 --zone 7 --ctle 3 \
	  --taps $(MODEL_BUILD)/errate_taps_test.txt --adapt 1 --snr 30 --sectors 2 --max-failures 0
	$(foreach zone,0 7,$(MODEL_BUILD)/errate_chain --path frontend --zone $(zone) $(ERRATE_CHAIN_ARGS) \
	  --snr 30 --sectors 3 --max-failures 0$(newline))
	$(MODEL_BUILD)/errate_chain --path frontend --zone 7 --ctle 3 --taps $(MODEL_BUILD)/errate_taps_test.txt \
	  $(ERRATE_CHAIN_ARGS) --snr 30 --sectors 2 --max-failures 0
	$(foreach zone,0 7,$(MODEL_BUILD)/errate_fixed --path frontend --zone $(zone) --reads 2 --snr 30 \
	  --sectors 2 --max-failures 0$(newline))
	$(MODEL_BUILD)/errate_fixed --path frontend --zone 0 --reads 2 --jitter-share 0.5 --snr 30 --sectors 2 \
	  --max-failures 0
	$(MAKE) --no-print-directory MODEL_BUILD=$(MODEL_BUILD) errate-ctle ERRATE_CTLE_ZONES=7 \
	  ERRATE_CTLE_SECTORS=1 ERRATE_CTLE_SNR_7=30 ERRATE_TRAIN_ARGS="--train 1 --train-fine 1" \
	  ERRATE_CTLE_OUT=$(MODEL_BUILD)/errate_ctle_test.txt

# Rewrites the committed C header of the code tables
model-tables:
	$(PYTHON) -P model/gen_code_tables.py

model-tables-check:
	$(PYTHON) -P model/gen_code_tables.py --check

# Acquisition errors and cycle slips at 5.9 dB, outside CI. RFE_SLIP_GAP is
# the unwritten gap between sectors in bits (64 where they are back to back).
RFE_SLIP_SNR    ?= 5.9
RFE_SLIP_TRACKS ?= 40
RFE_SLIP_ZONES   ?= 0 7
RFE_SLIP_OFFSETS ?= 0.002 -0.002
RFE_SLIP_GAP     ?= 928

model-rfe-slip: $(MODEL_BUILD)/rfe_slip
	for zone in $(RFE_SLIP_ZONES); do for offset in $(RFE_SLIP_OFFSETS); do \
	  $(MODEL_BUILD)/rfe_slip $$zone $$offset $(RFE_SLIP_SNR) $(RFE_SLIP_TRACKS) 1 $(RFE_SLIP_GAP) || exit 1; \
	done; done

# Every slipped sector of an error-rate point and of the slip runs, replayed
# with the same data, phase and offset at RFE_DRAWS_REPLAY and sorted by
# cause, outside CI. A slip that comes back at the last SNR fails the target.
RFE_DRAWS_SNR    ?= 4.6
RFE_DRAWS_REPLAY ?= 5.9 8 12

model-rfe-draws: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/rfe_slip
	@rm -f $(MODEL_BUILD)/rfe_draws_errate.txt $(MODEL_BUILD)/rfe_draws_slip.txt
	$(MODEL_BUILD)/errate_fixed --snr $(RFE_DRAWS_SNR) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) \
	  $(ERRATE_FIXED_ARGS) --draws $(MODEL_BUILD)/rfe_draws_errate.txt
	for zone in 0 7; do for offset in 0.002 -0.002; do \
	  FLW_SLIP_DRAWS=$(MODEL_BUILD)/rfe_draws_slip.txt \
	    $(MODEL_BUILD)/rfe_slip $$zone $$offset $(RFE_SLIP_SNR) $(RFE_SLIP_TRACKS) 1 || exit 1; \
	done; done
	$(PYTHON) -P model/py/rfe_draws.py --errate $(MODEL_BUILD)/errate_fixed --slip $(MODEL_BUILD)/rfe_slip \
	  --snrs $(RFE_DRAWS_REPLAY) --jobs $(ERRATE_JOBS) --tmp $(MODEL_BUILD) \
	  $(MODEL_BUILD)/rfe_draws_errate.txt $(MODEL_BUILD)/rfe_draws_slip.txt

# Slips with every sector's refined frequency error set to each of
# RFE_HOLD_ERRORS percent, at RFE_HOLD_SNR_0 and RFE_HOLD_SNR_7 dB, outside CI
RFE_HOLD_ERRORS ?= 0.1 0.15 0.2
RFE_HOLD_SNR_0  ?= 3.69
RFE_HOLD_SNR_7  ?= 4.56
RFE_HOLD_TRACKS ?= 20

model-rfe-hold: $(MODEL_BUILD)/rfe_slip
	for zone in 0 7; do for error in $(RFE_HOLD_ERRORS); do for sign in + -; do \
	  printf 'refined error %s%s%%, ' $$sign $$error; \
	  FLW_SLIP_REFINED="all $$sign$$error" $(MODEL_BUILD)/rfe_slip $$zone $${sign}0.002 \
	    $$(if [ $$zone = 0 ]; then echo $(RFE_HOLD_SNR_0); else echo $(RFE_HOLD_SNR_7); fi) \
	    $(RFE_HOLD_TRACKS) 1 || exit 1; \
	done; done; done

# Detector S-curve with the loop held open, outside CI
RFE_SCURVE_SECTORS ?= 8
RFE_SCURVE_CFG     ?=

$(MODEL_BUILD)/rfe_scurve: model/flw_rfe_scurve.c model/flw_rfe_track.h $(RFE_DEPS) $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -D_DEFAULT_SOURCE -Imodel -o $@ model/flw_rfe_scurve.c \
	  $(MODEL_SRC) model/flw_eq_lms.c -lm

model-rfe-scurve: $(MODEL_BUILD)/rfe_scurve
	for zone in 0 7; do \
	  $(MODEL_BUILD)/rfe_scurve $$zone $(RFE_SLIP_SNR) $(RFE_SCURVE_SECTORS) $(RFE_SCURVE_CFG) || exit 1; \
	done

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

# Settings arguments and the model-name suffix of a zone
errate_taps       = $(MODEL_BUILD)/errate_taps_zone$(1).txt
errate_calibrated = --ctle $(ERRATE_CTLE_$(1)) --taps $(call errate_taps,$(1))
errate_ctle       = --ctle $(ERRATE_CTLE_$(1))
errate_settings   = $(if $(filter calibrated,$(ERRATE_SETTINGS)),$(call errate_calibrated,$(1)),$(if \
                      $(filter ctle,$(ERRATE_SETTINGS)),$(call errate_ctle,$(1))))
ERRATE_SUFFIX     := $(if $(filter calibrated,$(ERRATE_SETTINGS)),-ctle-trained,$(if \
                       $(filter ctle,$(ERRATE_SETTINGS)),-ctle))
ERRATE_RUN        := --path frontend --seed $(ERRATE_SEED)

# Training of each zone's equalizer and target at its CTLE code
define errate_train_zones
	$(foreach zone,$(1),\
	  $(MODEL_BUILD)/errate_fixed --path frontend --zone $(zone) --ctle $(ERRATE_CTLE_$(zone)) \
	    --seed $(ERRATE_SEED) --snr $(ERRATE_TRAIN_SNR) $(ERRATE_TRAIN_ARGS) --sectors 0 \
	    --taps-out $(call errate_taps,$(zone))$(newline))
endef
errate_train = $(if $(filter calibrated,$(ERRATE_SETTINGS)),$(call errate_train_zones,$(1)))

# Fixed-point and floating-point builds of the read chain, each closed loop
# on its own plant with the same draws, at the same settings. The fixed point
# runs back to back under the scheduler. The floating point decodes each
# sector alone in one pass of 50 iterations, because a round that long does
# not fit the sector period and the scheduler would release most sectors.
errate: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_chain
	$(call errate_train,$(ERRATE_ZONES))
	$(call errate_runs,$(MODEL_BUILD)/errate.txt,$(foreach zone,$(ERRATE_ZONES),\
	  $(foreach snr,$(ERRATE_FIXED_SNRS_$(zone)),"$(MODEL_BUILD)/errate_fixed --zone $(zone) --snr $(snr) --sectors $(ERRATE_SECTORS) $(ERRATE_RUN) --load 1 $(call errate_settings,$(zone))") \
	  $(foreach snr,$(ERRATE_CHAIN_SNRS_$(zone)),"$(MODEL_BUILD)/errate_chain --zone $(zone) --snr $(snr) --sectors $(ERRATE_CHAIN_SECTORS) $(ERRATE_RUN) $(ERRATE_CHAIN_ARGS) $(call errate_settings,$(zone))")))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --zones $(ERRATE_ZONES) \
	  --fixed fixed-frontend-zone{zone}$(ERRATE_SUFFIX) --float float-chain-zone{zone}$(ERRATE_SUFFIX) \
	  $(MODEL_BUILD)/errate.txt

# The fixed-point build with the equalizer and target adapting on from the
# trained values through the measured sectors
errate-live: $(MODEL_BUILD)/errate_fixed
	$(call errate_train,$(ERRATE_ZONES))
	$(call errate_runs,$(MODEL_BUILD)/errate_live.txt,$(foreach zone,$(ERRATE_ZONES),\
	  $(foreach snr,$(ERRATE_FIXED_SNRS_$(zone)),"$(MODEL_BUILD)/errate_fixed --zone $(zone) --snr $(snr) --sectors $(ERRATE_SECTORS) $(ERRATE_RUN) --load 1 $(call errate_settings,$(zone)) --adapt 1")))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --zones $(ERRATE_ZONES) \
	  --row "fixed point, adaptation live" fixed-frontend-zone{zone}$(ERRATE_SUFFIX)-live \
	  $(MODEL_BUILD)/errate_live.txt

# Choice of the CTLE code of each zone, outside CI
errate-ctle: $(MODEL_BUILD)/errate_fixed
	$(call errate_runs,$(ERRATE_CTLE_OUT),$(foreach zone,$(ERRATE_CTLE_ZONES),$(foreach code,$(CTLE_CODES),\
	  "$(MODEL_BUILD)/errate_fixed --zone $(zone) --ctle $(code) --snr $(ERRATE_CTLE_SNR_$(zone)) $(ERRATE_TRAIN_ARGS) --path frontend --load 1 --sectors $(ERRATE_CTLE_SECTORS) --seed $(ERRATE_SEED)")))
	$(PYTHON) -P model/py/errate_ctle.py $(ERRATE_CTLE_OUT)

# The floating-point chain in zone 7 at the reset settings with the predictor
# set that the fixed point trains at each SNR as in make errate-train, against
# the reset set on the same sectors, outside CI. The floating-point build
# cannot train, so the fixed point writes its set to a file and the chain
# reads it.
ERRATE_PRED_SNRS_7 ?= 4.0 4.15
errate_pred_set     = $(MODEL_BUILD)/errate_predictors_zone7_$(1).txt

errate-chain-predictors: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_chain
	$(foreach snr,$(ERRATE_PRED_SNRS_7),$(MODEL_BUILD)/errate_fixed $(TRAIN_ERRATE_ARGS) --zone 7 --snr $(snr) \
	  --sectors 1 --seed $(ERRATE_SEED) --train-sectors $(TRAIN_SECTORS) $(TRAIN_ARGS) --k-ext $(TRAIN_K_EXT) \
	  --k-ap $(TRAIN_K_AP) --predictors-out $(call errate_pred_set,$(snr)) > /dev/null$(newline))
	$(call errate_runs,$(MODEL_BUILD)/errate_chain_predictors.txt,$(foreach snr,$(ERRATE_PRED_SNRS_7),\
	  "$(MODEL_BUILD)/errate_chain --zone 7 --snr $(snr) --sectors $(ERRATE_CHAIN_SECTORS) $(ERRATE_RUN) $(ERRATE_CHAIN_ARGS)" \
	  "$(MODEL_BUILD)/errate_chain --zone 7 --snr $(snr) --sectors $(ERRATE_CHAIN_SECTORS) $(ERRATE_RUN) $(ERRATE_CHAIN_ARGS) --predictors $(call errate_pred_set,$(snr)) --k-ext $(TRAIN_K_EXT) --k-ap $(TRAIN_K_AP)"))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --zones 7 \
	  --row "floating-point chain, reset predictors" float-chain-zone{zone} \
	  --row "floating-point chain, trained predictors" float-chain-zone{zone}-predictors-kext$(TRAIN_K_EXT)-kap$(TRAIN_K_AP) \
	  $(MODEL_BUILD)/errate_chain_predictors.txt

# Fixed point through the front end with known timing, every output after the
# load placed ERRATE_KNOWN_PHASE bit after its cell start at the true frequency
errate-known: $(MODEL_BUILD)/errate_fixed
	$(call errate_runs,$(MODEL_BUILD)/errate_known.txt,\
	  $(foreach zone,0 7,$(foreach snr,$(ERRATE_KNOWN_SNRS_$(zone)),"$(MODEL_BUILD)/errate_fixed --path frontend --zone $(zone) --load 1 --timing known --phase $(ERRATE_KNOWN_PHASE) --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED)")))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --zones 0 7 \
	  --row "known timing" fixed-frontend-zone{zone}-known $(MODEL_BUILD)/errate_known.txt

# Both models on bit-rate samples of the plant, without the front end
errate-bitrate: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float
	$(call errate_runs,$(MODEL_BUILD)/errate_bitrate.txt,\
	  $(foreach snr,$(ERRATE_BITRATE_SNRS),"$(MODEL_BUILD)/errate_fixed --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_BITRATE_ARGS)" \
	    "$(MODEL_BUILD)/errate_float --snr $(snr) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_BITRATE_ARGS)"))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --fixed fixed-bitrate \
	  --float float-bitrate $(MODEL_BUILD)/errate_bitrate.txt

# ============================================================================
# Trained predictors
# ============================================================================

# Trained against reset predictors in zones 0 and 7, on the AWGN plant and on
# a plant that moves half of the noise power into transition jitter, outside
# CI. The trained runs first train on TRAIN_SECTORS sectors of their own at
# the point's SNR and then count the same sectors as the reset runs. The
# trained scales are 1.5 to 2 times the reset one, which multiplies the
# channel costs by 2.3 to 4, so the trained set is run with K_EXT lowered
# and K_AP raised by about that factor. K_EXT 2 would match the jitter plant
# better, but the extrinsic clamp of 255 then leaves the detector only
# magnitudes up to 8, and it failed more sectors than K_EXT 3. VAR_STEP is
# 10 rather than the reset 8, because the shorter average left trained
# scales up to 10% off the noise of their patterns.
TRAIN_SECTORS       ?= 20
TRAIN_ARGS          ?= --train-rows 144 --tap-step 4 --var-step 10
TRAIN_K_EXT         ?= 3
TRAIN_K_AP          ?= 21
TRAIN_JITTER_SHARE  ?= 0.5
TRAIN_ERRATE_ARGS   ?= --path frontend --load 1
TRAIN_ZONES         ?= 0 7
TRAIN_PLANTS        ?= awgn jitter
TRAIN_OUT           ?= $(MODEL_BUILD)/errate_train.txt

# Points of each zone, plant and set
TRAIN_SNRS_0                ?= 3.0 3.4 3.8
TRAIN_SNRS_7                ?= 4.25 4.35 4.45
TRAIN_JITTER_SNRS_0         ?= 5.5 6.0 6.8
TRAIN_JITTER_SNRS_7         ?= 6.0 6.3 6.6
TRAIN_TRAINED_SNRS_0        ?= $(TRAIN_SNRS_0)
TRAIN_TRAINED_SNRS_7        ?= $(TRAIN_SNRS_7)
TRAIN_JITTER_TRAINED_SNRS_0 ?= $(TRAIN_JITTER_SNRS_0)
TRAIN_JITTER_TRAINED_SNRS_7 ?= 5.7 6.0 6.3

train_jitter  = $(if $(filter jitter,$(1)),JITTER_)
train_suffix  = $(if $(filter jitter,$(1)),-jitter)
train_trained = $(call train_suffix,$(1))-predictors$(if $(filter-out 8,$(TRAIN_K_EXT)),-kext$(TRAIN_K_EXT))$(if \
                  $(filter-out 8,$(TRAIN_K_AP)),-kap$(TRAIN_K_AP))

train_run    = $(MODEL_BUILD)/errate_fixed $(TRAIN_ERRATE_ARGS) --zone $(1) --snr $(2) --sectors $(ERRATE_SECTORS) \
  --seed $(ERRATE_SEED)$(if $(filter jitter,$(3)), --jitter-share $(TRAIN_JITTER_SHARE))
train_points = $(foreach snr,$(TRAIN_$(call train_jitter,$(2))SNRS_$(1)),"$(call train_run,$(1),$(snr),$(2))") \
  $(foreach snr,$(TRAIN_$(call train_jitter,$(2))TRAINED_SNRS_$(1)),"$(call train_run,$(1),$(snr),$(2)) \
    --train-sectors $(TRAIN_SECTORS) $(TRAIN_ARGS) --k-ext $(TRAIN_K_EXT) --k-ap $(TRAIN_K_AP)")

errate-train: $(MODEL_BUILD)/errate_fixed
	$(call errate_runs,$(TRAIN_OUT),\
	  $(foreach zone,$(TRAIN_ZONES),$(foreach plant,$(TRAIN_PLANTS),$(call train_points,$(zone),$(plant)))))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --zones $(TRAIN_ZONES) \
	  $(foreach plant,$(TRAIN_PLANTS),--row "reset predictors, $(plant)" \
	    fixed-frontend-zone{zone}$(call train_suffix,$(plant)) \
	    --row "trained predictors, $(plant)" fixed-frontend-zone{zone}$(call train_trained,$(plant))) \
	  $(TRAIN_OUT)

# ============================================================================
# Error-rate budget
# ============================================================================

# From the float reference to the bit-exact chain one stage at a time, zones
# 0 and 7, outside CI. Stages 2 to 7 read the track through the front-end
# model and hand the samples at one point of it (--tap) to the floating-point
# equalizer, detector and decoder of stage 1. Up to stage 6 the interpolator
# is held at the true timing, at the bit centre for stage 2, where the reset
# equalizer was designed, and at BUDGET_PHASE after that. The stages take
# the float model at the bit centres (1), the read head at the ADC instants
# (2), the ADC codes over the VGA gain (3), the front end's output (4), the
# interpolator's outputs (5), the equalizer's rows (6), the same with the
# timing loop (7), and the fixed point of make errate at the reset settings
# (8). Stage 9 is stage 8 at the known timing, stage 10 stage 8 at the
# calibrated settings, and stage 11 the floating-point build of the chain at
# the same settings.
BUDGET_FLOAT := $(MODEL_BUILD)/errate_float --passes 1 --round-iters 50 --total-iters 50
BUDGET_KNOWN := --timing known --phase $(BUDGET_PHASE)

# Ends a recipe line made by foreach
define newline


endef

budget_run = $(strip \
  $(if $(filter 1,$(1)),$(BUDGET_FLOAT) --path ideal) \
  $(if $(filter 2,$(1)),$(BUDGET_FLOAT) --path frontend --zone $(2) --tap head --timing known --phase 0.5) \
  $(if $(filter 3,$(1)),$(BUDGET_FLOAT) --path frontend --zone $(2) --tap adc $(BUDGET_KNOWN)) \
  $(if $(filter 4,$(1)),$(BUDGET_FLOAT) --path frontend --zone $(2) --tap fe $(BUDGET_KNOWN)) \
  $(if $(filter 5,$(1)),$(BUDGET_FLOAT) --path frontend --zone $(2) --tap itr $(BUDGET_KNOWN)) \
  $(if $(filter 6,$(1)),$(BUDGET_FLOAT) --path frontend --zone $(2) $(BUDGET_KNOWN)) \
  $(if $(filter 7,$(1)),$(BUDGET_FLOAT) --path frontend --zone $(2)) \
  $(if $(filter 8,$(1)),$(MODEL_BUILD)/errate_fixed --path frontend --zone $(2) --load 1) \
  $(if $(filter 9,$(1)),$(MODEL_BUILD)/errate_fixed --path frontend --zone $(2) --load 1 $(BUDGET_KNOWN)) \
  $(if $(filter 10,$(1)),$(MODEL_BUILD)/errate_fixed --path frontend --zone $(2) --load 1 \
    $(call errate_calibrated,$(2))) \
  $(if $(filter 11,$(1)),$(MODEL_BUILD)/errate_chain --path frontend --zone $(2) $(ERRATE_CHAIN_ARGS) \
    $(call errate_calibrated,$(2))))
budget_sectors = $(if $(filter 1 2 3 4 5 6,$(1)),$(BUDGET_SECTORS),$(if \
                   $(filter 11,$(1)),$(BUDGET_CHAIN_SECTORS),$(BUDGET_LOOP_SECTORS)))
budget_points  = $(foreach snr,$(BUDGET_SNRS_$(1)$(if $(2),_$(2))), \
  "$(call budget_run,$(1),$(2)) --snr $(snr) --sectors $(call budget_sectors,$(1)) --seed $(ERRATE_SEED)")

BUDGET_LABEL_1  := 1 floating point at the bit centres
BUDGET_LABEL_2  := 2 read head at the ADC instants
BUDGET_LABEL_3  := 3 CTLE and 6-bit ADC
BUDGET_LABEL_4  := 4 offset, baseline and gain loops
BUDGET_LABEL_5  := 5 Farrow interpolator
BUDGET_LABEL_6  := 6 equalizer rounding and sync marks
BUDGET_LABEL_7  := 7 acquisition and tracking
BUDGET_LABEL_8  := 8 fixed-point detector and decoder, back to back
BUDGET_LABEL_9  := 9 stage 8 at the known timing
BUDGET_LABEL_10 := 10 stage 8 at the calibrated settings
BUDGET_LABEL_11 := 11 floating-point build of the chain at the calibrated settings
BUDGET_MODEL_1  := float-ideal
BUDGET_MODEL_2  := float-frontend-zone{zone}-head-known
BUDGET_MODEL_3  := float-frontend-zone{zone}-adc-known
BUDGET_MODEL_4  := float-frontend-zone{zone}-fe-known
BUDGET_MODEL_5  := float-frontend-zone{zone}-itr-known
BUDGET_MODEL_6  := float-frontend-zone{zone}-known
BUDGET_MODEL_7  := float-frontend-zone{zone}
BUDGET_MODEL_8  := fixed-frontend-zone{zone}
BUDGET_MODEL_9  := fixed-frontend-zone{zone}-known
BUDGET_MODEL_10 := fixed-frontend-zone{zone}-ctle-trained
BUDGET_MODEL_11 := float-chain-zone{zone}-ctle-trained

errate-budget: $(MODEL_BUILD)/errate_fixed $(MODEL_BUILD)/errate_float \
               $(if $(filter 11,$(BUDGET_STAGES)),$(MODEL_BUILD)/errate_chain)
	$(if $(filter 10 11,$(BUDGET_STAGES)),$(call errate_train_zones,$(BUDGET_ZONES)))
	$(call errate_runs,$(MODEL_BUILD)/errate_budget.txt,$(if $(filter 1,$(BUDGET_STAGES)),$(call budget_points,1)) \
	  $(foreach zone,$(BUDGET_ZONES),$(foreach stage,$(filter-out 1,$(BUDGET_STAGES)),$(call budget_points,$(stage),$(zone)))))
	$(PYTHON) -P model/py/errate_gap.py --target $(ERRATE_TARGET) --zones $(BUDGET_ZONES) \
	  $(foreach stage,$(BUDGET_STAGES),--row "$(BUDGET_LABEL_$(stage))" $(BUDGET_MODEL_$(stage))) \
	  $(MODEL_BUILD)/errate_budget.txt

# Share of the decoder extrinsic on later passes, float model, same sectors
errate-kdec: $(MODEL_BUILD)/errate_float
	$(call errate_runs,$(MODEL_BUILD)/errate_kdec.txt,\
	  $(foreach k,$(ERRATE_KDEC_VALUES),"$(MODEL_BUILD)/errate_float --snr $(ERRATE_KDEC_SNR) --k-dec $(k) --sectors $(ERRATE_SECTORS) --seed $(ERRATE_SEED) $(ERRATE_KDEC_ARGS)"))
	@sort -t' ' -k22,22n $(MODEL_BUILD)/errate_kdec.txt
	@! grep -q "run failed" $(MODEL_BUILD)/errate_kdec.txt

# ============================================================================
# Multi-read averaging
# ============================================================================

# Every sector is written once and read ERRATE_AVG_READS times with new noise,
# phase and offset. Each read that passes the merge checks is merged, and the
# decode after each read (of the average, or of a read not merged alone) is
# counted, in zones 0 and 7 on the AWGN plant and on the jitter plant, outside
# CI. Aims apply to the AWGN plant, READS:DB of gain over one read.
ERRATE_AVG_SECTORS       ?= 500
ERRATE_AVG_READS         ?= 4
ERRATE_AVG_COUNTS        ?= 1 2 4
ERRATE_AVG_ZONES         ?= 0 7
ERRATE_AVG_PLANTS        ?= awgn jitter
ERRATE_AVG_JITTER_SHARE  ?= 0.5
ERRATE_AVG_SIGN_LIMIT    ?= 64
ERRATE_AVG_AIMS          ?= 2:2 4:3
ERRATE_AVG_SNRS_0        ?= 0.5 1.0 1.5 2.0 2.5 3.0 3.5
ERRATE_AVG_SNRS_7        ?= 1.5 2.0 2.5 3.0 3.5 4.0 4.5
ERRATE_AVG_JITTER_SNRS_0 ?= 3.5 4.0 4.5 5.0 5.5 6.0 6.5
ERRATE_AVG_JITTER_SNRS_7 ?= 4.0 4.5 5.0 5.5 6.0 6.5 7.0
ERRATE_AVG_OUT           ?= $(MODEL_BUILD)/errate_avg.txt

avg_jitter = $(if $(filter jitter,$(1)),JITTER_)
avg_run    = "$(MODEL_BUILD)/errate_fixed --path frontend --zone $(1) --snr $(2) \
  --sectors $(ERRATE_AVG_SECTORS) --seed $(ERRATE_SEED) --reads $(ERRATE_AVG_READS) \
  --sign-limit $(ERRATE_AVG_SIGN_LIMIT)$(if $(filter jitter,$(3)), --jitter-share $(ERRATE_AVG_JITTER_SHARE)) \
  $(call errate_settings,$(1))"

errate-avg: $(MODEL_BUILD)/errate_fixed
	$(call errate_train,$(ERRATE_AVG_ZONES))
	$(call errate_runs,$(ERRATE_AVG_OUT),$(foreach zone,$(ERRATE_AVG_ZONES),$(foreach plant,$(ERRATE_AVG_PLANTS),\
	  $(foreach snr,$(ERRATE_AVG_$(call avg_jitter,$(plant))SNRS_$(zone)),$(call avg_run,$(zone),$(snr),$(plant))))))
	$(PYTHON) -P model/py/errate_avg.py --target $(ERRATE_TARGET) --zones $(ERRATE_AVG_ZONES) \
	  --plants $(ERRATE_AVG_PLANTS) --counts $(ERRATE_AVG_COUNTS) --reads $(ERRATE_AVG_READS) \
	  --aims $(ERRATE_AVG_AIMS) --suffix="$(ERRATE_SUFFIX)" $(ERRATE_AVG_OUT)
