# Port paths of one layout run's synthesized netlist at the slow corner, for budgets.py; run by the flow's
# run target. With SCN_SCREEN set, the worst paths under syn/constraint.sdc instead.
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
source $::env(PLATFORM_DIR)/setRC.tcl

# Flops and macros launch and capture; the macros' Liberty has no register groups.
set launch_pins [all_registers -edge_triggered -clock_pins]
set capture_pins [all_registers -edge_triggered -data_pins]
foreach inst [get_cells -quiet -hierarchical fake*] {
  foreach pin [get_pins -of_objects $inst] {
    if {[get_property $pin lib_pin_name] eq "clk"} {
      lappend launch_pins $pin
    } elseif {[get_property $pin direction] eq "input"} {
      lappend capture_pins $pin
    }
  }
}
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

proc bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} name
  return $name
}

proc picoseconds {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

# Worst data arrival at each output bus
proc worst_arrival {paths} {
  set worst {}
  foreach path $paths {
    set name [bus [$path pin]]
    set delay [picoseconds [$path data_arrival_time]]
    if {![dict exists $worst $name] || [dict get $worst $name] < $delay} {
      dict set worst $name $delay
    }
  }
  return $worst
}

proc describe {path} {
  set pins [[$path path] pins]
  return "[picoseconds [$path slack]] [get_full_name [lindex $pins end]] -> [get_full_name [$path pin]]"
}

set out [open $::env(REPORTS_DIR)/[expr {[info exists ::env(SCN_SCREEN)] ? "screen" : "port_paths"}].txt w]

if {[info exists ::env(SCN_SCREEN)]} {
  # SCREEN
  # Reset fans out unbuffered until placement, as in synth_timing.tcl.
  read_sdc $::env(SDC_FILE)
  set_false_path -from [get_ports rst_ni]
  puts $out "worst [describe [lindex [find_timing_paths -path_delay max -scenes WC] 0]]"
  set groups [list in_out [list -from $data_inputs -to [all_outputs]] \
    in_reg [list -from $data_inputs -to $capture_pins] reg_out [list -from $launch_pins -to [all_outputs]]]
  foreach {label range} $groups {
    if {[llength $launch_pins] == 0 && $label ne "in_out"} {
      continue
    }
    set paths [find_timing_paths {*}$range -path_delay max -scenes WC]
    if {[llength $paths] > 0} {
      puts $out "$label [describe [lindex $paths 0]]"
    }
  }
  set failing [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
    -slack_max 0 -scenes WC]
  puts $out "failing [llength $failing]"
  close $out
  exit
}

# PORT PATHS
# Ports at zero delay and no uncertainty give each path's own delay; a capture includes the setup time.
set period [expr {[string trim [exec cat $::env(RESULTS_DIR)/clock_period.txt]]}]
create_clock -name clk -period $period [get_ports clk_i]
set_input_delay -clock clk 0 $data_inputs
set_output_delay -clock clk 0 [all_outputs]

set buses {}
foreach port $data_inputs {
  dict lappend buses [bus $port] $port
}
dict for {name ports} $buses {
  set paths [find_timing_paths -from $ports -to [all_outputs] -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -scenes WC]
  dict for {output delay} [worst_arrival $paths] {
    puts $out "through $name $output $delay"
  }
  if {[llength $capture_pins] > 0} {
    foreach path [find_timing_paths -from $ports -to $capture_pins -path_delay max -scenes WC] {
      puts $out "capture $name [picoseconds [expr {$period * 1e-12 - [$path slack]}]]"
    }
  }
}
if {[llength $launch_pins] > 0} {
  set paths [find_timing_paths -from $launch_pins -to [all_outputs] -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -scenes WC]
  dict for {output delay} [worst_arrival $paths] {
    puts $out "launch $output $delay"
  }
}
close $out
