# =============================================================================
# pnr_summary.tcl : per-corner slack and routing summary of a layout
# =============================================================================

set summary $::env(REPORTS_DIR)/6_summary.rpt
set out [open $summary w]

# Slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $out [format "slack %-4s setup %10.1f hold %10.1f" $corner $setup $hold]
}

# Cells other than fill, taps and other physical-only masters
set block [ord::get_db_block]
set physical [dict create]
foreach master [find_physical_only_masters] {
  dict set physical $master 1
}
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [dict exists $physical [$master getName]] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
