rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/tcn_fifo_ram.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/ltm/tcn_ltm_pkg.sv
rtl/ltm/tcn_ltm_log2_table.sv
rtl/ltm/tcn_ltm_luma_g0.sv
rtl/ltm/tcn_ltm_hist.sv
rtl/ltm/tcn_ltm_luma.sv
rtl/ltm/tcn_ltm_pyramid_level.sv
rtl/ltm/tcn_ltm_pyramid_writer.sv
rtl/ltm/tcn_ltm_pyramid.sv
dv/ltm/checkers/tcn_ltm_luma_checker.sv
dv/ltm/checkers/tcn_ltm_pyramid_checker.sv
dv/ltm/unit/luma_pyramid/tcn_ltm_luma_pyramid_binds.sv
dv/ltm/unit/luma_pyramid/tb_ltm_luma_pyramid.sv
