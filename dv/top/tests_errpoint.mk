# =============================================================================
# dv/top/tests_errpoint.mk : 1e-2 point and LMS convergence at the ports
# =============================================================================

# The zone 7 point at the reset settings, read at the ports with the
# scheduler's own timing, outside CI. Each SNR is one test of
# ERRPOINT_SECTORS sectors a seed at every offset of ERRPOINT_OFFSETS, and
# each offset is a row of the table. Without offsets every run draws its own
# within +-0.2%.
ERRPOINT_SNRS    ?= 4.39 4.6 4.8 5.0
ERRPOINT_SEEDS   ?= 1 2 3 4 5
ERRPOINT_SECTORS ?= 100
ERRPOINT_OFFSETS ?=
ERRPOINT_DIR      = $(BUILD)/errpoint
ERRPOINT_CASES    = $(or $(ERRPOINT_OFFSETS),drawn)

# Cycles of the testbench's watchdog for a run of $(1) sectors, about four
# times those of the run
errpoint_watchdog = $(shell expr 20000 \* $(1) + 200000)
ERRPOINT_WATCHDOG = $(call errpoint_watchdog,$(ERRPOINT_SECTORS))

# Test name, model name and table row of an SNR and offset
errpoint_comma  := ,
errpoint_fixed   = $(filter-out drawn,$(1))
errpoint_value   = $(patsubst +%,%,$(1))
errpoint_tag     = $(subst .,p,$(subst -,m,$(call errpoint_value,$(1))))
errpoint_name    = top_errpoint_$(subst .,p,$(1))$(if $(call errpoint_fixed,$(2)),_offset_$(call errpoint_tag,$(2)))
errpoint_model   = rtl-zone$(1)$(if $(call errpoint_fixed,$(2)),-offset_$(call errpoint_value,$(2)))
errpoint_percent = $(shell awk 'BEGIN { x = 100 * ($(1)); printf(x == 0 ? "0%%" : "%+g%%", x) }')
errpoint_label   = block, back to back$(if $(call errpoint_fixed,$(1)),$(errpoint_comma) offset $(call errpoint_percent,$(1)))
errpoint_tests   = $(foreach snr,$(ERRPOINT_SNRS),$(call errpoint_name,$(snr),$(1)))
errpoint_results = $(foreach t,$(call errpoint_tests,$(1)),$(foreach s,$($(t)_SEEDS),$(BUILD)/test/$(t)/seed$(s).result))

ERRPOINT_TESTS := $(foreach o,$(ERRPOINT_CASES),$(call errpoint_tests,$(o)))

$(foreach o,$(ERRPOINT_CASES),$(foreach snr,$(ERRPOINT_SNRS),$(eval $(call errpoint_name,$(snr),$(o))_ARGS := \
  +test=top_errpoint +snr=$(snr) +sectors=$(ERRPOINT_SECTORS) +watchdog=$(ERRPOINT_WATCHDOG) \
  $(if $(call errpoint_fixed,$(o)),+offset=$(call errpoint_value,$(o))))))
$(foreach t,$(ERRPOINT_TESTS),$(eval $(t)_SEEDS := $(ERRPOINT_SEEDS)))

# The same sectors again: the samples of every capture are written out and
# decoded by the error-rate runner, under its scheduler and alone
ERRPOINT_REPLAY_SNR     ?= 4.39
ERRPOINT_REPLAY_SEEDS   ?= 1 2 3 4
ERRPOINT_REPLAY_SECTORS ?= 40

REPLAY_DIR = $(TEST_BUILD)/top_errpoint_replay

top_errpoint_replay_ARGS  = +test=top_errpoint +snr=$(ERRPOINT_REPLAY_SNR) +sectors=$(ERRPOINT_REPLAY_SECTORS) \
                            +rows=$(REPLAY_DIR)/rows_seed$$seed.txt
top_errpoint_replay_SEEDS = $(ERRPOINT_REPLAY_SEEDS)

$(foreach t,$(ERRPOINT_TESTS) top_errpoint_replay,$(eval $(t)_BIN := top_bench))

.PHONY: errpoint errpoint-replay

