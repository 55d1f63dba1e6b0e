# =============================================================================
# tools.mk : elab, synth, pnr, equiv and xsim targets
# =============================================================================

GATESYN ?= gatesyn

ELAB_TOP ?= flw_top
ELAB_F   ?= rtl/flw_top.f

SYNTH_DIR   := $(BUILD)/synth
SYNTH_SDC   := syn/flw.sdc
SYNTH_TOP   ?= flw_top
SYNTH_F     ?= rtl/flw_top.f
SYNTH_UNITS ?= $(filter-out rtl/common/%,$(wildcard rtl/*/flw_*.f))

# ASAP7 slow corner, regular Vt, with the RAM macros' Liberty read last
FLOW_HOME  ?= /opt/orfs/flow
ASAP7_LIB  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(addprefix $(ASAP7_LIB)/, \
                asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
              $(sort $(wildcard $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS  ?= 4
SYNTH_SCRIPT   := tools/synth.tcl

# The RAM wrappers are built from the platform's macros, which come from
# their Liberty files; the macros' simulation models are not read
SYNTH_BLACKBOX ?=
SYNTH_MODELS   ?= rtl/common/macros/*

GATESYN_SYNTH_FLAGS = $(addprefix --lib ,$(SYNTH_LIBS)) \
                      $(foreach c,$(SYNTH_DONT_USE),--dont-use '$(c)') \
                      $(addprefix --blackbox ,$(SYNTH_BLACKBOX)) --boxes-by-parameters \
                      --sdc $(SYNTH_SDC) --reset i_rst_n --same-polarity --threads $(SYNTH_THREADS)

.PHONY: elab synth synth-check gatesyn-check

gatesyn-check:
	@command -v $(GATESYN) > /dev/null || { echo "$(GATESYN) not found on PATH"; exit 1; }

# Synthesis lint of the whole block: no latches, loops, undriven or doubly
# driven nets, asynchronous resets or falling edges
elab: gatesyn-check
	@test -f $(ELAB_F) || { echo "elab: $(ELAB_F) is missing"; exit 1; }
	$(GATESYN) lint --top $(ELAB_TOP) --rules chip --no-latches --no-async --rising-only \
	  --no-three-state -f $(ELAB_F)
	@echo "elab clean: $(ELAB_TOP)"

# Shell text that synthesizes $$top from $$list into $(SYNTH_DIR)/$$top.* and
# prints one line of area, cells and slack from FLOW-040. A failed run, a
# missing figure or a missed clock adds the top to $$failed.
define synth_one
  out=$(SYNTH_DIR)/$$top; \
  if [ ! -f $$list ]; then echo "synth: $$list is missing"; failed="$$failed $$top"; \
  elif ! SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_BLACKBOX="$(SYNTH_BLACKBOX)" \
      SYNTH_MODELS="$(SYNTH_MODELS)" SYNTH_MARGIN=$(SYNTH_MARGIN) SYNTH_PERIOD=$(SYNTH_PERIOD) \
      SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(SYNTH_THREADS) \
      $(GATESYN) $(SYNTH_SCRIPT) $$top $$list $$out > $$out.log 2>&1; then \
    echo "synth: $$top failed, see $$out.log"; failed="$$failed $$top"; \
  else \
    result=$$(sed -n 's/.*\[FLOW-040\] //p' $$out.log); \
    cells=$$(echo "$$result" | sed -n 's/^\([0-9]*\) cells.*/\1/p'); \
    area=$$(sed -n "s/^ *Chip area for module '\\\\$$top': *//p" $$out.log); \
    slack=$$(echo "$$result" | sed -n -e 's/.* met with \([0-9.]*\) ps to spare.*/\1/p' \
      -e 's/.* missed by \([0-9.]*\) ps.*/-\1/p'); \
    if [ -z "$$cells" ] || [ -z "$$area" ] || [ -z "$$slack" ]; then \
      echo "synth: $$top report lacks area, cells or slack, see $$out.log"; failed="$$failed $$top"; \
    else \
      printf '%-14s %12.1f um2 %9d cells  slack %6s ps%s\n' $$top $$area $$cells $$slack \
        "$$(awk -v s=$$slack -v m=$(SYNTH_MARGIN) 'BEGIN { if (s < m) print "  (under " m " ps)" }')"; \
      case "$$slack" in -*) failed="$$failed $$top(timing)";; esac; \
    fi; \
  fi
endef

# Slack that placement and the clock tree are expected to take. Synthesis
# aims at the period less this margin, and a unit left under it is flagged in
# the table but does not fail the target. The period is the constraints' own.
SYNTH_MARGIN ?= 125
SYNTH_PERIOD := $(shell sed -n 's/^set clock_period *\([0-9.]*\).*/\1/p' $(SYNTH_SDC))

synth-check: gatesyn-check
	@test -d $(ASAP7_LIB) || { echo "synth: no ASAP7 Liberty folder at $(ASAP7_LIB)"; exit 1; }
	@test -n "$(SYNTH_PERIOD)" || { echo "synth: no clock_period in $(SYNTH_SDC)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)

# One run per unit and one for the block. The worst paths of each run are in
# the report_estimate section of build/synth/TOP.log.
synth: synth-check
	@failed=; \
	for entry in $(SYNTH_UNITS:%=%:) $(SYNTH_F):$(SYNTH_TOP); do \
	  list=$${entry%%:*}; top=$${entry#*:}; top=$${top:-$$(basename $$list .f)}; \
	  $(synth_one); \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

# One unit by its top, as in make synth-flw_det, or the block as synth-flw_top
synth-%: synth-check
	@failed=; top=$*; \
	if [ "$$top" = $(SYNTH_TOP) ]; then list=$(SYNTH_F); \
	else list=rtl/$(patsubst flw_%,%,$*)/$*.f; fi; \
	$(synth_one); \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

# =============================================================================
# Four-state simulation with Poppy
# =============================================================================

POPPY      ?= poppy
XSIM_DIR   := $(BUILD)/xsim
XSIM_TESTS ?= $(TESTS)

# Every registered test and seed again, from X rather than Verilator's random
# start values. A run passes on the same rule as under `make test`.
.PHONY: xsim
xsim:
	@command -v $(POPPY) > /dev/null || { echo "$(POPPY) not found on PATH"; exit 1; }
	@pass=0; fail=0; \
	$(foreach t,$(XSIM_TESTS),$(foreach s,$($(t)_SEEDS), \
	  mkdir -p $(XSIM_DIR)/$(t); log=$(XSIM_DIR)/$(t)/seed$(s).log; \
	  if $(POPPY) sim $(addprefix -f ,$($(t)_F)) $($(t)_C) --top $($(t)_TOP) --seed $(s) \
	      $($(t)_ARGS) > $$log 2>&1 && grep -Eq '^PASS( .*)?$$' $$log \
	      && ! grep -Eq '%Error|%Fatal|ERROR|Assertion failed' $$log; then \
	    pass=$$((pass + 1)); echo "pass: $(t) seed $(s)"; \
	  else fail=$$((fail + 1)); echo "fail: $(t) seed $(s) ($$log)"; fi;)) \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# =============================================================================
# Place and route with laypnr under OpenROAD-flow-scripts
# =============================================================================

LAYPNR     ?= laypnr
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := syn/config.mk
PNR_REPORT  = $(PNR_DIR)/reports/asap7/$(SYNTH_TOP)/base/6_finish.rpt

# The flow's own make runs without this make's flags and variables
.PHONY: pnr
pnr: synth
	@command -v $(LAYPNR) > /dev/null || { echo "$(LAYPNR) not found on PATH"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no flow Makefile in $(FLOW_HOME)"; exit 1; }
	@rm -f $(PNR_REPORT)
	@echo "pnr: flow on $(SYNTH_TOP), log in $(PNR_DIR).log"
	@env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) FLOW_HOME=$(FLOW_HOME) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(SYNTH_TOP).v) \
	  WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$$(nproc) > $(PNR_DIR).log 2>&1 \
	  || { tail -20 $(PNR_DIR).log; echo "pnr failed, see $(PNR_DIR).log"; exit 1; }
	@for key in 'tns max' 'wns max' 'setup violation count' 'hold violation count' \
	    'max slew violation count' 'max cap violation count'; do \
	  grep -m1 "^$$key" $(PNR_REPORT) || { echo "pnr: '$$key' missing in $(PNR_REPORT)"; exit 1; }; \
	done
	@grep -m1 '^Design area' $(PNR_DIR)/logs/asap7/$(SYNTH_TOP)/base/6_report.log \
	  || { echo "pnr: design area missing in the final report log"; exit 1; }
	@test -s $(PNR_DIR)/results/asap7/$(SYNTH_TOP)/base/6_final.gds || { echo "pnr: no GDS"; exit 1; }
	@grep -q '^setup violation count 0$$' $(PNR_REPORT) && grep -q '^hold violation count 0$$' $(PNR_REPORT) \
	  || { echo "pnr: timing violations at $(PNR_REPORT)"; exit 1; }

# =============================================================================
# Equivalence of the synthesized block with eqcheck
# =============================================================================

EQCHECK   ?= eqcheck
EQUIV_DIR := $(BUILD)/equiv
EQUIV_BUDGET_S ?= 1800

# eqcheck refuses inputs in its working folder, so they go one folder below.
# Findings that would need a dont_care rule stop the target for review.
.PHONY: equiv
equiv: gatesyn-check
	@command -v $(EQCHECK) > /dev/null || { echo "$(EQCHECK) not found on PATH"; exit 1; }
	@test -f $(SYNTH_F) || { echo "equiv: $(SYNTH_F) is missing"; exit 1; }
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in
	@echo "equiv: synthesis and reference of $(SYNTH_TOP)"
	@$(GATESYN) --top $(SYNTH_TOP) $(GATESYN_SYNTH_FLAGS) --stages $(EQUIV_DIR)/in/st \
	  -o $(EQUIV_DIR)/in/net.v -f $(SYNTH_F) > $(EQUIV_DIR)/synth.log 2>&1 \
	  || { echo "equiv: synthesis failed, see $(EQUIV_DIR)/synth.log"; exit 1; }
	@$(GATESYN) ref --top $(SYNTH_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) \
	  $(addprefix --blackbox ,$(SYNTH_BLACKBOX)) --boxes-by-parameters \
	  -o $(EQUIV_DIR)/in/ref.v --findings $(EQUIV_DIR)/in/ref.findings -f $(SYNTH_F) \
	  > $(EQUIV_DIR)/ref.log 2>&1 || { echo "equiv: reference failed, see $(EQUIV_DIR)/ref.log"; exit 1; }
	@! grep -E '^(x|z|undriven|full_case|parallel_case|latch|stop) ' $(EQUIV_DIR)/in/ref.findings \
	  || { echo "equiv: findings above need review"; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	   echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	   echo "liberty_files:"; \
	   for lib in $(SYNTH_LIBS); do echo "  - '$$lib'"; done; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   echo "hints: ['in/st']"; \
	   echo "budget_wall_s: $(EQUIV_BUDGET_S)"; } > $(EQUIV_DIR)/job.yaml
	@cd $$(realpath $(EQUIV_DIR)) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	  grep -m1 'Verdict' eqcheck.log || echo "equiv: no verdict in $(EQUIV_DIR)/eqcheck.log"; \
	  [ $$rc -eq 0 ] || { echo "equiv: eqcheck exit $$rc, not a pass"; exit 1; }
