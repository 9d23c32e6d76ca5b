source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Synthesis leaves nets of high fanout unbuffered, such as a write lane that reaches every
# bit of its lane in several register files. They are buffered here to the library's slew
# and capacitance limits, as the layout flow does after placement, so that the report shows
# logic depth rather than missing buffers. The netlist on disk is not changed.
repair_design

set corner WC
set timing_file $::env(WORK_HOME)/timing.rpt
set area_file $::env(WORK_HOME)/area.rpt

# first level of the flattened instance name, or "top" for glue logic
proc unit_of { name } {
  set name [string trimleft $name "\\"]
  set dot [string first "." $name]
  if { $dot < 0 } {
    return top
  }
  return [string range $name 0 [expr { $dot - 1 }]]
}

# setup endpoints, one line each from the end format
set end_file $::env(WORK_HOME)/endpoints.txt
report_checks -path_delay max -scenes $corner -group_path_count 1000000 \
  -endpoint_path_count 1 -format end -digits 1 > $end_file

set failing [dict create]
set failing_count 0
set total_slack 0.0
set worst_slack ""
set stream [open $end_file r]
while { [gets $stream line] >= 0 } {
  set fields [regexp -all -inline {\S+} $line]
  if { [llength $fields] < 4 || [lindex $fields end] ni {(VIOLATED) (MET)} } {
    continue
  }
  set slack [lindex $fields end-1]
  if { $worst_slack eq "" || $slack < $worst_slack } {
    set worst_slack $slack
  }
  if { $slack >= 0 } {
    continue
  }
  set unit [unit_of [lindex $fields 0]]
  if { ![dict exists $failing $unit] } {
    dict set failing $unit [list 0 $slack 0.0]
  }
  lassign [dict get $failing $unit] count worst total
  dict set failing $unit [list [expr { $count + 1 }] [expr { min($worst, $slack) }] \
    [expr { $total + $slack }]]
  incr failing_count
  set total_slack [expr { $total_slack + $slack }]
}
close $stream

set report [open $timing_file w]
puts $report "Setup timing at corner $corner, clock period $::env(ABC_CLOCK_PERIOD_IN_PS) ps"
puts $report ""
puts $report [format "worst slack      %10.1f ps" $worst_slack]
puts $report [format "total negative   %10.1f ps" $total_slack]
puts $report [format "failing endpoints %9d" $failing_count]
puts $report ""
puts $report [format "%-16s %10s %12s %14s" unit endpoints "worst (ps)" "total (ps)"]
dict for {unit values} $failing {
  lassign $values count worst total
  puts $report [format "%-16s %10d %12.1f %14.1f" $unit $count $worst $total]
}
puts $report ""
close $report

report_checks -path_delay max -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
  -format end -digits 1 >> $timing_file
report_checks -path_delay max -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
  -format summary -digits 1 >> $timing_file
report_checks -path_delay max -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 >> $timing_file

# area from the LEF footprints
# Flat synthesis renames logic cells, so only flops and macros keep the unit in their
# names. Logic cells are counted in the total only.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set units [dict create]
set logic_cells 0
set logic_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { ![$master isBlock] && ![$master isSequential] } {
    incr logic_cells
    set logic_area [expr { $logic_area + $area }]
    continue
  }
  set unit [unit_of [$inst getName]]
  if { ![dict exists $units $unit] } {
    dict set units $unit [list 0 0.0 0 0.0]
  }
  lassign [dict get $units $unit] flops flop_area macros macro_area
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr flops
    set flop_area [expr { $flop_area + $area }]
  }
  dict set units $unit [list $flops $flop_area $macros $macro_area]
}

set report [open $area_file w]
set row "%-16s %10s %16s %8s %16s"
puts $report [format $row unit flops "flop area (um2)" macros "macro area (um2)"]
set sums {0 0.0 0 0.0}
foreach unit [lsort [dict keys $units]] {
  set values [dict get $units $unit]
  puts $report [format "%-16s %10d %16.1f %8d %16.1f" $unit {*}$values]
  set sums [lmap sum $sums value $values { expr { $sum + $value } }]
}
puts $report [format "%-16s %10d %16.1f %8d %16.1f" total {*}$sums]
puts $report ""
lassign $sums flops flop_area macros macro_area
set cells [expr { $logic_cells + $flops }]
set cell_area [expr { $logic_area + $flop_area }]
puts $report [format "logic cells      %10d %16.1f um2" $logic_cells $logic_area]
puts $report [format "standard cells   %10d %16.1f um2" $cells $cell_area]
puts $report [format "macros           %10d %16.1f um2" $macros $macro_area]
puts $report [format "total area       %27.1f um2" [expr { $cell_area + $macro_area }]]
close $report
