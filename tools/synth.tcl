# =============================================================================
# synth.tcl : gatesyn run of one top, with timing report
# =============================================================================
# gatesyn tools/synth.tcl TOP FILE_LIST OUT_PREFIX
# The libraries, cells left out, black boxes, parameters of the top, modules
# kept whole, simulation models left out, constraints, thread count, margin
# and clock period come from SYNTH_LIBS, SYNTH_DONT_USE, SYNTH_BLACKBOX,
# SYNTH_PARAMS, SYNTH_KEEP, SYNTH_MODELS, SYNTH_SDC, SYNTH_THREADS,
# SYNTH_EFFORT, SYNTH_MARGIN and SYNTH_PERIOD in the environment.

lassign $argv top list out

set handle [open $list]
set files [lsearch -all -inline -not [split [read $handle] "\n"] {}]
close $handle

# Macros are taken from their Liberty files, not from their models
foreach pattern $env(SYNTH_MODELS) {
  set files [lsearch -all -inline -not -glob $files $pattern]
}

# Libraries and rules
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
set_reset_inputs i_rst_n
set_design_rules -same_polarity
set_thread_count $env(SYNTH_THREADS)

# Design and constraints
set options {}
foreach box $env(SYNTH_BLACKBOX) {
  lappend options -blackbox $box
}
foreach param $env(SYNTH_PARAMS) {
  lappend options -parameter $param
}
# Modules proved apart keep the ports of their text, and no logic crosses
# their borders
if {$env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}
read_rtl -top $top -boxes_by_parameters {*}$options {*}$files
read_sdc $env(SYNTH_SDC)

# Aim at the period less the margin that layout will take, so that the
# estimate keeps that margin instead of trading it for area
set_layout_estimate -figures [list aim [expr {1.0 - double($env(SYNTH_MARGIN)) / double($env(SYNTH_PERIOD))}]]

# Build and report, with the inner stages kept for the proof of the routed
# netlist
file delete -force $out.stages
synthesize -effort $env(SYNTH_EFFORT) -stages $out.stages
write_netlist $out.v
report_cell_usage
report_estimate -path_count 4
