rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
-f rtl/tile_fetch/tile_fetch.f
dv/checkers/tcn_tile_fetch_checker.sv
dv/unit/tile_fetch/tb_tile_fetch.sv
