source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(WORK_HOME)/pnr.rpt
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  error "no extracted parasitics in $spef_file"
}
read_spef $spef_file
set_propagated_clock [all_clocks]

# worst slack of one check type at one corner, or "none" without a timed path
proc worst_slack { delay corner args } {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 1 {*}$args]
  if { [llength $paths] == 0 } {
    return none
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

# cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set unplaced 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
    if { ![$inst isPlaced] } {
      incr unplaced
    }
  } elseif { [$master getName] ni $physical_only } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}

# signal nets that connect two or more pins and have no routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]

set report [open $report_file w]
# a glue part keeps its own name, its top is the module it belongs to
if { [env_var_exists_and_non_empty PART] } {
  puts $report "part $::env(PART)"
} else {
  puts $report "part $::env(DESIGN_NAME)"
}
puts $report "cells $cells"
puts $report "sequential_cells [llength [all_registers]]"
puts $report [format "cell_area %.1f" $cell_area]
puts $report "macros $macros"
puts $report "unplaced_macros $unplaced"
puts $report [format "macro_area %.1f" $macro_area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "utilization %.1f" [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]
puts $report "unrouted_nets $unrouted"

# timing per corner, reset recovery and removal among the checks
foreach corner $::env(CORNERS) {
  puts $report "setup_$corner [worst_slack max $corner]"
  puts $report "hold_$corner [worst_slack min $corner]"
  puts $report "reset_setup_$corner [worst_slack max $corner -from [get_ports rst_ni]]"
  puts $report "reset_hold_$corner [worst_slack min $corner -from [get_ports rst_ni]]"
}


# power at the slow corner, in watts
set power [sta::design_power [sta::find_scene $::env(CORNER)]]
puts $report [format "power %.6g" [lindex $power 3]]

# every macro and cell must reach both rails
foreach net {VDD VSS} {
  set error_file $::env(REPORTS_DIR)/pnr_grid_$net.rpt
  if { [catch { check_power_grid -net $net -error_file $error_file } message] } {
    puts $report "grid_$net fail"
  } else {
    puts $report "grid_$net ok"
  }
}
close $report
