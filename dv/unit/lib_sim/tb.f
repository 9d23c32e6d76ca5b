rtl/lib/tcn_fifo.sv
rtl/lib/tcn_fifo_ram.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/lib/sim/tcn_sram_1p.sv
rtl/lib/sim/tcn_sram_1r1w.sv
dv/unit/lib/tb_lib.sv
dv/unit/lib_sim/tb_lib_sim.sv
