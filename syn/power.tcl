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
# RAM macros have no sequential model in their liberty files, and OpenSTA ignores activity on
# their outputs, so they are left out.
set registers {}
set macro_outputs 0
set stream [open $work/targets.txt w]
foreach pin [all_registers -output_pins] {
  set cell [get_cells -of_objects $pin]
  if { [get_property [get_lib_cells -of_objects $cell] is_memory] } {
    incr macro_outputs
    continue
  }
  lappend registers $pin
  set source [get_full_name $cell]
  if { [string index $source 0] eq "_" } {
    set source [twin_of $cell]
  }
  if { $source eq "" } {
    set source -
  }
  puts $stream "register [get_full_name $pin] [get_property $pin lib_pin_name] $source"
}
set ports [all_inputs -no_clocks]
foreach port $ports {
  puts $stream "port [get_full_name $port] - [get_full_name $port]"
}
set gates {}
foreach cell [get_cells -quiet -filter "ref_name =~ ICG*"] {
  set pin [get_pins -of_objects $cell -filter "direction == output"]
  lappend gates $pin
  set wrapper [join [lrange [split [get_full_name $cell] "."] 0 end-1] "."]
  puts $stream "gate [get_full_name $pin] [get_property $pin lib_pin_name] $wrapper"
}
close $stream
puts "power: [llength $registers] flop outputs, [llength $ports] inputs and [llength $gates]\
  clock gates to annotate, $macro_outputs RAM macro outputs left idle"

# OpenSTA caps the activity of a pin at one transition per slew, and before clock tree synthesis
# a gated clock net drives up to thousands of clock pins unbuffered, with slews above 20 ns. The
# gate outputs are given the ideal clock's slew of 0, at which clock pins are already costed.
set_assigned_transition 0 $gates

exec python3 [file join [file dirname [info script]] power_vcd.py] $::env(POWER_VCD) \
  $::env(POWER_RESULTS) $work/targets.txt $work --scope $::env(POWER_SCOPE) \
  --period [expr { round($period) }] >@ stdout

set derived [dict create]
set stream [open $work/derived.txt r]
while { [gets $stream line] >= 0 } {
  dict set derived $line 1
}
close $stream

set stream [open $work/gates.txt r]
while { [gets $stream line] >= 0 } {
  lassign $line pin active gap
  set open_share(active,$pin) $active
  set open_share(gap,$pin) $gap
}
close $stream

set stream [open $work/windows.txt r]
while { [gets $stream line] >= 0 } {
  lassign $line key value
  set window($key) $value
}
close $stream

# instance path of a cell's module, cut to two levels, or "logic" for cells renamed by
# synthesis
proc block_of { name } {
  if { [string index $name 0] eq "_" } {
    return logic
  }
  set levels [lrange [split $name "."] 0 end-1]
  if { $levels eq {} } {
    return top
  }
  return [join [lrange $levels 0 1] "."]
}

set groups { total sequential combinational clock macro pad }
set failed 0
foreach kind { active gap } {
  read_vcd -scope power $work/$kind.vcd

  # -activity is in transitions per clock period, so a free clock is 2 and a gate open in a
  # share s of the cycles passes 2 * s, high for s / 2 of the time
  foreach pin $gates {
    set name [get_full_name $pin]
    if { [info exists open_share($kind,$name)] } {
      set share $open_share($kind,$name)
      set_power_activity -pins $pin -activity [expr { 2.0 * $share }] -duty [expr { 0.5 * $share }]
    }
  }

  # every flop output but those left to propagation must carry its own VCD activity, and every
  # gated clock pin the activity of its gate
  set missing 0
  set stream [open $work/$kind.unannotated.txt w]
  foreach pin [concat $registers $ports] {
    set name [get_full_name $pin]
    if { [lindex [get_property $pin activity] 2] ne "vcd" && ![dict exists $derived $name] } {
      incr missing
      puts $stream $name
    }
  }
  set gated_pins 0
  foreach pin $gates {
    set name [get_full_name $pin]
    if { ![info exists open_share($kind,$name)] } {
      incr missing
      puts $stream $name
      continue
    }
    set expected [expr { 2.0 * $open_share($kind,$name) / ($period * 1e-12) }]
    set net [get_nets -of_objects $pin]
    foreach clock_pin [concat $pin [get_pins -of_objects $net -filter "direction == input"]] {
      lassign [get_property $clock_pin activity] density duty origin
      if { $origin ni { user propagated } || abs($density - $expected) > 1e-3 * $expected + 1.0 } {
        incr missing
        puts $stream "[get_full_name $clock_pin] $density $origin, expected $expected"
      }
      incr gated_pins
    }
  }
  close $stream
  puts "power: $kind window, $missing flop outputs, inputs or gated clock pins without their\
    activity, [dict size $derived] flop outputs derived by OpenSTA, $gated_pins gated clock pins"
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
    set block [block_of [get_full_name $inst]]
    if { ![info exists by_block($kind,$block)] } {
      set by_block($kind,$block) 0.0
      set blocks($block) 1
    }
    set by_block($kind,$block) [expr { $by_block($kind,$block) + $internal + $switching }]
  }
}

