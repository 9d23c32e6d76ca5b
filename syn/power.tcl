# inputs from the environment
set work $::env(POWER_WORK)
set limit $::env(POWER_GAP_LIMIT)
set target_pixels $::env(POWER_TARGET_PIXELS)

foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# A tie cell has no input, and OpenSTA would give its output the default input activity.
foreach cell [get_cells -quiet -filter "ref_name =~ TIEHI*"] {
  set_power_activity -pins [get_pins -of_objects $cell] -density 0 -duty 1
}
foreach cell [get_cells -quiet -filter "ref_name =~ TIELO*"] {
  set_power_activity -pins [get_pins -of_objects $cell] -density 0 -duty 0
}

set scene [sta::cmd_scene]
set period [get_property [get_clocks clk] period]

# A register left without a name by synthesis is a copy of a named one with the same data,
# clock and reset nets, and takes that register's activity.
proc twin_of { cell } {
  set inputs {}
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    dict set inputs [get_property $pin lib_pin_name] [get_full_name [get_nets -of_objects $pin]]
  }
  if { ![dict exists $inputs D] } {
    return ""
  }
  foreach load [get_pins -of_objects [get_nets [dict get $inputs D]] -filter "direction == input"] {
    set other [get_cells -of_objects $load]
    set name [get_full_name $other]
    if { [string index $name 0] eq "_" || [get_property $load lib_pin_name] ne "D" } {
      continue
    }
    set same 1
    dict for {port net} $inputs {
      set twin_pin [get_pins -quiet -of_objects $other -filter "lib_pin_name == $port"]
      if { $twin_pin eq "" || [get_full_name [get_nets -of_objects $twin_pin]] ne $net } {
        set same 0
      }
    }
    if { $same && [get_property $other ref_name] eq [get_property $cell ref_name] } {
      return $name
    }
  }
  return ""
}

# pins to annotate
# An integrated clock gate drives a clock. OpenSTA derives its output from the clock and the
# activity of its enable, so it takes no value from the VCD. RAM macros have no sequential
# model in their liberty files, and OpenSTA leaves their outputs at zero activity even when
# the VCD covers them.
set registers {}
set macro_outputs 0
set clock_gates 0
set stream [open $work/targets.txt w]
foreach pin [all_registers -output_pins] {
  set cell [get_cells -of_objects $pin]
  set ref [get_property $cell ref_name]
  if { [string match ICG* $ref] } {
    incr clock_gates
    continue
  }
  if { [get_property [get_lib_cells -of_objects $cell] is_memory] } {
    incr macro_outputs
  } else {
    lappend registers $pin
  }
  set source [get_full_name $cell]
  if { [string index $source 0] eq "_" } {
    set source [twin_of $cell]
  }
  if { $source eq "" } {
    set source -
  }
  puts $stream "register [get_full_name $pin] [get_property $pin lib_pin_name] $ref $source"
}
set ports [all_inputs -no_clocks]
foreach port $ports {
  puts $stream "port [get_full_name $port] - - [get_full_name $port]"
}
close $stream
puts "power: [llength $registers] flop outputs and [llength $ports] inputs to annotate,\
  $macro_outputs RAM macro outputs taken as idle, $clock_gates clock gates derived"

exec python3 [file join [file dirname [info script]] power_vcd.py] $::env(POWER_VCD) \
  $::env(POWER_RESULTS) $work/targets.txt $work --scope $::env(POWER_SCOPE) \
  --period [expr { round($period) }] >@ stdout

set stream [open $work/windows.txt r]
while { [gets $stream line] >= 0 } {
  lassign $line key value
  set window($key) $value
}
close $stream

# first name level of an instance, or "logic" for cells renamed by synthesis
proc unit_of { name } {
  set dot [string first "." $name]
  if { $dot < 0 || [string index $name 0] eq "_" } {
    return logic
  }
  return [string range $name 0 [expr { $dot - 1 }]]
}

