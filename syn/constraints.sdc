# picoseconds, as in the ASAP7 libraries
set clk_name clk
set clk_port_name clk_i
set clk_period 2600

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# interface budget
# A path between two parts gets half the period in each, so the driver's output delay and the
# receiver's input delay add up to one period. The receiver assumes its inputs change no
# earlier than io_min_delay after the edge, and the driver's negative minimum output delay
# makes it hold its outputs that long.
set io_max_delay [expr {0.5 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]
set io_min_output_delay [expr {-$io_min_delay}]

# A glue part reports the ports that stand for pins of its black boxes, and the black boxes that
# take their clock from its own logic, such as the unit's clock gate, with the output port
# carrying that clock.
set box_ports [dict create]
set gated_boxes [dict create]
if { [info exists ::env(REPORTS_DIR)] } {
  set glue_report [file join $::env(REPORTS_DIR) glue_ports.txt]
  if { [file exists $glue_report] } {
    set report [open $glue_report]
    foreach line [split [read $report] \n] {
      if { [lindex $line 0] eq "clock" } {
        dict set gated_boxes [lindex $line 1] [lindex $line 2]
      } elseif { [lindex $line 0] in {input output} && [lindex $line 3] eq "of" } {
        dict set box_ports [lindex $line 1] 1
      }
    }
    close $report
  }
}

# The ports of a whole block face the integration, not another part, and keep its budget of
# 0.3 T outside the block with a 130 ps hold requirement there. In the glue part of a block
# top only the ports that stand for pins of the units take the part budget.
set block_top [expr { [info exists ::env(DESIGN_NAME)]
                      && $::env(DESIGN_NAME) in {tcn_hdr_top tcn_ltm_top} }]
set block_max_delay [expr {0.3 * $clk_period}]
set block_min_output_delay $io_min_delay

# a port of the block itself, not a pin of a unit in the glue part of the block top
proc block_port { block_top box_ports port } {
  regsub {\[[0-9]+\]$} [get_name $port] {} name
  return [expr { $block_top && ![dict exists $box_ports $name] }]
}

# clock pins of the flops behind the gate, or of every flop when none is
proc leaf_pins { gated_boxes } {
  set clock_pins [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    dict set clock_pins [get_full_name $pin] 1
  }
  set gated {}
  foreach port [lsort -unique [dict values $gated_boxes]] {
    foreach pin [get_pins -quiet -of_objects [get_nets $port] -filter "direction == input"] {
      if { [dict exists $clock_pins [get_full_name $pin]] } {
        lappend gated [get_full_name $pin]
      }
    }
  }
  if { [llength $gated] == 0 } {
    set gated [dict keys $clock_pins]
  }
  return [lsort $gated]
}

# In the block the flops at both ends of a port are leaves of one balanced clock tree, so every
# part times its data ports against the clock at one of its own flops, behind the unit's gate
# in a glue part. Timed at the ideal edge of clk_i, a part's inputs gained its own clock
# latency after CTS (about 300 ps behind a gate) and its outputs lost it, so the two sides of a
# port no longer added up to one period. A part without flops is timed at clk_i.
set reference [lindex [leaf_pins $gated_boxes] 0]

foreach port [all_inputs -no_clocks] {
  set max_delay $io_max_delay
  if { [block_port $block_top $box_ports $port] } {
    set max_delay $block_max_delay
  }
  if { $reference eq {} } {
    set_input_delay -max $max_delay -clock $clk_name $port
    set_input_delay -min $io_min_delay -clock $clk_name $port
  } else {
    set_input_delay -max $max_delay -clock $clk_name -reference_pin $reference $port
    set_input_delay -min $io_min_delay -clock $clk_name -reference_pin $reference $port
  }
}

# A glue part hands its gated clocks to the black boxes through output ports named after their
# clk_i pins. These are clock pins of the neighbouring parts, so they take no output delay.
foreach port [all_outputs] {
  if { [string match *__clk_i [get_name $port]] } {
    continue
  }
  set max_delay $io_max_delay
  set min_delay $io_min_output_delay
  if { [block_port $block_top $box_ports $port] } {
    set max_delay $block_max_delay
    set min_delay $block_min_output_delay
  }
  if { $reference eq {} } {
    set_output_delay -max $max_delay -clock $clk_name $port
    set_output_delay -min $min_delay -clock $clk_name $port
  } else {
    set_output_delay -max $max_delay -clock $clk_name -reference_pin $reference $port
    set_output_delay -min $min_delay -clock $clk_name -reference_pin $reference $port
  }
}

set reset_untimed [expr { [info exists ::env(RESET_UNTIMED)] && $::env(RESET_UNTIMED) }]

set driven_inputs {}
foreach port [all_inputs -no_clocks] {
  if { !$reset_untimed || [get_name $port] ne "rst_ni" } {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 4 [all_outputs]

# The reset net has no buffer tree until placement, so make synth (RESET_UNTIMED=1) leaves
# rst_ni out of timing and drives it with an ideal edge. Driven by one buffer, the net's
# slew reaches every gate that also takes a ready or a valid from it. Layout runs buffer the
# net after placement and time its recovery and removal checks from the port's input delays.
if { $reset_untimed } {
  set_input_transition 0 [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
}
