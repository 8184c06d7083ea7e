# Per-corner slack and unrouted nets of a routed unit, for pnr_summary.py; runs after the flow's final report.
set report [open $::env(REPORTS_DIR)/6_pnr_summary.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $report "slack $corner $check [format %.1f [worst_slack -corner $corner -$delay]]"
  }
}

# SIGNAL NETS WITHOUT WIRES
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# STANDARD CELLS, MACROS AND AREA
set cells 0
set macros 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area [format %.1f $area]"
close $report
