# =============================================================================
# Makefile : build, lint, test and mutant targets
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
# The project's scripts run with -P, without their own folder on the module
# path, so that no script can stand in for a module that NumPy, SciPy, galois
# or numba imports. It is not set in the environment, because the proof tools
# are Python programs that import modules from their own folders.
PYTHON    ?= python3
BUILD     := build

TESTS :=

# Verilator's C++ goes through ccache where it is installed, so that the
# mutant builds reuse the objects of the unmutated benches
CCACHE := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE         := $(CCACHE)
export CCACHE_DIR       ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR   := $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

-include $(wildcard dv/*/tests*.mk)
-include dv/formal.mk
-include scripts/code.mk
-include scripts/farrow.mk
-include model/model.mk
include tools/tools.mk

.PHONY: all lint test summary sram coverage coverage-seeds mutants clean FORCE
.DEFAULT_GOAL := all
.SECONDEXPANSION:

all: lint test

# The Python environment of requirements.txt, made when PYTHON names it and
# installed in parallel with the bench builds
VENV       := $(BUILD)/venv
PYTHON_ENV := $(if $(filter $(VENV)/bin/python,$(PYTHON)),$(VENV)/installed)

$(VENV)/installed: requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/python -m pip install --no-cache-dir --quiet --disable-pip-version-check \
	  -r requirements.txt
	@touch $@

code-gen code-check farrow-gen farrow-check model-tables model-tables-check model-float-check \
  errate errate-bitrate errate-budget errate-ctle model-test sram mutants: | $(PYTHON_ENV)

# =============================================================================
# Tests
# =============================================================================

TEST_BUILD   := $(BUILD)/test
TEST_TIMEOUT ?= 1800
TEST_WALL    ?= 5400
KNOWN_FILE   := dv/known_failures.txt

# Every bench is built with line coverage (a point per block and per arm of
# each if, case and conditional operator) of rtl/ and with the cover
# properties, so that the runs of make test also give make coverage its data.
# The counters about double the run time of the RTL, and COVERAGE_FLAGS=
# gives plain benches for runs that need no coverage.
COVERAGE_FLAGS  ?= --coverage-line --coverage-user dv/coverage.vlt
VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal \
                   --x-assign unique --x-initial unique -O2 $(COVERAGE_FLAGS)

# C++ optimization of a bench. Its logic gets NAME_OPT, or -O1 because a
# unit bench takes longer to build than to run and every mutant rebuilds one.
# Timed processes longer than COLD_PROC_LINES hold the test sequences, which
# mostly wait on the clock, and gcc takes minutes to optimize the top
# bench's. They get NAME_COLD_OPT, or none, and so does code that runs once
# (constructors, reset values).
bench_opt        = $(or $($(1)_OPT),-O1)
cold_opt         = $(or $($(1)_COLD_OPT),-O0)
BENCH_OPT        = OPT_FAST=$(call bench_opt,$*) OPT_SLOW=-O0 OPT_GLOBAL=-O2
COLD_PROC_LINES := 5000

KNOWN_TESTS := $(shell sed -e 's/\#.*//' $(KNOWN_FILE) 2>/dev/null)

# Tests that name the same bench in NAME_BIN share one build, which is made
# under bin/ with the NAME_TOP, NAME_F and NAME_C of that bench name.
bin_of   = $(or $($(1)_BIN),$(1))
uniq     = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))

# Tests in order of their CPU time in make test, longest first: those of the
# top bench, then the unit benches whose mutants take longest. The others
# follow in registration order.
LONG_TESTS := top_errpoint_minus top_case_pressure top_case_lms top_load top_sweep top_readback \
              top_readback_operating top_case_gate top_stall top_case_sync top_servo \
              top_case_ta top_case_reset top_wr_random top_wr_framing top_forced \
              top_case_stats top_frontend_rows top_case_split top_case_offset \
              top_case_bank top_case_status top_case_reset_ports top_case_slip top_case_zone \
              det_unit ldpc_decode
by_length = $(filter $(1),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(1))

# Make starts a job as soon as the walk through its goals reaches it, and a
# job whose inputs are not ready waits for the next walk, which begins only
# after every later goal has been started. So the builds of the LONG_TESTS
# benches go first, and the runs of the top bench, whose build takes longest,
# come after every unit run, so that they are not passed over in a walk
# that goes on to the mutants.
TOP_TESTS    := $(foreach t,$(TESTS),$(if $(filter top_bench,$(call bin_of,$(t))),$(t)))
TEST_ORDER   := $(call by_length,$(filter-out $(TOP_TESTS),$(TESTS))) $(call by_length,$(TOP_TESTS))
FIRST_BUILDS := $(foreach b,$(call uniq,$(foreach t,$(filter $(TESTS),$(LONG_TESTS)),$(call bin_of,$(t)))), \
                  $(TEST_BUILD)/bin/$(b)/build.stamp)

