# picoseconds, as in the ASAP7 libraries
set clk_name clk
set clk_port_name clk_i
set clk_period 2600

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# interface budget
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

# A glue part reports the black boxes that take their clock from its own logic, such as the
# unit's clock gate, and the output port carrying that clock.
set gated_boxes [dict create]
if { [info exists ::env(REPORTS_DIR)] } {
  set glue_report [file join $::env(REPORTS_DIR) glue_ports.txt]
  if { [file exists $glue_report] } {
    set report [open $glue_report]
    foreach line [split [read $report] \n] {
      if { [lindex $line 0] eq "clock" } {
        dict set gated_boxes [lindex $line 1] [lindex $line 2]
      }
    }
    close $report
  }
}

# reference pin of a port of a gated box, or nothing. The net of a port is named after it.
proc gate_reference { port gated_boxes } {
  set name [get_name $port]
  set box [string range $name 0 [expr { [string first __ $name] - 1 }]]
  if { $box eq {} || ![dict exists $gated_boxes $box] } {
    return {}
  }
  set clock_net [get_nets [dict get $gated_boxes $box]]
  return [get_pins -of_objects $clock_net -filter "direction == output"]
}

# In the block the flops of a gated box sit behind the same gate as the glue's own flops. Their
# ports are timed against the clock at the gate output, so that the gate's insertion delay falls
# on both ends of the path as it does in the block.
foreach port [all_inputs -no_clocks] {
  set reference [gate_reference $port $gated_boxes]
  if { $reference eq {} } {
    set_input_delay -max $io_max_delay -clock $clk_name $port
    set_input_delay -min $io_min_delay -clock $clk_name $port
  } else {
    set_input_delay -max $io_max_delay -clock $clk_name -reference_pin $reference $port
    set_input_delay -min $io_min_delay -clock $clk_name -reference_pin $reference $port
  }
}

# A glue part hands its gated clocks to the black boxes through output ports named after their
# clk_i pins. These are clock pins of the neighbouring parts, so they take no output delay.
foreach port [all_outputs] {
  if { [string match *__clk_i [get_name $port]] } {
    continue
  }
  set reference [gate_reference $port $gated_boxes]
  if { $reference eq {} } {
    set_output_delay -max $io_max_delay -clock $clk_name $port
    set_output_delay -min $io_min_delay -clock $clk_name $port
  } else {
    set_output_delay -max $io_max_delay -clock $clk_name -reference_pin $reference $port
    set_output_delay -min $io_min_delay -clock $clk_name -reference_pin $reference $port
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
