# picoseconds, as in the ASAP7 libraries
set clk_name clk
set clk_port_name clk_i
set clk_period 2600

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# interface budget
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

set_input_delay -max $io_max_delay -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock $clk_name [all_inputs -no_clocks]
# A glue part hands its gated clocks to the black boxes through output ports named after their
# clk_i pins. These are clock pins of the neighbouring parts, so they take no output delay.
set data_outputs {}
foreach port [all_outputs] {
  if { ![string match *__clk_i [get_name $port]] } {
    lappend data_outputs $port
  }
}
set_output_delay -max $io_max_delay -clock $clk_name $data_outputs
set_output_delay -min $io_min_delay -clock $clk_name $data_outputs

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
