# =============================================================================
# synth.tcl : gatesyn run of one top, with timing report
# =============================================================================
# gatesyn tools/synth.tcl TOP FILE_LIST OUT_PREFIX
# The libraries, cells left out, black boxes, simulation models left out,
# constraints and thread count come from SYNTH_LIBS, SYNTH_DONT_USE,
# SYNTH_BLACKBOX, SYNTH_MODELS, SYNTH_SDC and SYNTH_THREADS in the environment.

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
read_rtl -top $top -boxes_by_parameters {*}$options {*}$files
read_sdc $env(SYNTH_SDC)

# Build and report
synthesize
write_netlist $out.v
report_cell_usage
report_estimate -path_count 4
