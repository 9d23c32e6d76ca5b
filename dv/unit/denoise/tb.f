rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/sim/tcn_sram_1p.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
-f rtl/denoise/denoise.f
dv/checkers/tcn_denoise_checker.sv
dv/unit/denoise/tb_denoise.sv
