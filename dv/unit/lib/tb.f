rtl/lib/tcn_fifo.sv
rtl/lib/tcn_fifo_ram.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/lib/asap7/tcn_sram_pkg.sv
rtl/lib/asap7/tcn_sram_1p.sv
rtl/lib/asap7/tcn_sram_1r1w.sv
dv/unit/lib/tcn_macro_models.sv
dv/unit/lib/tcn_macros.sv
dv/unit/lib/tb_lib.sv
