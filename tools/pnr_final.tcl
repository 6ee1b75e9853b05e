# Figures of the finished unit for syn/layout/report.py, after the flow's own
# extraction and reports.
set path $::env(REPORTS_DIR)/6_unit_signoff.rpt
set report [open $path w]

# Timing by corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner \
    [worst_slack -max -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -min -corner $corner]]
}

# Cells and macros, fill and taps left out
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr cells
  }
}
puts $report "cells $cells macros $macros"

# Signal nets that have two pins or more and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
puts $report "wiring_faults [check_wiring]"
close $report