set groups { total sequential combinational clock macro pad }
set failed 0
foreach kind { active gap } {
  read_vcd -scope power $work/$kind.vcd

  # every register output must carry its own VCD activity
  set missing 0
  set stream [open $work/$kind.unannotated.txt w]
  foreach pin [concat $registers $ports] {
    if { [lindex [get_property $pin activity] 2] ne "vcd" } {
      incr missing
      puts $stream [get_full_name $pin]
    }
  }
  close $stream
  puts "power: $kind window, $missing flop outputs or inputs without VCD activity"
  if { $missing > 0 } {
    puts "power: FAIL, see $work/$kind.unannotated.txt"
    set failed 1
  }

  report_power -digits 6 > $work/$kind.rpt
  set figures [sta::design_power $scene]
  if { [llength $figures] != 4 * [llength $groups] } {
    puts "power: FAIL, design_power returned '$figures'"
    exit 1
  }
  foreach group $groups {
    lassign [lrange $figures 0 3] internal switching leakage
    foreach value [list $internal $switching $leakage] {
      if { ![string is double -strict $value] || $value < 0 } {
        puts "power: FAIL, $kind $group power reads '$value'"
        exit 1
      }
    }
    set dynamic($kind,$group) [expr { $internal + $switching }]
    set static($kind,$group) $leakage
    set figures [lrange $figures 4 end]
  }

  foreach inst [get_cells *] {
    lassign [sta::instance_power $inst $scene] internal switching
    set unit [unit_of [get_full_name $inst]]
    if { ![info exists by_unit($kind,$unit)] } {
      set by_unit($kind,$unit) 0.0
      set units($unit) 1
    }
    set by_unit($kind,$unit) [expr { $by_unit($kind,$unit) + $internal + $switching }]
  }
}

# results
set active $dynamic(active,total)
set gap $dynamic(gap,total)
set share [expr { $gap / $active }]
set frame_seconds [expr { $window(active_cycles) * $period * 1e-12 / $window(frames) }]
set frame_energy [expr { ($active + $static(active,total)) * $frame_seconds }]
set scaled_energy [expr { $frame_energy * $target_pixels / $window(pixels) }]

puts ""
puts [format "%-16s %14s %14s" "dynamic (mW)" active gap]
foreach group $groups {
  puts [format "%-16s %14.4f %14.4f" $group [expr { $dynamic(active,$group) * 1e3 }] \
    [expr { $dynamic(gap,$group) * 1e3 }]]
}
puts [format "%-16s %14.4f %14.4f" leakage [expr { $static(active,total) * 1e3 }] \
  [expr { $static(gap,total) * 1e3 }]]
puts ""
puts [format "%-16s %14s %14s %10s" "by unit (mW)" active gap "gap share"]
foreach unit [lsort [array names units]] {
  set unit_gap [expr { [info exists by_unit(gap,$unit)] ? $by_unit(gap,$unit) : 0.0 }]
  puts [format "%-16s %14.4f %14.4f %9.1f%%" $unit [expr { $by_unit(active,$unit) * 1e3 }] \
    [expr { $unit_gap * 1e3 }] [expr { 100.0 * $unit_gap / $active }]]
}
puts ""
puts [format "active window       %d cycles, %d merged frames of %d pixels" \
  $window(active_cycles) $window(frames) $window(pixels)]
puts [format "gap window          %d cycles" $window(gap_cycles)]
puts [format "active dynamic      %.4f mW" [expr { $active * 1e3 }]]
puts [format "gap dynamic         %.4f mW" [expr { $gap * 1e3 }]]
puts [format "energy per frame    %.2f nJ" [expr { $frame_energy * 1e9 }]]
puts [format "scaled to %d px %.2f uJ" $target_pixels [expr { $scaled_energy * 1e6 }]]
set verdict [expr { $share <= $limit && !$failed ? "PASS" : "FAIL" }]
puts [format "gap over active     %.2f%% (limit %.0f%%) %s" [expr { 100.0 * $share }] \
  [expr { 100.0 * $limit }] $verdict]
exit [expr { $verdict eq "PASS" ? 0 : 1 }]