# The table is made from the runs that passed, with the model lines of each
# offset renamed after it, and the target fails after it if any run failed
errpoint: $(foreach o,$(ERRPOINT_CASES),$(call errpoint_results,$(o))) | $(PYTHON_ENV)
	@mkdir -p $(ERRPOINT_DIR)
	@{ $(foreach o,$(ERRPOINT_CASES),for result in $(call errpoint_results,$(o)); do \
	  [ "$$(cut -d' ' -f3 $$result)" = pass ] && grep '^model rtl-zone7 ' $${result%.result}.log \
	    | sed 's/^model rtl-zone7 /model $(call errpoint_model,7,$(o)) /'; \
	done;) } | awk ' \
	    { key = $$2 " " $$4; n[key] += $$6; f[key] += $$8; b[key] += $$10; it[key] += $$12 * $$6; \
	      pa[key] += $$14 * $$6; fo[key] += $$16; sl[key] += $$18; nd[key] += $$20 } \
	    END { for (k in n) { split(k, part, " "); \
	      printf "model %s snr_db %s sectors %d failures %d bit_errors %d mean_iterations %.2f mean_passes %.2f forced %d slips %d no_data %d\n", \
	      part[1], part[2], n[k], f[k], b[k], it[k] / n[k], pa[k] / n[k], fo[k], sl[k], nd[k] } }' \
	  | sort -k2,2 -k4,4n > $(ERRPOINT_DIR)/errpoint.txt
	$(PYTHON) -P model/py/errate_gap.py --zones 7 \
	  $(foreach o,$(ERRPOINT_CASES),--row "$(call errpoint_label,$(o))" $(call errpoint_model,{zone},$(o))) \
	  $(ERRPOINT_DIR)/errpoint.txt
	$(call summarize,$^)

errpoint-replay: test-top_errpoint_replay | $(PYTHON_ENV)
	@$(MAKE) --no-print-directory $(MODEL_BUILD)/errate_fixed
	@for seed in $(ERRPOINT_REPLAY_SEEDS); do \
	  rows=$(REPLAY_DIR)/rows_seed$$seed.txt; log=$(REPLAY_DIR)/seed$$seed.log; \
	  for load in 1 0; do \
	    $(MODEL_BUILD)/errate_fixed --path frontend --zone 7 --snr $(ERRPOINT_REPLAY_SNR) \
	      --sectors $(ERRPOINT_REPLAY_SECTORS) --load $$load --trace 1 --rows $$rows \
	      > $(REPLAY_DIR)/replay_seed$${seed}_load$$load.txt \
	      2> $(REPLAY_DIR)/replay_seed$${seed}_load$$load.trace || exit 1; \
	  done; \
	  $(PYTHON) -P model/py/errpoint_replay.py $$log $(REPLAY_DIR)/replay_seed$${seed}_load1.trace \
	    $(REPLAY_DIR)/replay_seed$${seed}_load0.trace || exit 1; \
	done

# LMS convergence at 24 dB from the reset taps, target and steps, each case
# of PW50/T, zone and CTLE code (reset, or the testbench's swept code) on
# CONVERGE_SEEDS, six sectors with LMS_EN low and ten with it set
CONVERGE_PW50S ?= 0.9 1.15
CONVERGE_ZONES ?= 0 7
CONVERGE_CTLES ?= reset swept
CONVERGE_SEEDS ?= 1 2 3 4

converge_name   = top_eq_converge_$(subst .,p,$(1))_zone$(2)_$(3)
CONVERGE_TESTS := $(foreach p,$(CONVERGE_PW50S),$(foreach z,$(CONVERGE_ZONES),$(foreach c,$(CONVERGE_CTLES),\
                    $(call converge_name,$(p),$(z),$(c)))))

$(foreach p,$(CONVERGE_PW50S),$(foreach z,$(CONVERGE_ZONES),$(foreach c,$(CONVERGE_CTLES),\
  $(eval $(call converge_name,$(p),$(z),$(c))_ARGS := +test=top_eq_converge +pw50=$(p) +zone=$(z) \
    +fixed=6 +adapted=10 +swept_ctle=$(if $(filter swept,$(c)),1,0)))))
$(foreach t,$(CONVERGE_TESTS),$(eval $(t)_SEEDS := $(CONVERGE_SEEDS)))
$(foreach t,$(CONVERGE_TESTS),$(eval $(t)_BIN := top_bench))

.PHONY: eq-converge

# A run fails when a settled sector is at or above its fixed mean. The table
# is printed from every run's log, and the target fails after it if any run
# failed.
eq-converge: $(foreach t,$(CONVERGE_TESTS),$(foreach s,$($(t)_SEEDS),$(BUILD)/test/$(t)/seed$(s).result))
	@cat $(foreach t,$(CONVERGE_TESTS),$(foreach s,$($(t)_SEEDS),$(TEST_BUILD)/$(t)/seed$(s).log)) \
	  | grep '^converge: zone'
	$(call summarize,$^)