# results
set active $dynamic(active,total)
set gap $dynamic(gap,total)
set share [expr { $gap / $active }]
set frame_seconds [expr { $window(active_cycles) * $period * 1e-12 / $window(frames) }]
set scale [expr { double($target_pixels) / $window(pixels) }]
set frame_energy [expr { ($active + $static(active,total)) * $frame_seconds }]
set dynamic_energy [expr { $active * $frame_seconds }]

puts ""
puts [format "%-16s %14s %14s" "dynamic (mW)" active gap]
foreach group $groups {
  puts [format "%-16s %14.4f %14.4f" $group [expr { $dynamic(active,$group) * 1e3 }] \
    [expr { $dynamic(gap,$group) * 1e3 }]]
}
puts [format "%-16s %14.4f %14.4f" leakage [expr { $static(active,total) * 1e3 }] \
  [expr { $static(gap,total) * 1e3 }]]
puts ""

# units first, then the blocks inside them that draw the most in the gap
foreach block [array names blocks] {
  foreach kind { active gap } {
    if { ![info exists by_block($kind,$block)] } {
      set by_block($kind,$block) 0.0
    }
  }
  set unit [lindex [split $block "."] 0]
  foreach kind { active gap } {
    if { ![info exists by_unit($kind,$unit)] } {
      set by_unit($kind,$unit) 0.0
    }
    set by_unit($kind,$unit) [expr { $by_unit($kind,$unit) + $by_block($kind,$block) }]
  }
  set units($unit) 1
}
set row "%-40s %12.4f %12.4f %9.2f%%"
puts [format "%-40s %12s %12s %10s" "dynamic by unit (mW)" active gap "of active"]
foreach unit [lsort [array names units]] {
  puts [format $row $unit [expr { $by_unit(active,$unit) * 1e3 }] \
    [expr { $by_unit(gap,$unit) * 1e3 }] [expr { 100.0 * $by_unit(gap,$unit) / $active }]]
}
puts ""
puts [format "%-40s %12s %12s %10s" "largest in the gap (mW)" active gap "of active"]
set ranked [lsort -real -decreasing -index 1 [lmap block [array names blocks] {
  list $block $by_block(gap,$block)
}]]
foreach item [lrange $ranked 0 14] {
  set block [lindex $item 0]
  puts [format $row $block [expr { $by_block(active,$block) * 1e3 }] \
    [expr { $by_block(gap,$block) * 1e3 }] [expr { 100.0 * $by_block(gap,$block) / $active }]]
}
puts ""
puts [format "active window        %d cycles, %d merged frames of %d pixels" \
  $window(active_cycles) $window(frames) $window(pixels)]
puts [format "gap window           %d cycles" $window(gap_cycles)]
puts [format "active dynamic       %.4f mW" [expr { $active * 1e3 }]]
puts [format "gap dynamic          %.4f mW" [expr { $gap * 1e3 }]]
puts [format "energy per frame     %.2f nJ at %d pixels, %.2f uJ scaled to %d pixels" \
  [expr { $frame_energy * 1e9 }] $window(pixels) [expr { $frame_energy * $scale * 1e6 }] \
  $target_pixels]
puts [format "  of it dynamic      %.2f nJ at %d pixels, %.2f uJ scaled to %d pixels" \
  [expr { $dynamic_energy * 1e9 }] $window(pixels) [expr { $dynamic_energy * $scale * 1e6 }] \
  $target_pixels]
set verdict [expr { $share <= $limit && !$failed ? "PASS" : "FAIL" }]
puts [format "gap over active      %.2f%% (limit %.0f%%) %s" [expr { 100.0 * $share }] \
  [expr { 100.0 * $limit }] $verdict]
exit [expr { $verdict eq "PASS" ? 0 : 1 }]