# A test without seeds gets one result, seed none, which fails
test_results = $(foreach s,$(or $($(1)_SEEDS),none),$(TEST_BUILD)/$(1)/seed$(s).result)
ALL_RESULTS  := $(foreach t,$(TEST_ORDER),$(call test_results,$(t)))

res_name = $(patsubst %/,%,$(dir $(1)))

# Build one bench. A failed build is recorded, so that each of its runs fails.
# Under -Wno-fatal an elaboration-time $error is only a USERERROR warning, so
# the log is searched for it too.
$(TEST_BUILD)/bin/%/build.stamp: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/build.failed
	@$(VERILATOR) $(VERILATOR_FLAGS) --top-module $($*_TOP) \
	  $(addprefix -f ,$($*_F)) $($*_C) --Mdir $(@D)/obj -o ../sim \
	  > $(@D)/build.log 2>&1 || touch $(@D)/build.failed
	@[ -e $(@D)/build.failed ] || awk -v opt=$(call cold_opt,$*) -v logic=$(call bench_opt,$*) \
	  -v lines=$(COLD_PROC_LINES) -v pch=V$($*_TOP)__pch.h ' \
	  opt == logic { exit } \
	  /^VlCoroutine .*\{$$/ { start = FNR } \
	  /^}$$/ && start { if (FNR - start > lines) cold[FILENAME] = 1; start = 0 } \
	  END { for (f in cold) { sub(/.*\//, "", f); sub(/\.cpp$$/, ".o", f); \
	    print f ": override OPT_FAST := " opt; print f ": override VK_PCH_I_FAST := -include " pch } }' \
	  $(@D)/obj/*.cpp > $(@D)/obj/cold.mk
	@[ -e $(@D)/build.failed ] || $(MAKE) -s -C $(@D)/obj -f V$($*_TOP).mk -f cold.mk $(BENCH_OPT) \
	  >> $(@D)/build.log 2>&1 || touch $(@D)/build.failed
	@! grep -q '%Warning-USER\(ERROR\|FATAL\)' $(@D)/build.log || touch $(@D)/build.failed
	@touch $@

# Run one seed. The result file holds the test, the seed and one of pass,
# fail, build-error, timeout or no-seeds. A run that ends at $finish leaves
# its coverage counts beside the log; one that stops on $fatal leaves none.
# A run gets TEST_TIMEOUT seconds of CPU time, so that a busy machine does
# not time it out, and TEST_WALL seconds of wall-clock time against a hang.
$(TEST_BUILD)/%.result: $$(TEST_BUILD)/bin/$$(call bin_of,$$(call res_name,$$*))/build.stamp FORCE
	@mkdir -p $(@D)
	@name=$(patsubst %/,%,$(dir $*)); seed=$(patsubst seed%,%,$(notdir $*)); \
	bin=$(TEST_BUILD)/bin/$(call bin_of,$(patsubst %/,%,$(dir $*))); log=$(@D)/seed$$seed.log; \
	if [ "$$seed" = none ]; then \
	  verdict=no-seeds; \
	elif [ -e $$bin/build.failed ]; then \
	  verdict=build-error; \
	else \
	  start=$$(date +%s); rm -f $(@D)/seed$$seed.dat; \
	  ( ulimit -St $(TEST_TIMEOUT) && exec timeout $(TEST_WALL) $$bin/sim +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +verilator+coverage+file+$(@D)/seed$$seed.dat \
	    $($(patsubst %/,%,$(dir $*))_ARGS) ) > $$log 2>&1; rc=$$?; \
	  elapsed=" in $$(( $$(date +%s) - start )) s"; \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 152 ]; then verdict=timeout; \
	  elif [ $$rc -eq 0 ] && grep -Eq '^PASS( .*)?$$' $$log \
	    && ! grep -Eq '%Error|%Fatal|ERROR|Assertion failed' $$log; then verdict=pass; \
	  else verdict=fail; fi; \
	fi; \
	echo "$$name $$seed $$verdict" > $@; \
	echo "$$verdict: $$name seed $$seed$$elapsed ($$log)"

# Summary over result files: known failures are listed apart and do not count
define summarize
	@cat $(1) /dev/null | awk -v known="$(KNOWN_TESTS)" ' \
	  BEGIN { n = split(known, k, " "); for (i = 1; i <= n; i++) is_known[k[i]] = 1 } \
	  { runs++ } \
	  $$1 in is_known { if ($$3 == "pass") kp = kp " " $$1 "/" $$2; else kf = kf " " $$1 "/" $$2 "(" $$3 ")"; next } \
	  $$3 == "pass" { pass++; next } \
	  { fail++; failed = failed " " $$1 "/" $$2 "(" $$3 ")" } \
	  END { \
	    if (failed != "") print "failed:" failed; \
	    if (kf != "") print "known failing:" kf; \
	    if (kp != "") print "known failing, passed this time:" kp; \
	    if (runs == 0) print "no test ran"; \
	    printf "%d passed, %d failed\n", pass, fail; \
	    exit (fail > 0 || runs == 0) }'
endef

test: $(FIRST_BUILDS) code-check farrow-check model-tables-check model-test sram $(ALL_RESULTS)
	$(call summarize,$(ALL_RESULTS))

# SRAM bits of every RAM wrapper instance against the requirement's limit
SRAM_LIMIT := 1500000

sram:
	@mkdir -p $(BUILD)
	@$(SLANG) --quiet --top flw_top -f rtl/flw_top.f --ast-json $(BUILD)/flw_top.ast.json
	@$(PYTHON) -P scripts/sram_bits.py $(BUILD)/flw_top.ast.json $(SRAM_LIMIT)

# The summary of the last run, from the result files it left
summary:
	$(call summarize,$(wildcard $(ALL_RESULTS)))

# Seeds of one test, for the mutant runner
seed-list-%:
	@echo $(or $($*_SEEDS),none)

# Other seeds of one test, as in make seeds-top_readback SEEDS="8 9"
seed_results = $(foreach s,$(or $(SEEDS),$($(1)_SEEDS),none),$(TEST_BUILD)/$(1)/seed$(s).result)

seeds-%: $$(call seed_results,$$*)
	$(call summarize,$(call seed_results,$*))

test-%: $$(call test_results,$$*)
	$(call summarize,$(call test_results,$*))

# =============================================================================
# Coverage
# =============================================================================

# Line and branch coverage of rtl/ over every registered seed, and every
# cover property hit, from the counts that the runs of make test leave
COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_MIN        := 90

coverage: $(ALL_RESULTS)
	@mkdir -p $(COVERAGE_DIR)
	@$(PYTHON) -P scripts/coverage_report.py --known "$(KNOWN_TESTS)" --exclusions $(COVERAGE_EXCLUSIONS) \
	  --minimum $(COVERAGE_MIN) --out $(COVERAGE_DIR) $(ALL_RESULTS)

# Seeds of the last make test whose every coverage point another run hits,
# from the counts the runs left
coverage-seeds:
	@$(PYTHON) -P scripts/coverage_report.py --seeds $(wildcard $(ALL_RESULTS:.result=.dat))

# =============================================================================
# Lint
# =============================================================================

# Entries are LIST or LIST:TOP; without TOP the top is named after the list
UNIT_LISTS  := $(filter-out rtl/common/%,$(wildcard rtl/*/flw_*.f))
LINT_BUILDS ?= rtl/flw_top.f $(UNIT_LISTS) \
               rtl/common/flw_common.f:flw_ram_sp \
               rtl/common/flw_common.f:flw_ram_1r1w \
               rtl/common/flw_common.f:flw_fifo
