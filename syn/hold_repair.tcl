# Hold is repaired with the library's hold buffers HB1xp67 to HB4xp67, which the platform
# leaves out with every other xp cell. At the BC corner a BUFx2 adds about 15 ps and an
# HB4xp67 about 45 ps, and a flop that drives a port directly needs about 90 ps more to hold
# it 130 ps with the margin. With BUFx2 alone the repair ran out of its buffer budget.
# The hold buffers are allowed in the hold pass only, so setup repair never picks them.
if { [info procs tcn_repair_timing] eq {} } {
  rename repair_timing_helper tcn_repair_timing

  proc repair_timing_helper { args } {
    if { "-setup" in $args || "-hold" in $args } {
      tcn_repair_timing {*}$args
      return
    }
    tcn_repair_timing -setup {*}$args

    set hold_buffers [get_lib_cells HB*xp67_ASAP7_75t_*]
    unset_dont_use $hold_buffers
    tcn_repair_timing -hold -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
    set_dont_use $hold_buffers
  }
}
