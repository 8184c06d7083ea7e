# Timing of the synthesized netlist before placement, run by the flow's run target.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset fans out unbuffered until placement, so only data pins are timed here.
set_false_path -from [get_ports rst_ni]

# SIZE
set block [ord::get_db_block]
set cells 0
set flops 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
}
puts "cells $cells flops $flops macros $macros"
report_cell_usage

# SLOW CORNER
report_worst_slack -max -digits 0
report_tns -max -digits 0
report_checks -scenes WC -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -format end -digits 0
report_checks -scenes WC -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format short
report_checks -scenes WC -path_delay max -fields {fanout capacitance slew} -digits 0
