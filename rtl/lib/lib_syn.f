rtl/lib/tcn_fifo.sv
rtl/lib/tcn_fifo_ram.sv
rtl/lib/tcn_recip_table.sv
rtl/lib/asap7/tcn_sram_pkg.sv
rtl/lib/asap7/tcn_sram_1p.sv
rtl/lib/asap7/tcn_sram_1r1w.sv
rtl/lib/asap7/tcn_clock_gate.sv
