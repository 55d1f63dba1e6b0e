# =============================================================================
# dv/formal.mk : SymbiYosys proofs of the unit properties
# =============================================================================

SBY            ?= sby
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_WALL    ?= 3600

# Each proof is NAME := sby file and task; make formal-NAME runs one
FORMAL_PROOFS := fifo buf fmt fmt_cover sched sched_cover sched8 sched8_cover

fifo_SBY           := dv/common/fv_flw_fifo.sby
buf_SBY            := dv/buf/fv_flw_buf.sby
fmt_SBY            := dv/fmt/fv_flw_fmt.sby
fmt_TASK           := prove
fmt_cover_SBY      := dv/fmt/fv_flw_fmt.sby
fmt_cover_TASK     := cover
sched_SBY          := dv/sched/fv_flw_sched.sby
sched_TASK         := prove
sched_cover_SBY    := dv/sched/fv_flw_sched.sby
sched_cover_TASK   := cover
sched8_SBY         := dv/sched/fv_flw_sched.sby
sched8_TASK        := prove8
sched8_cover_SBY   := dv/sched/fv_flw_sched.sby
sched8_cover_TASK  := cover8

# Run one proof with FORMAL_TIMEOUT seconds of CPU time for each of its
# processes, so that the limit does not depend on the load of the machine,
# and FORMAL_WALL seconds in all against a hang. Only a finished run whose
# status is PASS passes; a failed, undecided, timed-out or broken run fails.
$(FORMAL_DIR)/%.verdict: FORMAL_FORCE
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $@
	@start=$$(date +%s); \
	( cd $(dir $($*_SBY)) && ulimit -t $(FORMAL_TIMEOUT) && \
	  timeout $(FORMAL_WALL) $(SBY) -f -d $(CURDIR)/$(FORMAL_DIR)/$* $(notdir $($*_SBY)) $($*_TASK) ) \
	  > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	status=$$(cat $(FORMAL_DIR)/$*/status 2>/dev/null | awk '{ print $$1 }'); \
	if [ $$rc -eq 124 ] || grep -q 'returncode=-\(9\|24\))' $(FORMAL_DIR)/$*.log; then verdict=timeout; \
	elif [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then verdict=pass; \
	else verdict=fail; fi; \
	echo "$* $$verdict" > $@; \
	echo "$$verdict: formal $* ($${status:-no status}, exit $$rc) in $$(( $$(date +%s) - start )) s" \
	  "($(FORMAL_DIR)/$*.log)"

.PHONY: formal sby-check FORMAL_FORCE
FORMAL_FORCE:

sby-check:
	@command -v $(SBY) > /dev/null || { echo "$(SBY) not found on PATH"; exit 1; }

# The proofs take their job slots from the calling make, so that under
# make -j they share the cores with the bench builds and runs
formal: $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.verdict) | sby-check
	@cat $^ /dev/null 2>&1 | awk -v want=$(words $(FORMAL_PROOFS)) ' \
	  $$2 == "pass" { pass++; next } { fail++; failed = failed " " $$1 "(" $$2 ")" } \
	  END { if (NR < want) { fail += want - NR; failed = failed " (missing verdicts)" } \
	    if (failed != "") print "failed:" failed; \
	    printf "%d proofs passed, %d failed\n", pass, fail; exit (fail > 0 || pass == 0) }'

formal-%: FORMAL_FORCE
	@command -v $(SBY) > /dev/null || { echo "$(SBY) not found on PATH"; exit 1; }
	@$(MAKE) --no-print-directory $(FORMAL_DIR)/$*.verdict
	@grep -q ' pass$$' $(FORMAL_DIR)/$*.verdict