LINT_VLT    := rtl/lint.vlt

lint:
	@failed=; \
	for entry in $(LINT_BUILDS); do \
	  list=$${entry%%:*}; top=$${entry#*:}; \
	  [ "$$top" = "$$entry" ] && top=$$(basename $$list .f); \
	  echo "lint: $$top ($$list)"; \
	  if [ ! -f $$list ]; then echo "lint: $$list is missing"; failed="$$failed $$top"; continue; fi; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top -f $$list $(LINT_VLT) || failed="$$failed $$top"; \
	  $(SLANG) --quiet --top $$top -f $$list || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "lint failed:$$failed"; exit 1; fi; \
	echo "lint clean"

# =============================================================================
# Mutants and housekeeping
# =============================================================================

# Each row is one job under make's job server. It runs after the unmutated
# build of its bench, whose objects ccache then serves for the files that the
# mutation leaves unchanged. Under make test mutants a row also waits for the
# runs of its test and for FIRST_BUILDS, so that the rows take no cores from
# the test runs and the top bench's compile. MUTANT_ROWS pairs each id with
# its test, those of LONG_TESTS first.
MUTANT_DIR  := $(BUILD)/mutants
MUTANT_ALL  := $(shell awk -F'\t' '!/^\#/ && NF > 6 { print $$1 ":" $$7 }' dv/mutants.tsv)
MUTANT_ROWS := $(foreach t,$(LONG_TESTS),$(filter %:$(t),$(MUTANT_ALL))) \
               $(filter-out $(addprefix %:,$(LONG_TESTS)),$(MUTANT_ALL))
mutant_test  = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_ROWS)))

$(MUTANT_DIR)/%.verdict: $$(TEST_BUILD)/bin/$$(call bin_of,$$(call mutant_test,$$*))/build.stamp FORCE \
                         | $(PYTHON_ENV) $$(if $$(filter test,$$(MAKECMDGOALS)),$$(FIRST_BUILDS) \
                             $$(call test_results,$$(call mutant_test,$$*)))
	@mkdir -p $(@D)
	@$(PYTHON) -P scripts/mutants.py one $* $@

mutants: $(foreach r,$(MUTANT_ROWS),$(MUTANT_DIR)/$(firstword $(subst :, ,$(r))).verdict)
	@$(PYTHON) -P scripts/mutants.py report $^

clean:
	rm -rf $(BUILD)

FORCE:
