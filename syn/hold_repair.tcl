# The platform leaves out the hold buffers HB1xp67 to HB4xp67 with every other xp cell, and with
# BUFx2 alone (about 15 ps at BC) hold repair ran out of buffers on flops that drive ports. They
# are allowed in the hold pass only, so setup repair never picks them.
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
