rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/tcn_fifo_ram.sv
rtl/lib/tcn_recip_table.sv
rtl/lib/sim/tcn_sram_1p.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
-f rtl/merge/merge.f
dv/checkers/tcn_merge_checker.sv
dv/unit/merge/tb_merge.sv
