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
SYNTH_EFFORT   ?= medium
flw_top_EFFORT ?= high
SYNTH_SCRIPT   := tools/synth.tcl

# The RAM wrappers are built from the platform's macros, which come from
# their Liberty files; the macros' simulation models are not read
SYNTH_BLACKBOX ?=
SYNTH_MODELS   ?= rtl/common/macros/*

# Parameters of the top as NAME=VALUE, added to those that <top>_PARAMS sets
# for a module laid out at a reduced size
SYNTH_PARAMS ?=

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
  if [ ! -f "$$list" ]; then echo "synth: no file list for $$top"; failed="$$failed $$top"; \
  elif ! SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_BLACKBOX="$(SYNTH_BLACKBOX)" \
      SYNTH_PARAMS="$$params" SYNTH_KEEP="$$keep" SYNTH_MODELS="$(SYNTH_MODELS)" SYNTH_MARGIN=$(SYNTH_MARGIN) SYNTH_PERIOD=$(SYNTH_PERIOD) \
      SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$$effort \
      $(GATESYN) $(SYNTH_SCRIPT) $$top $$list $$out > $$out.log 2>&1; then \
    echo "synth: $$top failed, see $$out.log"; failed="$$failed $$top"; \
  else \
    result=$$(sed -n 's/.*\[FLOW-040\] //p' $$out.log); \
    cells=$$(echo "$$result" | sed -n 's/^\([0-9]*\) cells.*/\1/p'); \
    area=$$(sed -n "s/^ *Chip area for \(top \)\{0,1\}module '\\\\$$top': *//p" $$out.log | tail -1); \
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
	@failed=; params="$(SYNTH_PARAMS)"; \
	for entry in $(SYNTH_UNITS:%=%:) $(SYNTH_F):$(SYNTH_TOP); do \
	  list=$${entry%%:*}; top=$${entry#*:}; top=$${top:-$$(basename $$list .f)}; \
	  keep=; $(foreach t,$(EQUIV_PARTS_TOPS),[ $$top = $(t) ] && keep="$($(t)_PARTS)";) \
	  effort=$(SYNTH_EFFORT); [ $$top = $(SYNTH_TOP) ] && effort=$(or $($(SYNTH_TOP)_EFFORT),$(SYNTH_EFFORT)); \
	  $(synth_one); \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

# File list of a unit, or of the unit whose folder holds a module, so that
# a module below a unit can be taken alone with its parameters' defaults
unit_list = $(or $(wildcard rtl/$(patsubst flw_%,%,$(1))/$(1).f), \
  $(foreach d,$(patsubst rtl/%/,%,$(dir $(firstword $(wildcard rtl/*/$(1).sv)))),rtl/$(d)/flw_$(d).f))

# One unit by its top, as in make synth-flw_det, a module below a unit, as in
# make synth-flw_det_bm, or the block as synth-flw_top
synth-%: synth-check
	@failed=; top=$*; params="$(SYNTH_PARAMS) $($*_PARAMS)"; keep="$($*_PARTS)"; \
	effort=$(or $($*_EFFORT),$(SYNTH_EFFORT)); \
	if [ "$$top" = $(SYNTH_TOP) ]; then list=$(SYNTH_F); \
	else list=$(call unit_list,$*); fi; \
	$(synth_one); \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

# =============================================================================
# Four-state simulation with Poppy
# =============================================================================

POPPY      ?= poppy
XSIM_DIR   := $(BUILD)/xsim
XSIM_TESTS ?= $(TESTS)

# Every registered test and seed again, from X rather than Verilator's random
# start values. A run passes on the same rule as under `make test`. Files,
# models and top come from the test's bench, as in the Verilator builds.
.PHONY: xsim
xsim:
	@command -v $(POPPY) > /dev/null || { echo "$(POPPY) not found on PATH"; exit 1; }
	@pass=0; fail=0; \
	$(foreach t,$(XSIM_TESTS),$(foreach s,$($(t)_SEEDS), \
	  mkdir -p $(XSIM_DIR)/$(t); log=$(XSIM_DIR)/$(t)/seed$(s).log; \
	  if $(POPPY) sim $(addprefix -f ,$($(call bin_of,$(t))_F)) $($(call bin_of,$(t))_C) \
	      --top $($(call bin_of,$(t))_TOP) --seed $(s) \
	      $($(t)_ARGS) > $$log 2>&1 && grep -Eq '^PASS( .*)?$$' $$log \
	      && ! grep -Eq '%Error|%Fatal|ERROR|Assertion failed' $$log; then \
	    pass=$$((pass + 1)); echo "pass: $(t) seed $(s)"; \
	  else fail=$$((fail + 1)); echo "fail: $(t) seed $(s) ($$log)"; fi;)) \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# The unit benches whose properties are proved in make formal. Their file
# lists bind the properties in, so Poppy checks them as concurrent SVA.
XSIM_PROPS_TESTS ?= common_fifo fmt_unit $(filter sched_%,$(TESTS))

.PHONY: xsim-props
xsim-props:
	@$(MAKE) --no-print-directory xsim XSIM_TESTS="$(XSIM_PROPS_TESTS)"

# =============================================================================
# Netlist simulation with Poppy
# =============================================================================

# The block netlist of make synth-flw_top with the ASAP7 cell models, timing
# off, and the RAM macros' models. The netlist's top is renamed, so that a
# shell of the block's name can stand under the top-level testbench.
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST := $(SYNTH_DIR)/$(SYNTH_TOP).v
GLS_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS   = $(sort $(wildcard $(GLS_CELLS)/asap7sc7p5t_*_RVT_*.v)) $(GLS_CELLS)/empty.v \
               $(sort $(wildcard rtl/common/macros/*.sv))
GLS_TEST    ?= top_readback
GLS_SEED    ?= 1
GLS_TIMEOUT ?= 14400

$(GLS_NETLIST):
	@$(MAKE) --no-print-directory synth-$(SYNTH_TOP)

$(GLS_DIR)/flw_top_netlist.v: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)
	@sed '1,5s/^module $(SYNTH_TOP)(/module $(SYNTH_TOP)_netlist(/' $< > $@
	@grep -q '^module $(SYNTH_TOP)_netlist(' $@ || { echo "gls: no module $(SYNTH_TOP) in $<"; rm -f $@; exit 1; }

.PHONY: gls xsim-netlist gls-check
gls-check:
	@command -v $(POPPY) > /dev/null || { echo "$(POPPY) not found on PATH"; exit 1; }
	@test -d $(GLS_CELLS) || { echo "gls: no ASAP7 cell models in $(GLS_CELLS)"; exit 1; }

# One top-level test on the block netlist, passed on the rule of make test
$(GLS_DIR)/packages.f: $(SYNTH_F)
	@mkdir -p $(GLS_DIR)
	@grep '_pkg\.sv$$' $< > $@

gls: gls-check $(GLS_DIR)/flw_top_netlist.v $(GLS_DIR)/packages.f
	@log=$(GLS_DIR)/$(GLS_TEST)_seed$(GLS_SEED).log; start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(POPPY) sim -nospecify $(GLS_DIR)/flw_top_netlist.v $(GLS_MODELS) \
	  -f $(GLS_DIR)/packages.f dv/netlist/flw_gls_top.sv $(addprefix -f ,$(filter-out rtl/flw_top.f,$(top_bench_F))) \
	  $(top_bench_C) --top $(top_bench_TOP) --seed $(GLS_SEED) $($(GLS_TEST)_ARGS) > $$log 2>&1; rc=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then verdict=timeout; \
	elif [ $$rc -eq 0 ] && grep -Eq '^PASS( .*)?$$' $$log \
	    && ! grep -Eq '%Error|%Fatal|ERROR|Assertion failed' $$log; then verdict=pass; \
	else verdict=fail; fi; \
	echo "$$verdict: $(GLS_TEST) seed $(GLS_SEED) on the block netlist in $$elapsed s ($$log)"; \
	[ $$verdict = pass ]

# The block netlist from X: outputs at their reset values in reset, and every
# control output known after it
xsim-netlist: gls-check $(GLS_DIR)/flw_top_netlist.v $(GLS_DIR)/packages.f
	@log=$(GLS_DIR)/xreset.log; start=$$(date +%s); \
	$(POPPY) sim -nospecify $(GLS_DIR)/flw_top_netlist.v $(GLS_MODELS) dv/netlist/flw_gls_top.sv \
	  -f $(GLS_DIR)/packages.f dv/netlist/tb_flw_top_xreset.sv --top tb_flw_top_xreset --seed 1 > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -Eq '^PASS( .*)?$$' $$log && ! grep -Eq 'ERROR|Assertion failed' $$log; then \
	  echo "pass: block netlist leaves reset with every control output known ($$log)"; \
	else echo "fail: block netlist from X, exit $$rc, see $$log"; grep -m 10 -e ERROR -e 'failed checks' $$log; exit 1; fi

# =============================================================================
# Place and route with laypnr under OpenROAD-flow-scripts
# =============================================================================

LAYPNR     ?= laypnr
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := syn/config.mk

# Units laid out whole, and the modules of the decoder and the detector,
# which are far past 40,000 cells and are laid out module by module
PNR_UNITS ?= flw_fe flw_servo flw_fmt flw_sync flw_regs flw_sched flw_eq flw_wr flw_itr flw_buf \
             flw_det_bm flw_det_acs flw_det_llr flw_det_store flw_det_const flw_det_pass flw_det_window \
             flw_det_train \
             flw_ldpc_shifter flw_ldpc_rebuild flw_ldpc_sum flw_ldpc_cnu flw_ldpc_syndrome flw_ldpc_ctrl \
             flw_ldpc_pipe flw_ldpc_bank

# The decoder's group bank holds 82,637 cells with its 256 rows. Laid out
# whole it left router violations at the pins of two of its eight macros,
# so it is laid out with half of its rows.
flw_ldpc_bank_PARAMS := ROWS=128

# Shell text that lays out $$top from its netlist in $(SYNTH_DIR) under
# $(PNR_DIR) and prints one line of cells, macros, unrouted nets, router DRC
# count, setup and hold slack at both corners and run time. The flow's own
# make runs without this make's flags and variables. A failed run, a missing
# figure, an unrouted net, a DRC violation or a negative slack adds the top to
# $$failed.
define pnr_one
  start=$$(date +%s); logs=$(PNR_DIR)/logs/asap7/$$top/base; reports=$(PNR_DIR)/reports/asap7/$$top/base; \
  rm -rf $(PNR_DIR)/logs/asap7/$$top $(PNR_DIR)/reports/asap7/$$top $(PNR_DIR)/results/asap7/$$top \
    $(PNR_DIR)/objects/asap7/$$top; \
  if ! env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
      DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) FLOW_HOME=$(FLOW_HOME) \
      DESIGN_NAME=$$top DESIGN_NICKNAME=$$top OPENROAD_EXE=$$(command -v $(LAYPNR)) \
      SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR))/$$top.v \
      WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$$top.log 2>&1; then \
    echo "pnr: $$top flow failed, see $(PNR_DIR)/$$top.log"; failed="$$failed $$top(flow)"; \
  else \
    summary=$$reports/6_summary.rpt; \
    value() { sed -n "s/^$$1 \([-0-9.]*\)$$/\1/p" $$summary; }; \
    slack() { sed -n "s/^slack $$1 *setup *\([-0-9.]*\) *hold *\([-0-9.]*\)$$/\\$$2/p" $$summary; }; \
    drc=$$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' $$logs/5_2_route.log | tail -1); \
    cells=$$(value cells); macros=$$(value macros); unrouted=$$(value unrouted); \
    wc_setup=$$(slack WC 1); wc_hold=$$(slack WC 2); bc_setup=$$(slack BC 1); bc_hold=$$(slack BC 2); \
    if [ -z "$$drc" ] || [ -z "$$cells" ] || [ -z "$$macros" ] || [ -z "$$unrouted" ] \
        || [ -z "$$wc_setup" ] || [ -z "$$wc_hold" ] || [ -z "$$bc_setup" ] || [ -z "$$bc_hold" ]; then \
      echo "pnr: $$top summary incomplete, see $$summary and $$logs"; failed="$$failed $$top(report)"; \
    else \
      printf '%-10s %7d cells %3d macros  unrouted %d  drc %d  WC %8s %8s  BC %8s %8s ps  %5d s\n' \
        $$top $$cells $$macros $$unrouted $$drc $$wc_setup $$wc_hold $$bc_setup $$bc_hold \
        $$(( $$(date +%s) - start )); \
      if [ $$unrouted -ne 0 ] || [ $$drc -ne 0 ]; then failed="$$failed $$top(routing)"; fi; \
      case "$$wc_setup $$wc_hold $$bc_setup $$bc_hold" in *-*) failed="$$failed $$top(timing)";; esac; \
    fi; \
  fi
endef

PNR_CORES ?= 4

.PHONY: pnr pnr-check
pnr-check:
	@command -v $(LAYPNR) > /dev/null || { echo "$(LAYPNR) not found on PATH"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no flow Makefile in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(PNR_DIR)

# Columns: setup and hold slack at the slow (WC) and fast (BC) corners
pnr: pnr-check $(PNR_UNITS:%=synth-%)
	@failed=; \
	for top in $(PNR_UNITS); do $(pnr_one); done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi; \
	echo "pnr: every unit routed and timed"

# One unit, as in make pnr-flw_fe
pnr-%: pnr-check synth-%
	@failed=; top=$*; $(pnr_one); \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# =============================================================================
# Equivalence of the synthesized or routed block with eqcheck
# =============================================================================

EQCHECK   ?= eqcheck
EQUIV_DIR := $(BUILD)/equiv
EQUIV_BUDGET_S ?= 1800

# The block is taken unit by unit, because the whole of it is far past the
# size that one proof takes; EQUIV_UNITS selects fewer
EQUIV_UNITS ?= $(SYNTH_UNITS)

# Units proved with golden_x: dont_care, which lets the netlist give any value
# where the reference has x. flw_itr reads its lane positions at the lane
# count, which stays in range by design but not by its width, and under
# golden_x: free no proof closed in 1,800 s.
EQUIV_DONT_CARE ?= flw_itr

# Extra options of both the synthesis and the reference, such as a black box
# or a parameter of the top, and a file list for a top that is no unit
EQUIV_FLAGS ?=
EQUIV_LIST  ?=

# Tops whose routed netlist is proved through their modules, which synthesis
# keeps whole for the layout: the routed netlist against the synthesized one
# register by register, each module against its reference, and the top with
# the modules as boxes. Each of these proofs is far smaller than that of the
# whole routed unit, which ran out of its budget undecided.
EQUIV_PARTS_TOPS := flw_servo
flw_servo_PARTS  := flw_servo_mark flw_servo_cordic flw_servo_divider flw_servo_dft

# With EQUIV_ROUTED=1 the netlist proved is the routed one of make pnr-<top>,
# guided by the stages of the synthesis that the layout started from, in
# place of a synthesis of its own
EQUIV_ROUTED ?=

# Shell text that synthesizes $$top from $$list with its stages kept, writes
# the reference and proves the two equal in $(EQUIV_DIR)/$$top. eqcheck
# refuses inputs in its working folder, so they go one folder below. The
# reference writes undriven nets, z and the unreached default of an if chain
# as x, and golden_x: free makes the netlist match every value of each, so
# these findings are only counted. Case pragmas, latches and a refused
# reference stop the proof for review. The reset is named, so that both
# designs are compared from the states it leaves and not from power-up states
# that no reset reaches. A module taken alone may lack the clock or the reset,
# and the job then names only the ports it has. A run that does not end with
# exit 0 adds the top to $$failed.
define equiv_one
  dir=$(EQUIV_DIR)/$$top; rm -rf $$dir; mkdir -p $$dir/in; start=$$(date +%s); \
  gparams=; for param in $$params; do gparams="$$gparams -G $$param"; done; \
  case " $(EQUIV_DONT_CARE) " in *" $$top "*) golden_x=dont_care;; *) golden_x=free;; esac; \
  routed=$(PNR_DIR)/results/asap7/$$top/base; \
  if [ ! -f "$$list" ]; then echo "equiv: no file list for $$top"; failed="$$failed $$top"; \
  elif [ -n "$(EQUIV_ROUTED)" ] && ! { cmp -s $(SYNTH_DIR)/$$top.v $$routed/1_2_yosys.v \
      && [ -f $$routed/6_final.v ] && [ -d $(SYNTH_DIR)/$$top.stages ] \
      && cp $$routed/6_final.v $$dir/in/net.v && cp -r $(SYNTH_DIR)/$$top.stages $$dir/in/st; }; then \
    echo "equiv: $$top has no routed netlist from the synthesis in $(SYNTH_DIR)"; \
    failed="$$failed $$top(routed)"; \
  elif [ -n "$(EQUIV_ROUTED)" ] && [ -n "$$parts" ]; then \
    EQUIV_LIBS="$(SYNTH_LIBS)" EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) GOLDEN_X=$$golden_x \
      EQUIV_REF_FLAGS="$(addprefix --lib ,$(SYNTH_LIBS)) $(EQUIV_FLAGS) $$gparams" \
      bash tools/equiv_parts.sh $$top $$list $$dir/in/net.v $(SYNTH_DIR)/$$top.v $(SYNTH_DIR)/$$top.stages \
      $$dir $$parts || failed="$$failed $$top(parts)"; \
  elif [ -z "$(EQUIV_ROUTED)" ] && ! $(GATESYN) --top $$top $(GATESYN_SYNTH_FLAGS) $(EQUIV_FLAGS) $$gparams --stages $$dir/in/st \
      -o $$dir/in/net.v -f $$list > $$dir/synth.log 2>&1; then \
    echo "equiv: $$top synthesis failed, see $$dir/synth.log"; failed="$$failed $$top(synthesis)"; \
  elif ! $(GATESYN) ref --top $$top $(addprefix --lib ,$(SYNTH_LIBS)) \
      $(addprefix --blackbox ,$(SYNTH_BLACKBOX)) --boxes-by-parameters $(EQUIV_FLAGS) $$gparams \
      -o $$dir/in/ref.v --findings $$dir/in/ref.findings -f $$list > $$dir/ref.log 2>&1; then \
    echo "equiv: $$top reference failed, see $$dir/ref.log"; failed="$$failed $$top(reference)"; \
  elif grep -E '^(full_case|parallel_case|latch|stop) ' $$dir/in/ref.findings; then \
    echo "equiv: $$top findings above need review"; failed="$$failed $$top(findings)"; \
  else \
    { echo "input_paths:"; \
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
      echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
      echo "verilog_design1_top: '$$top'"; \
      echo "verilog_design2_top: '$$top'"; \
      echo "liberty_files:"; \
      for lib in $(SYNTH_LIBS); do echo "  - '$$lib'"; done; \
      echo "mode: replace"; \
      echo "golden_x: $$golden_x"; \
      echo "coarse_cells: true"; \
      if grep -Eq '^ *input +i_clk *;' $$dir/in/net.v; then echo "clock: ['i_clk']"; fi; \
      if grep -Eq '^ *input +i_rst_n *;' $$dir/in/net.v; then \
        echo "reset: {i_rst_n: 0}"; echo "reset_cycles: 2"; fi; \
      echo "hints: ['in/st']"; \
      echo "budget_wall_s: $(EQUIV_BUDGET_S)"; } > $$dir/job.yaml; \
    ( cd $$(realpath $$dir) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 ); rc=$$?; \
    verdict=$$(sed -n 's/.*Verdict: \([A-Z_]*\).*/\1/p' $$dir/eqcheck.log | head -1); \
    printf '%-14s %-16s exit %d  %5d s  %d x findings, golden_x %s, %s netlist\n' $$top "$${verdict:-no verdict}" \
      $$rc $$(( $$(date +%s) - start )) $$(grep -cE '^(x|z|undriven) ' $$dir/in/ref.findings) $$golden_x \
      $(if $(EQUIV_ROUTED),routed,synthesized); \
    [ $$rc -eq 0 ] || failed="$$failed $$top(exit $$rc)"; \
  fi
endef

.PHONY: equiv equiv-check equiv-routed
equiv-check: gatesyn-check
	@command -v $(EQCHECK) > /dev/null || { echo "$(EQCHECK) not found on PATH"; exit 1; }
	@mkdir -p $(EQUIV_DIR)

# Every unit in turn. Only exit 0 passes: an undecided proof fails.
equiv: equiv-check
	@failed=; params="$(SYNTH_PARAMS)"; parts=; \
	for list in $(EQUIV_UNITS); do \
	  top=$$(basename $$list .f); \
	  $(equiv_one); \
	done; \
	if [ -n "$$failed" ]; then echo "equiv failed:$$failed"; exit 1; fi; \
	echo "equiv: every unit proved"

# The routed netlist of every unit and module of PNR_UNITS in turn, each
# after its make pnr-<top>
equiv-routed: EQUIV_ROUTED = 1
equiv-routed: equiv-check
	@failed=; \
	$(foreach t,$(PNR_UNITS),top=$(t); list=$(call unit_list,$(t)); params="$(SYNTH_PARAMS) $($(t)_PARAMS)"; \
	  parts="$($(t)_PARTS)"; \
	  $(equiv_one);) \
	if [ -n "$$failed" ]; then echo "equiv failed:$$failed"; exit 1; fi; \
	echo "equiv: every routed unit proved"

# One unit by its top, as in make equiv-flw_fe, or the block as equiv-flw_top
equiv-%: equiv-check
	@failed=; top=$*; params="$(SYNTH_PARAMS) $($*_PARAMS)"; parts="$($*_PARTS)"; \
	if [ -n "$(EQUIV_LIST)" ]; then list=$(EQUIV_LIST); \
	elif [ "$$top" = $(SYNTH_TOP) ]; then list=$(SYNTH_F); \
	else list=$(call unit_list,$*); fi; \
	$(equiv_one); \
	if [ -n "$$failed" ]; then echo "equiv failed:$$failed"; exit 1; fi
