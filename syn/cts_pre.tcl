source [file join [file dirname [info script]] hold_repair.tcl]

# Remove the port buffers on the gated clock outputs of a glue part before the clock tree is
# built. Global placement buffers every output port, and CTS takes such a buffer on a clock net
# for a tree it built itself and skips the net (CTS-0105). The clock gate would then drive every
# flop behind it with no tree at all.
set block [ord::get_db_block]
foreach port [get_ports -quiet *__clk_i] {
  set net [[$block findBTerm [get_name $port]] getNet]
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    set cell [get_cells [$inst getName]]
    if { [$iterm isOutputSignal] && [$inst getSourceType] eq "TIMING"
         && [get_property [get_lib_cells -of_objects $cell] is_buffer] } {
      puts "Removing port buffer [$inst getName] of [get_name $port]"
      remove_buffers $cell
    }
  }
}
