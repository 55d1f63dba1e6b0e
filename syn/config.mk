# =============================================================================
# config.mk : OpenROAD-flow-scripts settings for the block
# =============================================================================

# The block or one of its units, named on the command line
export PLATFORM        = asap7
export DESIGN_NAME     ?= flw_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The flow starts from the synthesized netlist (SYNTH_NETLIST_FILES)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(dir $(DESIGN_CONFIG))flw.sdc

# RAM macros
ASAP7_DIR               = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS  = $(sort $(wildcard $(ASAP7_DIR)/lef/fakeram7_*.lef $(ASAP7_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS  = $(sort $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram7_*.lib $(ASAP7_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# The decoder's group bank has its edge-sign macros placed with their pin
# edges facing across one channel, where a halo of 2 um left the router
# with spacing faults on M4, so its macros keep wider channels
ifeq ($(DESIGN_NAME),flw_ldpc_bank)
export MACRO_PLACE_HALO = 10 10
endif

# Corners, slow first
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair keeps this margin in ps, because the repair works on the
# parasitics of global routing and detailed routing adds a few ps to some
# paths, enough to leave a register into a RAM macro short at the fast corner
export HOLD_SLACK_MARGIN = 20

# The buffer came out of detailed routing at 17 ps of hold at both corners,
# so its repair keeps 30 ps to end above 20 ps after routing
ifeq ($(DESIGN_NAME),flw_buf)
export HOLD_SLACK_MARGIN = 30
endif

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# The buffer is placed at a density of 0.62, because its macros as arranged
# at 0.60 left global routing with about 1,700 overflows once the merge lanes
# had two stages
ifeq ($(DESIGN_NAME),flw_buf)
export PLACE_DENSITY = 0.62
endif

# The detector's pass control has over 10,000 ports for about 1,000 um2 of
# cells, so its die is sized for its pins rather than its cells
ifeq ($(DESIGN_NAME),flw_det_pass)
export CORE_UTILIZATION = 3
endif

# Pins on every track of two layer pairs, because a unit laid out alone has
# thousands of ports that are internal nets of the block
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Per-corner slack, cell count and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_summary.tcl
